Silverfish-RSP implementation guide
===================================

Silverfish-RSP is implemented on the ASAP7 PDK of the OpenROAD flow with one
core clock of 2,350 ps (about 425 MHz). You synthesize and time the full
build with ``make synth``. Place and route and the gate-level checks use the
reduced build, which has two heads and a 256-point range FFT
(``NUM_HEADS=2``, ``RANGE_FFT_SIZE=256``). The design is far past 40,000
cells in either build, so ``make pnr`` takes the reduced build unit by unit,
and splits a unit past 40,000 cells into smaller blocks, every block from the
same config (``syn/pnr/config.mk``) and SDC (``syn/constraints.sdc``). None
of these targets runs in CI.

The synthesis method, its settings, the port delays and the timing of the RAM
macros are given in the microarchitecture document, section Synthesis. What
the gate-level targets check is given in the test plan, section Gate-level
checks. This guide gives the runs made so far and their results. Every
figure names the make target that measured it and the commit of the RTL it
ran on.

Running the targets
-------------------

The longest of these targets take over 90 minutes. On a shared machine, start
them in the background with a small job count, and keep other builds small
while a layout runs.

.. list-table::
   :header-rows: 1

   * - Target
     - Build
     - Last run
   * - ``make synth``
     - Full
     - 21 min 40 s at ``95bccc1``, four units at a time
   * - ``make synth-reduced JOBS=2``
     - Reduced
     - 34 min 3 s at ``4116f0e``, two units at a time
   * - ``make pipeline``
     - Full, default parameters
     - ``33be870``, about ten minutes
   * - ``make pnr UNIT=<unit> JOBS=3``
     - Reduced, one unit
     - 70 min for ``sfr_output`` at ``2cc0826``, two layouts at a time, and
       155 min for ``sfr_ctrl`` at ``9dff03d`` beside tests
   * - ``make gate``, ``make gate-unit``
     - Reduced, unit netlists
     - ``d0d8565`` for ``sfr_output``
   * - ``make gate-reset GATE_JOBS=2``
     - Reduced, unit netlists
     - 11 min 39 s at ``4116f0e``, all ten units

Synthesis and timing
--------------------

The full build is synthesized with Yosys and ``read_slang``, buffered as the
layout flow buffers it before placement (``buffer_ports``, then
``repair_design -pre_placement``) and timed with OpenSTA at the ASAP7 RVT slow
corner and 2,350 ps. No wires are modelled, and the RAMs are macros with the
fakeram7 timing of the platform. Each unit is synthesized at the parameters
that the top passes it. The top is timed by linking its own netlist with all
ten buffered unit netlists, so paths across unit boundaries are timed in
full. A unit timed alone has 705 ps port budgets on its inputs and outputs.
Cells are counted after synthesis, before buffering. The run passes when
every unit alone and the linked top has no negative setup slack and no
negative hold slack, with recovery and removal checked at every flip-flop.

``make synth JOBS=4`` ran on commit ``95bccc1`` in 21 min 40 s and passed.
The table gives the worst slack of each kind from each run's
``group_slack.txt``. The data paths are the ``clk``, ``pclk``, port and
crossing groups of the setup report, recovery is its asynchronous group, and
the last column is the worst group of the hold report, removal included.

.. list-table:: ``make synth`` at ``95bccc1``, full build, 2,350 ps, ASAP7 slow corner, no wires (ps)
   :header-rows: 1

   * - Unit
     - Cells
     - Data paths, setup
     - Reset recovery
     - Hold and removal
     - Worst data path
   * - ``sfr_range``
     - 342,535
     - +506.9
     - +1,533.2
     - +59.3
     - Twiddle ROM to a twiddle product
   * - ``sfr_doppler``
     - 308,677
     - +234.1
     - +1,490.6
     - +54.2
     - Write-back context to the ``doppler_fabric_req`` output
   * - ``sfr_angle``
     - 264,910
     - +523.2
     - +1,494.9
     - +60.1
     - Twiddle ROM to an azimuth twiddle product
   * - ``sfr_detect``
     - 240,859
     - +225.7
     - +1,499.3
     - +52.4
     - A rank lane's first-beat flag to another lane's ranked list
   * - ``sfr_ingest``
     - 106,685
     - +21.1
     - +1,492.8
     - +53.5
     - ``sched_range_dispatch`` input to an early-beat register
   * - ``sfr_cube_writer``
     - 80,422
     - +57.7
     - +1,497.1
     - +53.5
     - ``fabric_cube_stream_open`` input to the ``cube_fabric_stream_take`` output
   * - ``sfr_ctrl``
     - 62,109
     - +193.1
     - +1,454.6
     - +61.1
     - ``ingest_frame_start`` input to a head counter
   * - ``sfr_sched``
     - 55,246
     - +103.9
     - +1,494.9
     - +61.1
     - A Doppler round-robin debt to another
   * - ``sfr_fabric``
     - 33,340
     - +46.3
     - +1,509.1
     - +61.1
     - A port's arbitration request to a ``client_fabric_req_ready`` output
   * - ``sfr_output``
     - 19,706
     - +331.3
     - +1,531.0
     - +52.2
     - ``fabric_output_bresp_valid`` input to a ring write pointer
   * - ``sfr_top``
     - 1,514,597
     - +89.2
     - +2,015.9
     - +52.4
     - Cube writer burst register to a stream bucket of the fabric, through the linked unit netlists

The closest data path is the ingest unit's dispatch input at +21.1 ps, a
path from a port with its 705 ps budget. The bounded APB crossing has
+2,188.9 ps, the worst removal slack is +97.5 ps (``sfr_range``) and the
worst recovery slack +1,454.6 ps (``sfr_ctrl``). The port buffers stay in
each unit netlist, so a path between two units in the linked top passes an
output buffer and an input buffer. The largest twiddle table that
``sfr_range`` leaves as flip-flops is 64 x 33 bits (2,112 bits), and no
flip-flop array is over 4,096 bits.

Before the ports were buffered, the same RTL missed reset recovery in every
unit and by 197,760 ps in the linked top, because each unit's reset port
drove every flip-flop of the unit through one pin. The pre-placement repair
does not repair a net that a port drives, and the port buffers give it a
driver to build the tree from.

Pipeline rules
--------------

``make pipeline`` checks the whole design for multiplies without two
pipeline stages, for paths from a RAM's read data through arithmetic into a
RAM input within one cycle, and for flip-flop arrays over 4,096 bits. The
rules are in the microarchitecture document, section Pipeline rules.

.. list-table:: ``make pipeline`` at ``33be870``
   :header-rows: 1

   * - Rule
     - Checked
     - Violations
   * - Multiply without two pipeline stages
     - 351 multiplies
     - 0
   * - RAM read data through arithmetic into a RAM input in one cycle
     - 189 RAMs
     - 0
   * - Flip-flop array over 4,096 bits
     - 710 arrays outside the RAM wrapper
     - 0

The check was not run again on the RTL of ``e91eb79``.

Reduced build
-------------

``make synth-reduced JOBS=2`` ran on the RTL and scripts of commit
``4116f0e`` and took 34 min 3 s, two units at a time. Each unit netlist is
buffered with ``buffer_ports`` and then ``repair_design -pre_placement``, in
the order that the layout flow uses before global placement. The repair
leaves a net that a port drives alone, so the port buffers are what give each
unit's reset a tree before it is timed. In ``sfr_ctrl``, for example,
``rst_n`` reaches 5,838 pins of the synthesized netlist and one input buffer
of the buffered one. The table gives the worst slack of each kind from each
run's ``group_slack.txt``. The data paths are the ``clk``, ``pclk``, port and
crossing groups of the setup report, reset recovery is its asynchronous
group, and the last column is the worst group of the hold report, removal
included.

Every unit alone and the linked top meet setup, recovery, hold and removal,
and the run passes. The closest data path is detection's rank path
(``u_seq.u_rank``) at +105.1 ps, alone and in the top, and the bounded APB
crossing has +2,183.0 ps. The worst recovery slack is +1,451.7 ps
(``sfr_ctrl`` alone), the worst removal slack +102.2 ps (``sfr_ctrl`` alone
and in the top) and the worst hold slack +52.4 ps (detection, alone and in
the top). The port buffers stay in each unit netlist, so a path between two
units in the linked top passes an output buffer and an input buffer.

Note that at ``4116f0e`` the buffering did not yet set the platform's
``dont_use`` list, so the pre-placement repair sized many cells into the
``xp`` variants that the list keeps out of synthesis and layout, from 16% of
the buffered cells of ``sfr_fabric`` to 40% of those of ``sfr_range``. Commit
``72ff4eb`` sets the list, and the detection RTL was split into child
instances after ``4116f0e`` (same outputs). ``make synth-reduced`` was not run
again after either change.

.. list-table:: ``make synth-reduced`` at ``4116f0e``, 2,350 ps, ASAP7 slow corner, no wires (ps)
   :header-rows: 1

   * - Unit
     - Cells
     - Data paths, setup
     - Reset recovery
     - Hold and removal
   * - ``sfr_range``
     - 251,512
     - +569.4
     - +1,528.3
     - +60.9
   * - ``sfr_doppler``
     - 304,187
     - +308.6
     - +1,487.2
     - +54.1
   * - ``sfr_angle``
     - 263,696
     - +614.3
     - +1,482.0
     - +59.8
   * - ``sfr_detect``
     - 217,676
     - +105.1
     - +1,490.2
     - +52.4
   * - ``sfr_ingest``
     - 70,532
     - +135.4
     - +1,488.1
     - +53.2
   * - ``sfr_cube_writer``
     - 50,491
     - +402.6
     - +1,482.0
     - +53.2
   * - ``sfr_ctrl``
     - 33,169
     - +317.6
     - +1,451.7
     - +61.1
   * - ``sfr_sched``
     - 31,922
     - +180.4
     - +1,488.7
     - +61.1
   * - ``sfr_fabric``
     - 27,245
     - +249.5
     - +1,482.0
     - +61.1
   * - ``sfr_output``
     - 15,807
     - +398.3
     - +1,488.6
     - +56.6
   * - ``sfr_top``
     - 1,266,299
     - +105.1
     - +2,013.0
     - +52.4

Place and route
---------------

``make pnr`` runs the stock OpenROAD flow on every block of the reduced
build, and ``make pnr UNIT=<unit>`` on one unit or, with ``BLOCK`` and
``CUT``, on one block of it. Large units are laid out as their child
instances and the rests of the split instances. The place-and-route blocks
document gives the method, the list of blocks of the reduced build with
their cells, and the routes made on it.

Before the flows the target runs ``syn/pnr/check_ram.py`` (see RAM macros
below), and after each flow ``syn/pnr/report.py`` gives cells, utilization,
setup and hold slack at the WC and BC corners, unrouted nets and router DRC
violations. The report fails on a missing figure, an unparsed line or a
violation. A block passes only when every net is routed with no router DRC
violation and no negative setup or hold slack at either corner.

RAM macros
~~~~~~~~~~

The flow's synthesis maps every RAM wrapper array over 4,096 bits to the
platform's ``fakeregfile_128x64`` macros, which have one read and one write
port of 128 words of 64 bits. An array is tiled by depth and width, with a
bank select on the read data. The platform's single-port ``fakeram7`` macros
cannot serve the wrapper's simultaneous read and write. A 1,024 x 39 array
takes eight macros with 25 of the 64 bits unused in each. The write enable of
a mapped array drives every bit of the write mask, a fanout of up to one pin
per data bit that the flow has to buffer.

The Liberty model of the register file gives timing only, so the simulation
model in ``syn/pnr/sim`` defines its behaviour:

* A read of the word being written returns the old data.
* The read data holds while the read enable is low.
* Each bit of the write mask enables its bit when high.

These rules are assumed, not taken from the platform.
``syn/pnr/check_ram.py`` simulates five mapped shapes (64 x 170, 1,024 x 39,
512 x 121, 31 x 221 and an unmapped 64 x 64) for 20,000 random cycles each
against ``sfr_ram_array``, and it passes with every cycle equal. A wrong bank
select and a write-through model, each planted in a copy, failed it.

Point output run
~~~~~~~~~~~~~~~~

``sfr_output`` ran from the start on the RTL and scripts of commit
``d0d8565`` with ``make pnr UNIT=sfr_output JOBS=3``, which took 106 minutes
on the shared machine. It is routed to the end with no unrouted net and no
router DRC violation. It meets setup at both corners and hold at WC, but it
fails hold at BC by 34.5 ps, so this run does not pass ``make pnr``.

.. list-table:: ``make pnr UNIT=sfr_output`` at ``d0d8565``, after the final stage
   :header-rows: 1

   * - Figure
     - Value
   * - Stage reached
     - Finish
   * - Cells
     - 20,041, with 8 macros
   * - Utilization
     - 52.6%
   * - WC setup / hold slack
     - +108.0 / +59.4 ps
   * - BC setup / hold slack
     - +665.0 / −34.5 ps
   * - Unrouted nets
     - 0
   * - Router DRC violations
     - 0

The slack of the table is from ``syn/pnr/report.py`` with the parasitics
extracted after the final stage. After global route the same script gave
+184.1 / +20.2 ps at WC and +658.2 / +20.1 ps at BC with placement
parasitics, and the flow's own figure was +130.0 ps setup and +20.0 ps hold
at WC.

.. list-table:: Run time of ``sfr_output``
   :header-rows: 1

   * - Step
     - Time
     - Note
   * - Synthesis to the end of global route
     - 42 min
     - Pin access took 19 min
   * - Detailed routing
     - 63 min
     - Peak of 6.9 GB with 3 threads. Its passes left 4,053, 377, 185 and 8
       violations, and the passes that followed cleared the last ones

Hold at the fast corner
~~~~~~~~~~~~~~~~~~~~~~~

Every BC hold failure of ``sfr_output`` is on an output port. Output ports
are timed against the virtual clock ``clk_port``, whose 250 ps source latency
stands for the clock tree on the other side of the port and is the same at
both corners. The unit's own clock tree has a latency of about 137 ps at BC.
The worst path runs from the flop of ``output_sched_summary[2]`` through a
hold buffer to the port and arrives at 215.5 ps against the required 250 ps.
After global route the BC hold slack was +20.1 ps with placement parasitics,
so the failure appeared only with the parasitics extracted after detailed
routing. The constraints were left as they are. The place-and-route blocks
document, section Hold at the fast corner, gives the hold margin of the
later routes.

Other units
~~~~~~~~~~~

The table gives the earlier attempts at whole units, made before the block
list. Since then ``sfr_sched`` and ``sfr_ctrl`` have been routed whole
(place-and-route blocks document, section Routed blocks).

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Stage reached
   * - ``sfr_sched``
     - ``d0d8565``
     - 35,565 cells and 51.8% utilization after floorplanning, stopped in
       global placement
   * - ``sfr_sched``
     - ``106ae73``
     - Through global route with WC setup +85.8 ps and hold +20.1 ps and BC
       setup +791.1 ps and hold +22.2 ps. Detailed routing was stopped by the
       out-of-memory killer at 10 GB
   * - ``sfr_fabric``
     - ``c9dc3b1``
     - Synthesis only (32,310 cells)
   * - ``sfr_cube_writer``, ``sfr_ingest``, ``sfr_detect``
     - ``c9dc3b1``
     - Not started
   * - ``sfr_range``, ``sfr_doppler``, ``sfr_angle``
     - None
     - Not started

Gate-level checks
-----------------

The gate-level checks run on netlists of the reduced build that
``syn/run_synth.py`` wrote under ``build/synth/reduced``. ``make gate-reset``
last ran on the netlists of ``make synth-reduced`` at commit ``4116f0e``, and
``make gate`` and ``make gate-unit`` on the ``sfr_output`` netlist of commit
``d0d8565``. The netlists are the synthesis output before buffering, with
``dv/gate/sfr_gate_ram.v`` for the RAM macros. Icarus Verilog simulates them
on the platform's ASAP7 cell models. Verilator uses the platform's
combinational cell models and ``dv/gate/sfr_gate_flops.v`` for the
flip-flops (see Flip-flop models below).

.. list-table:: Gate-level results on the reduced build
   :header-rows: 1

   * - Unit
     - Cells at ``4116f0e``
     - Outputs checked from X
     - From X (``make gate-reset`` at ``4116f0e``)
     - In the top-level test (``make gate``)
   * - ``sfr_output``
     - 15,807
     - ``angle_output_ready``, ``output_sched_summary_valid``,
       ``output_fabric_req_valid``, ``output_fabric_wdat_valid``
     - Pass, 8 s
     - Pass with the netlist of ``d0d8565``, 390,062 cycles, both heads'
       rings match the model exactly
   * - ``sfr_ctrl``
     - 33,169
     - ``pready``, ``pslverr``, ``irq_head``, ``irq_safety``,
       ``ctrl_tbl_wr_valid``
     - Pass, 26 s
     - Elaborated with the ``sfr_output`` and ``sfr_sched`` netlists of an
       earlier RTL (``run_gate.py top --lint``), not built
   * - ``sfr_sched``
     - 31,922
     - ``sched_range_valid``, ``sched_doppler_valid``,
       ``sched_detect_pop_valid``
     - Pass, 17 s
     - Elaborated as above, not built
   * - ``sfr_fabric``
     - 27,245
     - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
       ``m_axi_arvalid``, ``m_axi_rready`` and the client handshakes
       (9 outputs)
     - Pass, 12 s
     - Not run
   * - ``sfr_cube_writer``
     - 50,491
     - ``cube_sched_written_valid``, ``cube_fabric_req_valid``,
       ``cube_fabric_wdat_valid``
     - Pass, 20 s
     - Not run
   * - ``sfr_ingest``
     - 70,532
     - ``s_axis_tready``, ``ingest_sched_cc_ready``,
       ``ingest_sched_pipe_ready``, ``ingest_range_valid``
     - Pass, 30 s
     - Not run
   * - ``sfr_detect``
     - 217,676
     - ``doppler_detect_ready``, ``detect_sched_cell_valid``,
       ``detect_angle_valid``
     - Pass, 91 s
     - Not run
   * - ``sfr_range``
     - 251,512
     - ``range_cube_valid``, ``range_sched_done_valid``,
       ``range_sat_valid``
     - Fail, all three X from cycle 57, 105 s
     - Not run
   * - ``sfr_doppler``
     - 304,187
     - ``doppler_sched_ready``, ``doppler_sched_fence_valid``,
       ``doppler_sched_hold_valid``, ``doppler_sat_valid``,
       ``doppler_detect_valid``, ``doppler_fabric_req_valid``,
       ``doppler_fabric_wdat_valid``
     - Fail, ``doppler_sat_valid`` X from cycle 58, 229 s
     - Not run
   * - ``sfr_angle``
     - 263,696
     - ``angle_sched_ready``, ``angle_sched_frame_done_valid``,
       ``angle_sched_hold_valid``, ``angle_sat_valid``,
       ``angle_output_valid``, ``angle_fabric_req_valid``
     - Pass, 144 s
     - Not run
   * - ``sfr_top``, whole netlist
     - 1,266,299
     - Not run
     - Not run
     - Not run

Reset from X
~~~~~~~~~~~~

In the reset check each netlist runs alone in Icarus Verilog with every flop
and RAM word at X, the inputs at 0 and the resets held for 16 cycles. Every
listed output must be 0 or 1 in each of the 64 cycles after the release.
Before each netlist, a copy with its first listed output XORed with a
register that is never reset must fail on that output. The time in the table
is the compile and simulation of both copies.

``make gate-reset GATE_JOBS=2`` ran on the netlists of commit ``4116f0e`` and
took 11 min 39 s. Every planted copy failed, as it must. Eight units pass,
and ``sfr_range`` and ``sfr_doppler`` fail, so the target fails.

Both failures come from the SECDED decode of an FFT feedback delay that is
held in RAM (a delay of 15 words or more). Each delay word keeps the stage's
valid flag in one code word with data bits. While the data path is still
filling from X, those data bits are written as X, and the syndrome over them
is X, so the corrected flag is X although the stored flag is 0. A copy of the
generated testbench that prints the delay words of ``sfr_range``'s first
pipeline shows it. The delay of stage 6 (15 words) is filled in cycle 15
after the release, and its read word then holds a stored flag of 0 with all
54 other data bits of that code word at X, because they were written while
the delay of stage 7 (31 words) was not yet filled. From that cycle the
stage's feedback flag is X, and it reaches the outputs in cycle 57. In
``sfr_doppler`` the feedback flag of stage 6 turns X in cycle 15 in the same
way, and the flags of stages 2 to 7 are X by cycle 46. The angle engine's
delays are shorter than 15 words and are kept in flip-flops without SECDED.

In silicon the check bits of a word are written from the same data bits, so
the syndrome is zero and the flag keeps its stored 0. The failure is
therefore taken to be X pessimism of the simulation, not a fault of the
design, but this is reasoned and no run shows it. The RTL and the check were
left as they are.

Flip-flop models
~~~~~~~~~~~~~~~~

Verilator does not order the platform's flip-flop primitives after the
nonblocking assignments of the same clock edge. A netlist flop's new value is
already visible to an ``always`` block that samples it on that edge, so the
RAM macro model took the next cycle's address, data and enables, and an RTL
unit next to a netlist saw the netlist's outputs one cycle early. A small
Verilator run shows it: a platform flop that feeds a behavioural register on
the same clock passed its new value to the register in each of 997 cycles.
On the platform's models the point output testbench with the ``sfr_output``
netlist failed each of the four tests that finished (``basic``,
``backpressure``, ``ring_full`` and ``abort``) within 46 cycles, with a ring
entry written in place of the first record or a partial burst.

The models in ``dv/gate/sfr_gate_flops.v`` keep the platform's cell names and
pins and use nonblocking assignments. Before each Verilator build
``run_gate.py`` simulates each of the nine models against the platform's cell
in Icarus Verilog for 4,000 random cycles, with the asynchronous set and
reset moving between clock edges, and all 143,992 compared samples are
equal. A copy with a negative-edge flop on the rising edge and a copy with
the reset value inverted each failed the comparison. The set-reset model
does not cover both asynchronous inputs low at once, so a netlist whose
set-reset flops have neither input tied high is refused.

Netlist runs
~~~~~~~~~~~~

With these models ``make gate-unit`` passes all 12 tests of the point output
testbench on the ``sfr_output`` netlist of commit ``d0d8565``, at two heads.
The unit's bound checker ``sfr_output_checker`` reads internal signals and is
left out of that build.

``make gate`` passes ``top_reduced_build`` with the ``sfr_output`` netlist of
commit ``d0d8565`` in place of its RTL. The run took 390,062 cycles with no
APB, memory or testbench error, and each head's ring held 6 entries
(4 records and 2 summaries) equal to the model's. The testbench build took
34 minutes with 2 compile jobs on the shared machine. An earlier top-level
run on the platform's flip-flop models had failed, and it was not repeated.

A build of the top-level testbench with the ``sfr_output``, ``sfr_sched`` and
``sfr_fabric`` netlists of commit ``d0d8565``
(``make gate GATE_UNITS="sfr_output sfr_sched sfr_fabric"``) was still
compiling after 70 minutes and was stopped. The
scheduler and fabric netlists have therefore not run in the top-level test.

With a netlist in place of a unit, the bound checkers that read its internals
cannot bind and are left out. These are ``sfr_output_checker`` for
``sfr_output``, and ``sfr_sched_checker``, ``sfr_sched_trace_checker`` and
``sfr_doppler_rate_checker`` for ``sfr_sched``. ``sfr_sched_dwrr_checker``
and ``sfr_sched_turn_trace_checker`` have no instance inside the scheduler's
netlist, and ``sfr_ram_checker`` and ``sfr_ram_ecc_tap_checker`` have none on
the RAMs inside a netlist.

Open items
----------

The README's known issues give these items in short and point here.

* Not every block of the reduced build passes ``make pnr``. The README,
  section Measured results, gives the blocks that pass, and the
  place-and-route blocks document, section Routed blocks, gives their runs.
  The mapped RAM arrays rest on the assumed behaviour of the register file
  model (see RAM macros).
* The reset check covers the ten units of the reduced build, each alone,
  and ``sfr_range`` and ``sfr_doppler`` fail it on the SECDED decode of
  their FFT delays (section Reset from X). Only ``top_reduced_build`` has
  run on a netlist, with ``sfr_output`` in place of its RTL, and it passes
  with the flip-flops simulated on ``dv/gate/sfr_gate_flops.v``.
* The earlier top-level failure was not run again on the platform's flip-flop
  models. That their ordering under Verilator caused it rests on the unit
  testbench, which fails on them and passes on ``dv/gate/sfr_gate_flops.v``.
* The whole reduced netlist was neither run in the top-level test nor
  started from X in Icarus Verilog (``run_gate.py reset --whole``), so the
  top's own glue, its reset synchronizer included, was not checked from X.
* The reset check holds every input at 0, so it does not show that the
  outputs stay known while an input is X. The Verilator run is two-state and
  cannot show an X.
* The check that a netlist belongs to the checked-out RTL compares the commit
  of the last synthesis run in the folder, so a unit netlist left there by an
  older run is not told apart.
* The full build was last timed on the RTL of ``e91eb79``, in two runs under
  the earlier constraints (``make synth`` at ``d0d8565`` for the six units
  unchanged since, and the five changed units and the linked top again at
  ``e91eb79``). It has not been timed on the current RTL or SDC.
