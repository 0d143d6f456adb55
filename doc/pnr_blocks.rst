Silverfish-RSP place-and-route blocks
=====================================

Blocks for place and route
--------------------------

A route must finish within about four hours on the project's machine, so no
routed block is larger than about 40,000 cells. A unit of the reduced build
at or under that size is one block. A larger unit is split. Its child
instances are cut out, largest first, until the rest of the unit (its own
logic and the children not cut) is at or under the limit, and a cut child
that is still over the limit is split in the same way. The rest of every
split instance is a block of its own. Every cell of a unit therefore belongs
to exactly one block, and a small child stays inside a larger rest instead of
being routed alone with few cells behind many ports.

A leaf instance over the limit has no children to cut. It stays one block,
which is marked over the limit and not routed. Identical instances, which
have the same module and the same parameter values, are routed once. An
instance identical to one split before it is cut in the same way, and two
rests are identical only when their instances are and the same children are
cut from them.

The top's own logic belongs to no unit and therefore to no block, so
``make pnr`` does not lay it out. It is ``u_glue`` with the core reset
synchronizer ``u_core_reset_sync`` inside it, 53 cells in all (48 and 5).

Running the layout
------------------

Without a unit, ``make pnr`` lays out every block of the reduced build::

   make pnr BUILD=<folder> JOBS=3

The target runs ``syn/pnr/run_pnr.py``. It first makes the block list from
the current RTL (see Block list), then checks the register file macro model
with ``syn/pnr/check_ram.py``, and then takes every block that is routed,
largest first, through the OpenROAD flow. Two flows run at a time, with
``JOBS`` split between them. Each block has its own work folder
``<BUILD>/pnr/<design name>``, which is removed before its flow starts, so
nothing of an earlier run is reused. After each flow the figures of
``syn/pnr/report.py`` are read.

At the end the script prints one line per block with its cells,
utilization, setup and hold slack at WC and BC, unrouted nets, router DRC
violations and the verdict, and writes the lines to
``<BUILD>/pnr/summary.txt``. A block passes when every net is routed with no
router DRC violation and no negative setup or hold slack at either corner.
A block identical to a routed one gets the line of that block. The target
fails when a block fails, when a flow stops or cannot be reported, and when
a block is over the limit. Note that the hierarchical synthesis reads the
committed RTL while the flow reads the work tree, so the script refuses to
start when ``rtl/`` has changes that are not committed.

With ``UNIT`` the target lays out one block. ``BLOCK`` is its instance path
inside the unit, and ``CUT`` lists the instances cut out of it, by their
paths relative to the block. The table at the end of this document gives
both for every block::

   make pnr UNIT=sfr_output BUILD=<folder> JOBS=3
   make pnr UNIT=sfr_cube_writer BLOCK=u_wqueue BUILD=<folder> JOBS=3
   make pnr UNIT=sfr_range BLOCK='g_pipe[0].u_pipe.u_fft' \
     CUT='g_stage[2].u_sdf g_stage[4].u_sdf g_stage[6].u_sdf' BUILD=<folder> JOBS=3
   make pnr UNIT=sfr_range CUT='g_pipe[0].u_pipe g_pipe[1].u_pipe' BUILD=<folder> JOBS=3

The design name, which also names the work folder, is made from these
values.

.. list-table::
   :header-rows: 1

   * - Block
     - Design name
     - Example
   * - Whole unit
     - ``<unit>``
     - ``sfr_output``
   * - Child instance
     - ``<unit>_<path>``, with each dot of the path replaced by an
       underscore and the brackets dropped
     - ``sfr_cube_writer_u_wqueue``
   * - Rest of an instance
     - ``<unit>_<path>_rest``
     - ``sfr_range_g_pipe0_u_pipe_u_fft_rest``
   * - Rest of a unit
     - ``<unit>_rest``
     - ``sfr_range_rest``

How a block is made
-------------------

The flow reads a placeholder top of the block's name
(``syn/pnr/block_stub.v``), and ``syn/pnr/block.tcl`` then elaborates the
whole unit in its place, at the parameters of the reduced build, with the
flow's own reader. It keeps the one instance as the design, so a child has
exactly the parameters that the unit passes it. A block uses the same
``config.mk`` and SDC as a whole unit.

For a rest, ``block.tcl`` flattens the instance with the cut instances kept
whole and then removes each cut instance with Yosys ``expose -evert``. Every
connection of a cut instance becomes a port of the rest, in the opposite
direction, named after the instance path (with the same changes as the
design name), two underscores and the port of the cut instance
(``g_pipe0_u_pipe__pipe_cube_beat``). The plain name is needed because the
SDC reads a bracket in a port name as a bus index. The clock pins of a cut
instance (``clk`` and ``pclk``) are not made ports, because the clock
reaches every block from the top.

The SDC gives each port a class by its name. The classes and their delays are
listed below.

.. list-table::
   :header-rows: 1

   * - Class
     - Ports
     - Input delay, max / min
     - Output delay, max / min
     - Virtual clock
   * - ``axi``
     - Named like the top's AXI4-Stream, AXI4 and interrupt ports
       (``s_axis_``, ``m_axi_``, ``irq_``)
     - 705 / 50 ps
     - 705 / 0 ps
     - ``clk_port``
   * - ``apb``
     - The APB ports of ``sfr_ctrl`` (``psel``, ``penable``, ``pwrite``,
       ``paddr``, ``pwdata``, ``pstrb``, ``pprot``, ``pready``, ``prdata``,
       ``pslverr``)
     - 3,000 / 100 ps
     - 3,000 / 0 ps
     - ``pclk_port``
   * - ``unit``
     - Every other port
     - 705 / 50 ps
     - 705 / 0 ps
     - ``clk_port``, and ``pclk_port`` for ``presetn``

``sfr_ctrl`` is the only block with ``pclk``, so it is the only block with
``apb`` ports. A port of a rest made from a cut instance begins with the
instance's name, so it always takes the ``unit`` class.

A net that runs from one cut instance straight to another, or between a cut
instance and a port of the block, becomes an input port wired to an output
port. The flow's synthesis puts a buffer on every bit of it, and the layout
routes it across the rest. It is timed from port to port, with the input
delay at one end and the output delay at the other, which are the budgets of
the blocks on either side. The rest of ``sfr_range`` is mostly such nets,
because the unit's own logic is little more than ``u_delay_ecc_merge``, so it
has few cells behind the ports of both pipelines.

Block list
----------

The block list is made in two steps. The first is a hierarchical synthesis
of every unit, which keeps each module instance and counts its cells, and the
second splits each unit at the limit and looks up each block's parameters in
the elaborated design (slang's AST)::

   python3 syn/run_synth.py --build build/synth --config reduced --hierarchy \
     --units sfr_range sfr_doppler sfr_angle sfr_detect sfr_ingest \
     sfr_cube_writer sfr_ctrl sfr_sched sfr_fabric sfr_output
   python3 syn/pnr/blocks.py --hierarchy build/synth --out blocks.rst

``make pnr`` without a unit runs both steps itself. Without ``--units`` the
hierarchical run also tries the top, which fails because it has no unit
netlists to time in this mode, so the units are named.

The hierarchical run writes to ``build/synth/reduced_hierarchy``, apart from
the netlists of the gate-level checks. It maps RAM arrays of 4,096 bits or
less to flip-flops and larger ones to one macro cell each, as the layout flow
does, but it optimizes each module alone. The layout flow's own synthesis
of a block therefore gives somewhat more cells (16,149 against 13,947 for
``u_wqueue`` of the cube writer, macros included), and a rest gets a buffer
on every bit of a net that crosses it. The limit applies to the counts of the
hierarchical run.

Identical instances are found from the elaborated design, where they share
the module and every parameter value, and a type parameter names the same
type (two ``sfr_fifo`` instances of one depth but different payloads are not
identical). Their cell counts can differ, because each instance is mapped on
its own. The largest difference in the list is 428 cells, between the rests of
the two ``u_fft`` instances of ``sfr_range`` (23,558 and 23,986 cells).

Hold at the fast corner
-----------------------

The hold repair margin is 60 ps (``HOLD_SLACK_MARGIN`` in
``syn/pnr/config.mk``), because ``sfr_output`` loses about 55 ps of BC hold
slack on its output ports between global and detailed routing. The margin
applies at every endpoint, and at BC each data input of a register file
macro needs about three hold buffers to reach it. With the repair's default
limit of 20 % of the instances in buffers, ``sfr_output`` stops in clock tree
synthesis with RSZ-0060 after 3,961 hold buffers, when its worst hold slack
with placement parasitics is already +34.4 ps. ``syn/pnr/hold_repair.tcl``
therefore passes the repair a limit of 50 % (``SFR_HOLD_BUFFER_PERCENT``)
after clock tree synthesis and after global route. The limit changes no
constraint, port delay or path.

Die size
--------

The die is sized from the configured utilization of 50 %
(``CORE_UTILIZATION``), which ``syn/pnr/floorplan.tcl`` lowers before the
floorplan in two cases. A block whose macros take much of the core is given
a die on which the 50 % holds with each macro counted with its halo, where no
standard cell goes. The cube writer's ``g_head[0].u_head``, with 18,000 um2 of
register file macros and 2,200 um2 of cells, otherwise stopped in clock tree
synthesis because its hold buffers found no free rows (DPL-0036), and it gets
31.4 %. A block whose ports need more pin slots than that die's perimeter
has (0.0975 um per slot, from the pin placer's count of 4,320 slots on
420.76 um) is given a die with 0.11 um of perimeter per port. ``sfr_ctrl`` at
the reduced top's ``ECC_PORTS`` of 20 has 4,651 ports, which stopped the pin
placer at 50 % (PPL-0024), and it gets 33.5 %. A block with neither keeps
50 %, and ``sfr_sched`` is such a block. The hook changes no constraint and
no cell, only the die.

``sfr_output`` and ``u_wqueue`` hold macros and were routed before the hook,
at 50 %. With the hook their dies would be larger, and they were not run
again.

Routed blocks
-------------

The table gives the blocks routed to the end at 2,350 ps and their figures.
Every route in it meets the pass condition of ``make pnr`` (see Running the
layout). Each block ran whole through ``make pnr`` with the commit of its
row, and the figures are from ``syn/pnr/report.py`` after the finish stage.
The slack of each corner is the worst over the clock, port and asynchronous
path groups, so it includes the recovery and removal checks of every
flip-flop's reset pin and, in ``sfr_ctrl``, the bounded paths between ``clk``
and ``pclk``. The machine ran up to two layouts at a time beside other builds
and tests, at a load average of 7 to 15 on its 8 cores.

.. list-table::
   :header-rows: 1

   * - Block
     - Commit
     - Cells
     - Utilization
     - WC setup / hold
     - BC setup / hold
     - Unrouted nets, DRC
     - Make target
   * - ``sfr_output``
     - ``2cc0826``
     - 25,594
     - 56.4%
     - +75.4 / +111.2 ps
     - +659.3 / +15.6 ps
     - 0, 0
     - ``make pnr UNIT=sfr_output``
   * - ``sfr_cube_writer`` ``u_wqueue`` (5 macros)
     - ``0dc4595``
     - 22,107
     - 56.7%
     - +294.5 / +108.7 ps
     - +829.4 / +13.7 ps
     - 0, 0
     - ``make pnr UNIT=sfr_cube_writer BLOCK=u_wqueue``
   * - ``sfr_sched``
     - ``178acf6``
     - 52,827
     - 64.9%
     - +107.5 / +98.8 ps
     - +825.6 / +14.1 ps
     - 0, 0
     - ``make pnr UNIT=sfr_sched``
   * - ``sfr_range`` ``g_pipe[0].u_pipe.u_fft.g_stage[7].u_sdf``
       (earlier split, not a block of the list)
     - ``0dc4595``
     - 13,192
     - 57.8%
     - +562.2 / +93.9 ps
     - +1,026.7 / +28.4 ps
     - 0, 0
     - ``make pnr UNIT=sfr_range BLOCK='g_pipe[0].u_pipe.u_fft.g_stage[7].u_sdf'``
   * - ``sfr_ctrl``
     - ``bf6ad0d``
     - 62,259
     - 44.3%
     - +193.9 / +107.7 ps
     - +936.6 / +9.4 ps
     - 0, 0
     - ``make pnr UNIT=sfr_ctrl``
   * - ``sfr_ctrl`` at ``ECC_PORTS = 1`` (wrong parameter, superseded)
     - ``9dff03d``
     - 52,590
     - 63.3%
     - +191.3 / +119.2 ps
     - +921.2 / +13.2 ps
     - 0, 0
     - ``make pnr UNIT=sfr_ctrl``

The sources, constraints and parameters of ``sfr_output``, ``u_wqueue`` and
``sfr_sched`` are the same at ``95bccc1`` as at the commit of their rows.
Since those commits ``syn/pnr/config.mk`` has gained the make variables that
select a rest, which a whole unit or an uncut child does not use, and
``syn/pnr/run_pnr.py`` passes the flow every parameter that the reduced top
gives the unit. For these three blocks the values are the ones they were
routed with (``sfr_sched`` now also gets ``TILE_SIZE = 16384``, its default).
The SDC's reset false path, changed after ``2cc0826``, finds no reset
synchronizer in ``sfr_output``, so that block's constraints are the same.
``sfr_sched`` has 34,104 cells in the hierarchical synthesis, and its hold
buffers take it past the 40,000-cell guideline after layout.

The range block ``g_stage[7].u_sdf`` is not a block of the list at the end of
this document. It was routed alone under an earlier split of the units, and
the list now keeps it inside the rest of ``g_pipe[0].u_pipe.u_fft``, so its
route covers no block that ``make pnr`` lays out. Its row is kept as a
measured run of the flow settings.

The ``sfr_ctrl`` route was made with ``ECC_PORTS`` at its default of 1,
because the flow was then given only ``NUM_HEADS`` and ``RANGE_FFT_SIZE``.
The reduced top passes 20. That route therefore has 19 fewer ECC event inputs
and does not contain the two-stage merge tree of ``u_ecc`` (4,455 cells at 20
ports in the hierarchical synthesis), and it does not cover the reduced
build's ``sfr_ctrl``. Since ``6d6cebe`` the flow gets every parameter of the
reduced top. The reduced build's ``sfr_ctrl``, at ``ECC_PORTS = 20``, was routed at
``bf6ad0d`` (first row for it in the table). Its 4,651 ports stopped the pin
placer at 50 % utilization, and the die rule gave it 33.5 % (see Die size).
The die rule changed at ``55a9182`` in ways that give ``sfr_ctrl`` the same
33.5 %, and its sources and constraints are the same at the landing.

The route of ``sfr_fabric`` at ``178acf6`` was ended by the kernel's
out-of-memory killer 38 minutes into detailed routing, at a peak of 10.4 GB,
while a second route ran beside it. It has not been run again, and
``sfr_fabric`` has no routed layout.

The cube writer's ``g_head[0].u_head`` at ``6d6cebe`` stopped in clock tree
synthesis after 2,802 hold buffers, which detailed placement could not
legalize (DPL-0036), because its 64 register file macros with their halos
took three quarters of the core (see Die size). It has not been run again
with the die rule. Detection's rank lane ``u_seq.u_rank.g_lane[0].u_lane`` at
``95bccc1`` (identical to four other lanes of the list) reached detailed
routing with 17,500 cells, 49.2 % utilization, WC setup +141.3 ps and BC hold
+60.0 ps after global route (``report.py --stage grt``), and it was ended in
the fourth iteration of detailed routing, 2,494 violations left after 85
minutes, so that the ``sfr_ctrl`` route beside it kept enough memory.

.. list-table:: Reset and crossing paths of the routed blocks (ps)
   :header-rows: 1

   * - Block
     - WC recovery / removal
     - BC recovery / removal
   * - ``sfr_output``
     - +1,096.0 / +134.7
     - +1,274.7 / +202.9
   * - ``u_wqueue``
     - +1,392.9 / +142.4
     - +1,392.9 / +215.8
   * - ``sfr_sched``
     - +920.8 / +149.8
     - +1,151.1 / +199.0
   * - ``g_stage[7].u_sdf``
     - +1,407.2 / +118.5
     - +1,416.8 / +200.3
   * - ``sfr_ctrl``
     - +931.6 / +143.1
     - +1,157.9 / +59.9
   * - ``sfr_ctrl`` at ``ECC_PORTS = 1``
     - +892.4 / +129.1
     - +1,153.7 / +72.2

In the ``sfr_ctrl`` route the paths between ``clk`` and ``pclk``, each bounded
to one period of the receiving clock, have +2,180.4 ps of slack at WC and
+2,272.5 ps at BC, and the ``pclk`` flip-flops +6,512.7 ps setup and +58.4 ps
hold at their worst corner (+2,170.7, +2,267.2, +6,405.1 and +58.8 ps in the
route at ``ECC_PORTS = 1``).

.. list-table:: Hold buffers and run times of the routed blocks
   :header-rows: 1

   * - Block
     - Hold buffers after clock tree synthesis
     - Hold buffers after global route
     - Detailed routing
     - Whole flow
   * - ``sfr_output``
     - 4,415
     - 1,250
     - 43 min
     - 70 min
   * - ``u_wqueue``
     - 4,305
     - 529
     - 32 min
     - 53 min
   * - ``sfr_sched``
     - 9,588
     - 1,122
     - 92 min
     - about 145 min
   * - ``g_stage[7].u_sdf``
     - 3,799
     - 48
     - 15 min
     - 25 min
   * - ``sfr_ctrl``
     - 12,124
     - 2,498
     - 77 min
     - 147 min
   * - ``sfr_ctrl`` at ``ECC_PORTS = 1``
     - 8,580
     - 2,029
     - 112 min
     - 155 min

``sfr_ctrl`` has 37,667 cells after the flow's synthesis (34,809 at
``ECC_PORTS = 1``), and its hold buffers take it past the guideline after
layout, as they take ``sfr_sched``. The tightest figure of every route is BC hold, which the 60 ps margin
left at +9.4 to +28.4 ps after routing, on output ports (``clk_port``) in
every route.

Earlier splits of the units made smaller blocks, and four of them stopped
before routing. None of them is a block of the list at the end of this
document, because the three range instances are inside the rest of ``u_fft``
and ``u_push`` is inside the rest of ``sfr_detect``. All four ran with the
hold repair's limit of 50 % (see Hold at the fast corner). Their figures are
kept because they show where that limit runs out: a block with few cells
behind many ports needs more hold buffers than half its instances. The
partition therefore keeps a small child inside a larger rest instead of
routing it alone.

Three small range blocks stopped in clock tree synthesis at ``e0e05a5``,
where the hold repair reached its buffer limit (RSZ-0060) before every
endpoint met the 60 ps margin: ``u_cross`` (5,013 instances, 2,838 hold
buffers, worst hold -12.1 ps with placement parasitics), ``g_stage[3].u_sdf``
(6,282 instances, 3,496 buffers, -10.7 ps) and ``g_stage[5].u_sdf`` (7,657
instances, 4,344 buffers, +5.8 ps). Their worst endpoints are output and side
ports, so their hold is set by the ports' minimum delays.

Detection's ``u_push`` (2,381 instances, 1,839 ports) was a block of the same
kind at ``fbb32f3``, and its own module is unchanged since. At the
config's 50 % utilization its die has too short a perimeter for its ports
(PPL-0024), and with ``CORE_UTILIZATION=15`` given on the command line it
stopped in clock tree synthesis at RSZ-0060 after 1,742 hold buffers, with
451 endpoints to repair and the worst hold 29.5 ps short of the 60 ps margin
with placement parasitics, all on output ports.

Blocks with few cells behind many ports
---------------------------------------

A block of the list can still stop in one of the two ways of ``u_push`` when
it has many ports and few cells. Its die may have too short a perimeter for
its pins (PPL-0024), which the die rule now prevents by giving it a larger die
(see Die size), or the hold repair may reach its buffer limit (RSZ-0060),
because every port bit needs hold buffers to meet the 60 ps margin. The ratio
of port bits to the square root of the cell count compares the pins that a
block needs with the perimeter that its area gives. The table lists the
three blocks of the list with the highest ratio next to blocks that have
been through the flow.

.. list-table::
   :header-rows: 1

   * - Block
     - Port bits
     - Cells
     - Ratio
     - Flow result
   * - ``sfr_doppler`` rest
     - 15,394
     - 36,636
     - 80.4
     - not run
   * - ``sfr_range`` rest
     - 2,362
     - 1,460
     - 61.8
     - not run
   * - ``sfr_angle`` rest
     - 8,731
     - 25,667
     - 54.5
     - not run
   * - ``sfr_detect`` ``u_push`` (earlier split)
     - 1,839
     - 2,156
     - 39.6
     - stopped at PPL-0024, and at RSZ-0060 at 15 % utilization
   * - ``sfr_ctrl``
     - 4,651
     - 35,546
     - 24.7
     - stopped at PPL-0024 at 50 %, routed at 33.5 % with the die rule
   * - ``sfr_sched``
     - 3,817
     - 34,104
     - 20.7
     - routed

The counts are from the hierarchical synthesis. The port bits of a rest are
those of its instance plus those of its cut instances, less one clock bit for
each cut instance. Most of the port bits of the ``sfr_range`` rest are nets
that only cross it (see How a block is made). The three rests are above the
ratio of ``u_push``, while every other block of the list is below it (the
highest is the rest of ``sfr_detect`` at 33.5). This is reasoning from the
counts only. None of the three rests has been run through the flow, and
whether they stop is not known.

Blocks of the reduced build
---------------------------

The list below was made with ``syn/pnr/blocks.py`` as in Block list, with the
parameters of every instance from the RTL of commit ``95bccc1``. The cell
counts of ``sfr_detect`` are from a hierarchical synthesis of ``95bccc1``. The
counts of the other nine units are from the hierarchical synthesis of
``178acf6``, which was not run again for them, because their RTL is the same
at both commits. Only files under ``rtl/detect`` and the file list
``rtl/sfr_top.f`` changed between the two, and the hierarchical synthesis
script ``syn/synth.tcl`` did not change. Note that two runs on the same RTL
need not give the same counts. Detection modules that did not change moved by
up to 54 cells between the two runs (``u_seq.u_feed_fifo`` has 15,689 cells at
``178acf6`` and 15,743 at ``95bccc1``).

The list has 68 blocks, and 55 routes after identical instances. No block is
over the limit. Detection's rank and CFAR logic, which were leaves of 103,085
and 47,713 cells at ``178acf6``, are now split into child instances. The rest
of ``u_seq.u_rank`` has its five lanes cut out, and the rest of ``u_cfar`` has
its delay line ``u_delay`` cut out.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Blocks
     - Routes
   * - ``sfr_range``
     - 319,924
     - 13
     - 7
   * - ``sfr_doppler``
     - 356,335
     - 14
     - 14
   * - ``sfr_angle``
     - 295,833
     - 13
     - 13
   * - ``sfr_detect``
     - 238,829
     - 12
     - 8
   * - ``sfr_ingest``
     - 188,740
     - 9
     - 6
   * - ``sfr_cube_writer``
     - 54,822
     - 3
     - 3
   * - ``sfr_ctrl``
     - 35,546
     - 1
     - 1
   * - ``sfr_sched``
     - 34,104
     - 1
     - 1
   * - ``sfr_fabric``
     - 34,490
     - 1
     - 1
   * - ``sfr_output``
     - 16,780
     - 1
     - 1

.. Generated by syn/pnr/blocks.py from the hierarchical synthesis of commit 95bccc1 for sfr_detect and 178acf6 for the other units, limit 40000 cells

.. list-table::
   :header-rows: 1

   * - Unit
     - Block (instance path)
     - Module
     - Parameters
     - Cut instances
     - Cells
     - Routed as
   * - ``sfr_range``
     - rest of the unit
     - ``sfr_range``
     - reduced build
     - ``g_pipe[0].u_pipe``, ``g_pipe[1].u_pipe``
     - 1,460
     - itself
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe`` rest
     - ``sfr_range_pipe``
     - NUM_HEADS = 2, RANGE_FFT_SIZE = 256
     - ``u_fft``
     - 10,211
     - itself
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe.u_fft`` rest
     - ``sfr_fft``
     - MAX_LOG2 = 8, TAG_W = 34
     - ``g_stage[2].u_sdf``, ``g_stage[4].u_sdf``, ``g_stage[6].u_sdf``
     - 23,558
     - itself
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe.u_fft.g_stage[2].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 2, PASS_W = 36
     - -
     - 33,732
     - itself
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe.u_fft.g_stage[4].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 4, PASS_W = 36
     - -
     - 34,844
     - itself
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe.u_fft.g_stage[6].u_sdf`` rest
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 6, PASS_W = 36
     - ``g_twiddle.u_twiddle``
     - 26,420
     - itself
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe.u_fft.g_stage[6].u_sdf.g_twiddle.u_twiddle``
     - ``sfr_fft_twiddle``
     - SPAN_LOG2 = 6
     - -
     - 30,193
     - itself
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe`` rest
     - ``sfr_range_pipe``
     - NUM_HEADS = 2, RANGE_FFT_SIZE = 256
     - ``u_fft``
     - 10,211
     - same as ``g_pipe[0].u_pipe`` rest
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe.u_fft`` rest
     - ``sfr_fft``
     - MAX_LOG2 = 8, TAG_W = 34
     - ``g_stage[2].u_sdf``, ``g_stage[4].u_sdf``, ``g_stage[6].u_sdf``
     - 23,986
     - same as ``g_pipe[0].u_pipe.u_fft`` rest
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe.u_fft.g_stage[2].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 2, PASS_W = 36
     - -
     - 33,732
     - same as ``g_pipe[0].u_pipe.u_fft.g_stage[2].u_sdf``
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe.u_fft.g_stage[4].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 4, PASS_W = 36
     - -
     - 34,882
     - same as ``g_pipe[0].u_pipe.u_fft.g_stage[4].u_sdf``
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe.u_fft.g_stage[6].u_sdf`` rest
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 6, PASS_W = 36
     - ``g_twiddle.u_twiddle``
     - 26,500
     - same as ``g_pipe[0].u_pipe.u_fft.g_stage[6].u_sdf`` rest
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe.u_fft.g_stage[6].u_sdf.g_twiddle.u_twiddle``
     - ``sfr_fft_twiddle``
     - SPAN_LOG2 = 6
     - -
     - 30,195
     - same as ``g_pipe[0].u_pipe.u_fft.g_stage[6].u_sdf.g_twiddle.u_twiddle``
   * - ``sfr_doppler``
     - rest of the unit
     - ``sfr_doppler``
     - reduced build
     - ``u_colout``, ``u_feed``, ``u_search``, ``u_tilebuf``, ``u_writer``, ``u_xbuf``
     - 36,636
     - itself
   * - ``sfr_doppler``
     - ``u_colout``
     - ``sfr_doppler_colout``
     - DOPPLER_FFT_SIZE = 512, XRING_ADDR_W = 10, PRING_ADDR_W = 9
     - -
     - 13,755
     - itself
   * - ``sfr_doppler``
     - ``u_feed`` rest
     - ``sfr_doppler_feed``
     - NUM_HEADS = 2, DOPPLER_FFT_SIZE = 512, XRING_DEPTH = 1024, PRING_DEPTH = 512, SRING_DEPTH = 1024
     - ``u_fft``
     - 11,681
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft`` rest
     - ``sfr_fft``
     - MAX_LOG2 = 9, TAG_W = 1
     - ``g_stage[2].u_sdf``, ``g_stage[4].u_sdf``, ``g_stage[6].u_sdf``, ``g_stage[8].u_sdf``
     - 23,188
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft.g_stage[2].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 9, SPAN_LOG2 = 2, PASS_W = 3
     - -
     - 33,485
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft.g_stage[4].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 9, SPAN_LOG2 = 4, PASS_W = 3
     - -
     - 34,521
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft.g_stage[6].u_sdf`` rest
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 9, SPAN_LOG2 = 6, PASS_W = 3
     - ``g_twiddle.u_twiddle``
     - 23,641
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft.g_stage[6].u_sdf.g_twiddle.u_twiddle``
     - ``sfr_fft_twiddle``
     - SPAN_LOG2 = 6
     - -
     - 30,123
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft.g_stage[8].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 9, SPAN_LOG2 = 8, PASS_W = 3
     - -
     - 38,317
     - itself
   * - ``sfr_doppler``
     - ``u_search`` rest
     - ``sfr_doppler_search``
     - PRING_DEPTH = 512, SRING_DEPTH = 1024
     - ``u_eval``
     - 20,145
     - itself
   * - ``sfr_doppler``
     - ``u_search.u_eval``
     - ``sfr_doppler_eval``
     - none
     - -
     - 25,780
     - itself
   * - ``sfr_doppler``
     - ``u_tilebuf``
     - ``sfr_doppler_tilebuf``
     - TILE_SIZE = 16384
     - -
     - 38,975
     - itself
   * - ``sfr_doppler``
     - ``u_writer``
     - ``sfr_doppler_writer``
     - WFIFO_DEPTH = 64
     - -
     - 8,675
     - itself
   * - ``sfr_doppler``
     - ``u_xbuf``
     - ``sfr_doppler_xbuf``
     - DEPTH = 1024
     - -
     - 17,413
     - itself
   * - ``sfr_angle``
     - rest of the unit
     - ``sfr_angle``
     - reduced build
     - ``u_azimuth``, ``u_elevation``, ``u_gather``, ``u_place``
     - 25,667
     - itself
   * - ``sfr_angle``
     - ``u_azimuth`` rest
     - ``sfr_angle_azimuth``
     - none
     - ``u_fft``, ``u_job_queue``
     - 33,754
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.u_fft`` rest
     - ``sfr_fft``
     - MAX_LOG2 = 6, TAG_W = 11
     - ``g_stage[2].u_sdf``, ``g_stage[4].u_sdf``
     - 15,878
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.u_fft.g_stage[2].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 6, SPAN_LOG2 = 2, PASS_W = 13
     - -
     - 33,655
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.u_fft.g_stage[4].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 6, SPAN_LOG2 = 4, PASS_W = 13
     - -
     - 34,764
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.u_job_queue``
     - ``sfr_fifo``
     - T = sfr_angle_pkg::sfr_angle_az_t, DEPTH = 8
     - -
     - 7,412
     - itself
   * - ``sfr_angle``
     - ``u_elevation`` rest
     - ``sfr_angle_elevation``
     - none
     - ``u_fft``, ``u_peak``
     - 18,060
     - itself
   * - ``sfr_angle``
     - ``u_elevation.u_fft`` rest
     - ``sfr_fft``
     - MAX_LOG2 = 4, TAG_W = 4
     - ``g_stage[2].u_sdf``
     - 9,562
     - itself
   * - ``sfr_angle``
     - ``u_elevation.u_fft.g_stage[2].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 4, SPAN_LOG2 = 2, PASS_W = 6
     - -
     - 33,542
     - itself
   * - ``sfr_angle``
     - ``u_elevation.u_peak``
     - ``sfr_angle_elevation_peak``
     - none
     - -
     - 23,558
     - itself
   * - ``sfr_angle``
     - ``u_gather``
     - ``sfr_angle_gather``
     - NUM_HEADS = 2, TILE_SIZE = 16384
     - -
     - 16,672
     - itself
   * - ``sfr_angle``
     - ``u_place`` rest
     - ``sfr_angle_place``
     - NUM_HEADS = 2
     - ``u_grid``
     - 29,046
     - itself
   * - ``sfr_angle``
     - ``u_place.u_grid``
     - ``sfr_angle_grid``
     - none
     - -
     - 14,263
     - itself
   * - ``sfr_detect``
     - rest of the unit
     - ``sfr_detect``
     - reduced build
     - ``g_line[1].u_line``, ``u_cfar``, ``u_seq``
     - 38,905
     - itself
   * - ``sfr_detect``
     - ``g_line[1].u_line``
     - ``sfr_detect_line``
     - HEAD = 2'b1, TILE_SIZE = 16384
     - -
     - 7,344
     - itself
   * - ``sfr_detect``
     - ``u_cfar`` rest
     - ``sfr_detect_cfar``
     - none
     - ``u_delay``
     - 28,556
     - itself
   * - ``sfr_detect``
     - ``u_cfar.u_delay``
     - ``sfr_detect_cfar_delay``
     - none
     - -
     - 19,802
     - itself
   * - ``sfr_detect``
     - ``u_seq`` rest
     - ``sfr_detect_seq``
     - NUM_HEADS = 2, FEED_DEPTH = 12, RANGE_DEPTH = 4, ROWQ_DEPTH = 4
     - ``u_feed_fifo``, ``u_rank``
     - 24,807
     - itself
   * - ``sfr_detect``
     - ``u_seq.u_feed_fifo``
     - ``sfr_fifo``
     - T = sfr_detect_pkg::sfr_line_word_t, DEPTH = 12
     - -
     - 15,743
     - itself
   * - ``sfr_detect``
     - ``u_seq.u_rank`` rest
     - ``sfr_detect_rank``
     - none
     - ``g_lane[0].u_lane``, ``g_lane[1].u_lane``, ``g_lane[2].u_lane``, ``g_lane[3].u_lane``, ``g_lane[4].u_lane``
     - 38,877
     - itself
   * - ``sfr_detect``
     - ``u_seq.u_rank.g_lane[0].u_lane``
     - ``sfr_detect_rank_lane``
     - none
     - -
     - 12,959
     - itself
   * - ``sfr_detect``
     - ``u_seq.u_rank.g_lane[1].u_lane``
     - ``sfr_detect_rank_lane``
     - none
     - -
     - 12,959
     - same as ``u_seq.u_rank.g_lane[0].u_lane``
   * - ``sfr_detect``
     - ``u_seq.u_rank.g_lane[2].u_lane``
     - ``sfr_detect_rank_lane``
     - none
     - -
     - 12,959
     - same as ``u_seq.u_rank.g_lane[0].u_lane``
   * - ``sfr_detect``
     - ``u_seq.u_rank.g_lane[3].u_lane``
     - ``sfr_detect_rank_lane``
     - none
     - -
     - 12,959
     - same as ``u_seq.u_rank.g_lane[0].u_lane``
   * - ``sfr_detect``
     - ``u_seq.u_rank.g_lane[4].u_lane``
     - ``sfr_detect_rank_lane``
     - none
     - -
     - 12,959
     - same as ``u_seq.u_rank.g_lane[0].u_lane``
   * - ``sfr_ingest``
     - rest of the unit
     - ``sfr_ingest``
     - reduced build
     - ``g_head[0].u_head``, ``g_head[1].u_head``
     - 38,180
     - itself
   * - ``sfr_ingest``
     - ``g_head[0].u_head`` rest
     - ``sfr_ingest_head``
     - HEAD_ID = 0, RANGE_FFT_SIZE = 256
     - ``u_window``
     - 15,862
     - itself
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_window`` rest
     - ``sfr_ingest_window``
     - HEAD_ID = 0, RANGE_FFT_SIZE = 256
     - ``g_window[0].u_window``, ``g_window[1].u_window``
     - 29,899
     - itself
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_window.g_window[0].u_window``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 128, READ_LATENCY = 2
     - -
     - 14,759
     - itself
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_window.g_window[1].u_window``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 128, READ_LATENCY = 2
     - -
     - 14,759
     - same as ``g_head[0].u_head.u_window.g_window[0].u_window``
   * - ``sfr_ingest``
     - ``g_head[1].u_head`` rest
     - ``sfr_ingest_head``
     - HEAD_ID = 1, RANGE_FFT_SIZE = 256
     - ``u_window``
     - 15,840
     - itself
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_window`` rest
     - ``sfr_ingest_window``
     - HEAD_ID = 1, RANGE_FFT_SIZE = 256
     - ``g_window[0].u_window``, ``g_window[3].u_window``
     - 29,919
     - itself
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_window.g_window[0].u_window``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 128, READ_LATENCY = 2
     - -
     - 14,759
     - same as ``g_head[0].u_head.u_window.g_window[0].u_window``
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_window.g_window[3].u_window``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 128, READ_LATENCY = 2
     - -
     - 14,763
     - same as ``g_head[0].u_head.u_window.g_window[0].u_window``
   * - ``sfr_cube_writer``
     - rest of the unit
     - ``sfr_cube_writer``
     - reduced build
     - ``g_head[0].u_head``, ``u_wqueue``
     - 30,746
     - itself
   * - ``sfr_cube_writer``
     - ``g_head[0].u_head``
     - ``sfr_cube_head``
     - RANGE_FFT_SIZE = 256, RX_NUM = 16, HEAD = 0
     - -
     - 10,139
     - itself
   * - ``sfr_cube_writer``
     - ``u_wqueue``
     - ``sfr_cube_wqueue``
     - QUEUE_DEPTH = 64, REQ_DEPTH = 16
     - -
     - 13,937
     - itself
   * - ``sfr_ctrl``
     - ``(whole unit)``
     - ``sfr_ctrl``
     - reduced build
     - -
     - 35,546
     - itself
   * - ``sfr_sched``
     - ``(whole unit)``
     - ``sfr_sched``
     - reduced build
     - -
     - 34,104
     - itself
   * - ``sfr_fabric``
     - ``(whole unit)``
     - ``sfr_fabric``
     - reduced build
     - -
     - 34,490
     - itself
   * - ``sfr_output``
     - ``(whole unit)``
     - ``sfr_output``
     - reduced build
     - -
     - 16,780
     - itself
