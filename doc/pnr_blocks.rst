Silverfish-RSP place-and-route blocks
=====================================

Blocks for place and route
--------------------------

A route must finish within about four hours on the project's machine, so no
routed block is larger than about 40,000 cells. A unit of the reduced build
under that size is routed whole. A larger unit is routed as its child
instances, and a child that is still too large is split again into its own
children. Identical instances, which have the same module and the same
parameter values, are routed once.

You route one child instance by naming its instance path inside the unit::

   make pnr UNIT=sfr_cube_writer BLOCK=u_wqueue BUILD=<folder> JOBS=2
   make pnr UNIT=sfr_ingest BLOCK='g_head[0].u_head' BUILD=<folder> JOBS=2

The flow reads a placeholder top of the block's name (``syn/pnr/block_stub.v``)
and ``syn/pnr/block.tcl`` then elaborates the whole unit in its place, at the
parameters of the reduced build, with the flow's own reader. It keeps the one
child instance, renamed to ``<unit>_<path>`` (``sfr_cube_writer_u_wqueue``),
so the child has exactly the parameters that the unit passes it. The block
uses the same ``config.mk`` and SDC as a whole unit. Its ports fall in the
SDC's ``unit`` class (705 ps maximum and 50 ps minimum input delay, 705 ps
and 0 ps output delay), except for ports named like the top's AXI4-Stream,
AXI4 or interrupt ports, which take the ``axi`` class of the same figures.
The work folder is ``<BUILD>/pnr/<unit>_<path>``, and ``syn/pnr/report.py``
prints the same figures as for a unit.

The block list is made in two steps. The first is a hierarchical synthesis
of every unit, which keeps each module instance and counts its cells, and the
second splits each unit at the limit and looks up each block's parameters in
the elaborated design (slang's AST)::

   python3 syn/run_synth.py --build build/synth --config reduced --hierarchy
   python3 syn/pnr/blocks.py --hierarchy build/synth --out blocks.rst

The hierarchical run writes to ``build/synth/reduced_hierarchy``, apart from
the netlists of the gate-level checks. It maps RAM arrays of 4,096 bits or
less to flip-flops and larger ones to one macro cell each, as the layout flow
does, but it optimizes each module alone. The layout flow's own synthesis
of a block therefore gives somewhat more cells (16,149 against 13,947 for
``u_wqueue`` of the cube writer, macros included).

Identical instances are found from the elaborated design, where they share
the module and every parameter value. Their cell counts can differ by a few
cells, because each instance is mapped on its own. The logic of a split
instance outside its children (its glue) is listed as a row of its own.
``make pnr`` cannot route glue yet, because ``BLOCK`` selects a module
instance and the glue of an instance is not one, so every glue row is a
block not routed.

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

Routed blocks
-------------

The table gives the blocks routed to the end at 2,350 ps and their figures.
The README, section Measured results, states which blocks pass ``make pnr``
(every net routed, no router DRC violation, and positive setup and hold slack
at WC and BC). Each block ran whole through ``make pnr JOBS=3`` with the
commit of its row, and the figures are from ``syn/pnr/report.py`` after the
finish stage. The slack of each corner is the worst over the clock, port and
asynchronous path groups, so it includes the recovery and removal checks of
every flip-flop's reset pin and, in ``sfr_ctrl``, the bounded paths between
``clk`` and ``pclk``. The machine ran up to two layouts at a time beside other
builds and tests, at a load average of 7 to 15 on its 8 cores.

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
   * - ``sfr_range`` ``g_pipe[0].u_pipe.u_fft.g_stage[7].u_sdf``
     - ``0dc4595``
     - 13,192
     - 57.8%
     - +562.2 / +93.9 ps
     - +1,026.7 / +28.4 ps
     - 0, 0
     - ``make pnr UNIT=sfr_range BLOCK='g_pipe[0].u_pipe.u_fft.g_stage[7].u_sdf'``
   * - ``sfr_ctrl``
     - ``9dff03d``
     - 52,590
     - 63.3%
     - +191.3 / +119.2 ps
     - +921.2 / +13.2 ps
     - 0, 0
     - ``make pnr UNIT=sfr_ctrl``

The sources and the constraints that apply to each block are the same at the
landing commit as at the commit of its row. The SDC's reset false path, changed after ``2cc0826``,
finds no reset synchronizer in ``sfr_output``, so that block's constraints
are the same. The range block's identical instance
in ``g_pipe[1]`` is not routed again.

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
   * - ``g_stage[7].u_sdf``
     - +1,407.2 / +118.5
     - +1,416.8 / +200.3
   * - ``sfr_ctrl``
     - +892.4 / +129.1
     - +1,153.7 / +72.2

In ``sfr_ctrl`` the paths between ``clk`` and ``pclk``, each bounded to one
period of the receiving clock, have +2,170.7 ps of slack at WC and +2,267.2 ps
at BC, and the ``pclk`` flip-flops +6,405.1 ps setup and +58.8 ps hold at
their worst corner.

The hold repair added 4,415 buffers after clock tree synthesis and 1,250
after global route to ``sfr_output``, 4,305 and 529 to ``u_wqueue``, 3,799
and 48 to the range block, and 8,580 and 2,029 to ``sfr_ctrl``. Detailed
routing took 43, 32, 15 and 112 minutes, and the whole flow 70, 53, 25 and
155 minutes. ``sfr_ctrl`` has 34,809 cells after synthesis, and the hold
buffers take it past the 40,000-cell guideline after layout. The tightest
figure is BC hold on output ports (``clk_port``), where the 60 ps margin
left +13.2 to +28.4 ps after routing.

Three smaller range blocks stopped in clock tree synthesis at ``e0e05a5``,
where the hold repair reached its buffer limit (RSZ-0060) before every
endpoint met the 60 ps margin: ``u_cross`` (5,013 instances, 2,838 hold
buffers, worst hold -12.1 ps with placement parasitics), ``g_stage[3].u_sdf``
(6,282 instances, 3,496 buffers, -10.7 ps) and ``g_stage[5].u_sdf`` (7,657
instances, 4,344 buffers, +5.8 ps). Their worst endpoints are output and side
ports, so their hold is set by the ports' minimum delays, and a block with few
cells behind many ports needs more hold buffers than half its instances.

Detection's ``u_push`` (2,381 instances, 1,839 ports) is in the same case on
the detection RTL of ``fbb32f3``, which is unchanged since. At the config's 50% utilization its die has too short a
perimeter for its ports (PPL-0024), and with ``CORE_UTILIZATION=15`` given on
the command line it stopped in clock tree synthesis at RSZ-0060 after 1,742
hold buffers, with 451 endpoints to repair and the worst hold 29.5 ps short of
the 60 ps margin with placement parasitics, all on output ports.

Blocks of the reduced build
---------------------------

The list below is from the hierarchical synthesis of commit ``0d5f8ce``.
The scheduler and the fabric had not finished their hierarchical synthesis
and are not listed. Two leaf instances of detection are over the limit and
have no child instances to split into: ``u_cfar`` (47,687 cells) and
``u_seq.u_rank`` (103,085 cells). They cannot be routed under the limit
without a change to the RTL. The rows of the Doppler and angle units do not
match the current RTL and must be made again.

.. Generated by syn/pnr/blocks.py from the hierarchical synthesis of commit 0d5f8ce, limit 40000 cells

.. list-table::
   :header-rows: 1

   * - Unit
     - Block (instance path)
     - Module
     - Parameters
     - Cells
     - Routed as
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe.u_fft.g_stage[2].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 2, PASS_W = 36
     - 33,729
     - itself
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe.u_fft.g_stage[3].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 3, PASS_W = 36
     - 5,284
     - itself
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe.u_fft.g_stage[4].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 4, PASS_W = 36
     - 34,870
     - itself
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe.u_fft.g_stage[5].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 5, PASS_W = 36
     - 6,608
     - itself
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe.u_fft.g_stage[6].u_sdf.g_twiddle.u_twiddle``
     - ``sfr_fft_twiddle``
     - SPAN_LOG2 = 6
     - 30,173
     - itself
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe.u_fft.g_stage[6].u_sdf.u_delay``
     - ``sfr_fft_delay``
     - WIDTH = 223, DEPTH = 15, RAM_MIN = 8
     - 21,783
     - itself
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe.u_fft.g_stage[7].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 7, PASS_W = 36
     - 7,283
     - itself
   * - ``sfr_range``
     - ``g_pipe[0].u_pipe.u_fft.u_cross``
     - ``sfr_fft_cross``
     - MAX_LOG2 = 8, SIDE_W = 40
     - 4,125
     - itself
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe.u_fft.g_stage[2].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 2, PASS_W = 36
     - 33,719
     - same as ``g_pipe[0].u_pipe.u_fft.g_stage[2].u_sdf``
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe.u_fft.g_stage[3].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 3, PASS_W = 36
     - 5,083
     - same as ``g_pipe[0].u_pipe.u_fft.g_stage[3].u_sdf``
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe.u_fft.g_stage[4].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 4, PASS_W = 36
     - 34,849
     - same as ``g_pipe[0].u_pipe.u_fft.g_stage[4].u_sdf``
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe.u_fft.g_stage[5].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 5, PASS_W = 36
     - 6,466
     - same as ``g_pipe[0].u_pipe.u_fft.g_stage[5].u_sdf``
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe.u_fft.g_stage[6].u_sdf.g_twiddle.u_twiddle``
     - ``sfr_fft_twiddle``
     - SPAN_LOG2 = 6
     - 30,173
     - same as ``g_pipe[0].u_pipe.u_fft.g_stage[6].u_sdf.g_twiddle.u_twiddle``
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe.u_fft.g_stage[6].u_sdf.u_delay``
     - ``sfr_fft_delay``
     - WIDTH = 223, DEPTH = 15, RAM_MIN = 8
     - 21,783
     - same as ``g_pipe[0].u_pipe.u_fft.g_stage[6].u_sdf.u_delay``
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe.u_fft.g_stage[7].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 8, SPAN_LOG2 = 7, PASS_W = 36
     - 7,283
     - same as ``g_pipe[0].u_pipe.u_fft.g_stage[7].u_sdf``
   * - ``sfr_range``
     - ``g_pipe[1].u_pipe.u_fft.u_cross``
     - ``sfr_fft_cross``
     - MAX_LOG2 = 8, SIDE_W = 40
     - 4,129
     - same as ``g_pipe[0].u_pipe.u_fft.u_cross``
   * - ``sfr_range``
     - ``u_delay_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 12, STAGES = 3
     - 1,456
     - itself
   * - ``sfr_range``
     - sfr_range glue
     - -
     - -
     - 4
     - itself
   * - ``sfr_range``
     - g_pipe[0].u_pipe glue
     - -
     - -
     - 10,296
     - itself
   * - ``sfr_range``
     - g_pipe[0].u_pipe.u_fft glue
     - -
     - -
     - 663
     - itself
   * - ``sfr_range``
     - g_pipe[0].u_pipe.u_fft.g_stage[6].u_sdf glue
     - -
     - -
     - 4,663
     - itself
   * - ``sfr_range``
     - g_pipe[1].u_pipe glue
     - -
     - -
     - 10,296
     - same as ``g_pipe[0].u_pipe glue``
   * - ``sfr_range``
     - g_pipe[1].u_pipe.u_fft glue
     - -
     - -
     - 663
     - same as ``g_pipe[0].u_pipe.u_fft glue``
   * - ``sfr_range``
     - g_pipe[1].u_pipe.u_fft.g_stage[6].u_sdf glue
     - -
     - -
     - 4,642
     - same as ``g_pipe[0].u_pipe.u_fft.g_stage[6].u_sdf glue``
   * - ``sfr_doppler``
     - ``u_accum_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 4, STAGES = 3
     - 578
     - itself
   * - ``sfr_doppler``
     - ``u_colout``
     - ``sfr_doppler_colout``
     - DOPPLER_FFT_SIZE = 512, XRING_ADDR_W = 10, PRING_ADDR_W = 9
     - 13,701
     - itself
   * - ``sfr_doppler``
     - ``u_ctx``
     - ``sfr_doppler_ctx``
     - NUM_HEADS = 2
     - 3,486
     - itself
   * - ``sfr_doppler``
     - ``u_feed.g_win[0].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 512, READ_LATENCY = 2
     - 181
     - itself
   * - ``sfr_doppler``
     - ``u_feed.g_win[0].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 7, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 99
     - itself
   * - ``sfr_doppler``
     - ``u_feed.g_win[1].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 512, READ_LATENCY = 2
     - 181
     - same as ``u_feed.g_win[0].u_ram``
   * - ``sfr_doppler``
     - ``u_feed.g_win[1].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 7, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 98
     - same as ``u_feed.g_win[0].u_ram_ecc``
   * - ``sfr_doppler``
     - ``u_feed.g_win[2].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 512, READ_LATENCY = 2
     - 181
     - same as ``u_feed.g_win[0].u_ram``
   * - ``sfr_doppler``
     - ``u_feed.g_win[2].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 7, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 98
     - same as ``u_feed.g_win[0].u_ram_ecc``
   * - ``sfr_doppler``
     - ``u_feed.g_win[3].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 512, READ_LATENCY = 2
     - 181
     - same as ``u_feed.g_win[0].u_ram``
   * - ``sfr_doppler``
     - ``u_feed.g_win[3].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 7, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 98
     - same as ``u_feed.g_win[0].u_ram_ecc``
   * - ``sfr_doppler``
     - ``u_feed.u_fft.g_stage[2].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 9, SPAN_LOG2 = 2, PASS_W = 3
     - 33,358
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft.g_stage[3].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 9, SPAN_LOG2 = 3, PASS_W = 3
     - 5,204
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft.g_stage[4].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 9, SPAN_LOG2 = 4, PASS_W = 3
     - 34,393
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft.g_stage[5].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 9, SPAN_LOG2 = 5, PASS_W = 3
     - 6,348
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft.g_stage[6].u_sdf.g_twiddle.u_twiddle``
     - ``sfr_fft_twiddle``
     - SPAN_LOG2 = 6
     - 29,998
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft.g_stage[6].u_sdf.u_delay``
     - ``sfr_fft_delay``
     - WIDTH = 193, DEPTH = 15, RAM_MIN = 8
     - 19,189
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft.g_stage[7].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 9, SPAN_LOG2 = 7, PASS_W = 3
     - 7,000
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft.g_stage[8].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 9, SPAN_LOG2 = 8, PASS_W = 3
     - 38,236
     - itself
   * - ``sfr_doppler``
     - ``u_feed.u_fft.u_cross``
     - ``sfr_fft_cross``
     - MAX_LOG2 = 9, SIDE_W = 7
     - 4,009
     - itself
   * - ``sfr_doppler``
     - ``u_fft_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 7, STAGES = 3
     - 850
     - itself
   * - ``sfr_doppler``
     - ``u_hold``
     - ``sfr_doppler_hold``
     - none
     - 1,198
     - itself
   * - ``sfr_doppler``
     - ``u_reader``
     - ``sfr_doppler_reader``
     - none
     - 1,011
     - itself
   * - ``sfr_doppler``
     - ``u_ring_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 5, STAGES = 3
     - 669
     - itself
   * - ``sfr_doppler``
     - ``u_search.g_pring[0].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 427
     - itself
   * - ``sfr_doppler``
     - ``u_search.g_pring[0].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 8, OWNER_HEAD = -1, HEAD_STRIDE = 0
     - 80
     - itself
   * - ``sfr_doppler``
     - ``u_search.g_pring[1].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 427
     - same as ``u_search.g_pring[0].u_ram``
   * - ``sfr_doppler``
     - ``u_search.g_pring[1].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 8, OWNER_HEAD = -1, HEAD_STRIDE = 0
     - 80
     - same as ``u_search.g_pring[0].u_ram_ecc``
   * - ``sfr_doppler``
     - ``u_search.g_pring[2].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 427
     - same as ``u_search.g_pring[0].u_ram``
   * - ``sfr_doppler``
     - ``u_search.g_pring[2].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 8, OWNER_HEAD = -1, HEAD_STRIDE = 0
     - 80
     - same as ``u_search.g_pring[0].u_ram_ecc``
   * - ``sfr_doppler``
     - ``u_search.g_pring[3].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 427
     - same as ``u_search.g_pring[0].u_ram``
   * - ``sfr_doppler``
     - ``u_search.g_pring[3].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 8, OWNER_HEAD = -1, HEAD_STRIDE = 0
     - 80
     - same as ``u_search.g_pring[0].u_ram_ecc``
   * - ``sfr_doppler``
     - ``u_search.g_sring.u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 4, DEPTH = 1024, READ_LATENCY = 2
     - 68
     - itself
   * - ``sfr_doppler``
     - ``u_search.g_sring.u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 1024, READ_LATENCY = 2, RAM_INDEX = 8, OWNER_HEAD = -1, HEAD_STRIDE = 0
     - 84
     - itself
   * - ``sfr_doppler``
     - ``u_search.u_eval``
     - ``sfr_doppler_eval``
     - none
     - 25,670
     - itself
   * - ``sfr_doppler``
     - ``u_search.u_nci_fifo``
     - ``sfr_fifo``
     - DEPTH = 32
     - 10,062
     - itself
   * - ``sfr_doppler``
     - ``u_setup``
     - ``sfr_doppler_setup``
     - NUM_HEADS = 2, TILE_SIZE = 16384
     - 3,826
     - itself
   * - ``sfr_doppler``
     - ``u_tile_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 65, STAGES = 3
     - 7,415
     - itself
   * - ``sfr_doppler``
     - ``u_tilebuf``
     - ``sfr_doppler_tilebuf``
     - TILE_SIZE = 16384
     - 38,791
     - itself
   * - ``sfr_doppler``
     - ``u_vcgen``
     - ``sfr_doppler_vcgen``
     - XRING_DEPTH = 1024, SRING_DEPTH = 1024, WFIFO_DEPTH = 64
     - 7,996
     - itself
   * - ``sfr_doppler``
     - ``u_window_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 4, STAGES = 3
     - 578
     - same as ``u_accum_ecc_merge``
   * - ``sfr_doppler``
     - ``u_writer``
     - ``sfr_doppler_writer``
     - WFIFO_DEPTH = 64
     - 8,720
     - itself
   * - ``sfr_doppler``
     - ``u_xbuf``
     - ``sfr_doppler_xbuf``
     - DEPTH = 1024
     - 17,109
     - itself
   * - ``sfr_doppler``
     - ``u_xbuf_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 16, STAGES = 3
     - 1,848
     - itself
   * - ``sfr_doppler``
     - sfr_doppler glue
     - -
     - -
     - 3,083
     - itself
   * - ``sfr_doppler``
     - u_feed glue
     - -
     - -
     - 10,564
     - itself
   * - ``sfr_doppler``
     - u_feed.u_fft glue
     - -
     - -
     - 664
     - itself
   * - ``sfr_doppler``
     - u_feed.u_fft.g_stage[6].u_sdf glue
     - -
     - -
     - 4,460
     - itself
   * - ``sfr_doppler``
     - u_search glue
     - -
     - -
     - 7,945
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.g_power[0].u_power``
     - ``sfr_angle_power``
     - none
     - 2,837
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.g_power[1].u_power``
     - ``sfr_angle_power``
     - none
     - 2,837
     - same as ``u_azimuth.g_power[0].u_power``
   * - ``sfr_angle``
     - ``u_azimuth.g_power[2].u_power``
     - ``sfr_angle_power``
     - none
     - 2,837
     - same as ``u_azimuth.g_power[0].u_power``
   * - ``sfr_angle``
     - ``u_azimuth.g_power[3].u_power``
     - ``sfr_angle_power``
     - none
     - 2,837
     - same as ``u_azimuth.g_power[0].u_power``
   * - ``sfr_angle``
     - ``u_azimuth.u_fft.g_stage[2].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 6, SPAN_LOG2 = 2, PASS_W = 13
     - 33,534
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.u_fft.g_stage[3].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 6, SPAN_LOG2 = 3, PASS_W = 13
     - 4,972
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.u_fft.g_stage[4].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 6, SPAN_LOG2 = 4, PASS_W = 13
     - 34,546
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.u_fft.g_stage[5].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 6, SPAN_LOG2 = 5, PASS_W = 13
     - 6,157
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.u_fft.u_cross``
     - ``sfr_fft_cross``
     - MAX_LOG2 = 6, SIDE_W = 17
     - 3,992
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.u_final``
     - ``sfr_ram_1r1w``
     - WIDTH = 144, DEPTH = 32, READ_LATENCY = 2
     - 1,417
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.u_final_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 32, READ_LATENCY = 2, RAM_INDEX = 14, OWNER_HEAD = -1, HEAD_STRIDE = 0
     - 63
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.u_job_queue``
     - ``sfr_fifo``
     - DEPTH = 8
     - 7,407
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.u_side_queue``
     - ``sfr_fifo``
     - DEPTH = 8
     - 5,576
     - same as ``u_azimuth.u_job_queue``
   * - ``sfr_angle``
     - ``u_azimuth.u_spectrum``
     - ``sfr_ram_1r1w``
     - WIDTH = 160, DEPTH = 512, READ_LATENCY = 2
     - 1,596
     - itself
   * - ``sfr_angle``
     - ``u_azimuth.u_spectrum_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 14, OWNER_HEAD = -1, HEAD_STRIDE = 0
     - 80
     - itself
   * - ``sfr_angle``
     - ``u_elevation.u_bypass_queue``
     - ``sfr_fifo``
     - DEPTH = 8
     - 2,882
     - same as ``u_azimuth.u_job_queue``
   * - ``sfr_angle``
     - ``u_elevation.u_fft.g_stage[2].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 4, SPAN_LOG2 = 2, PASS_W = 6
     - 33,462
     - itself
   * - ``sfr_angle``
     - ``u_elevation.u_fft.g_stage[3].u_sdf``
     - ``sfr_fft_sdf``
     - MAX_LOG2 = 4, SPAN_LOG2 = 3, PASS_W = 6
     - 5,124
     - itself
   * - ``sfr_angle``
     - ``u_elevation.u_fft.u_cross``
     - ``sfr_fft_cross``
     - MAX_LOG2 = 4, SIDE_W = 10
     - 3,993
     - itself
   * - ``sfr_angle``
     - ``u_elevation.u_peak``
     - ``sfr_angle_elevation_peak``
     - none
     - 23,587
     - itself
   * - ``sfr_angle``
     - ``u_elevation.u_side_queue``
     - ``sfr_fifo``
     - DEPTH = 8
     - 9,247
     - same as ``u_azimuth.u_job_queue``
   * - ``sfr_angle``
     - ``u_fft_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 6, STAGES = 3
     - 746
     - itself
   * - ``sfr_angle``
     - ``u_gather``
     - ``sfr_angle_gather``
     - NUM_HEADS = 2, TILE_SIZE = 16384
     - 16,582
     - itself
   * - ``sfr_angle``
     - ``u_gather_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 2, STAGES = 3
     - 396
     - itself
   * - ``sfr_angle``
     - ``u_grid_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 6, STAGES = 3
     - 746
     - same as ``u_fft_ecc_merge``
   * - ``sfr_angle``
     - ``u_input_queue``
     - ``sfr_fifo``
     - DEPTH = 8
     - 3,791
     - same as ``u_azimuth.u_job_queue``
   * - ``sfr_angle``
     - ``u_interp``
     - ``sfr_angle_interp``
     - none
     - 13,771
     - itself
   * - ``sfr_angle``
     - ``u_output_queue``
     - ``sfr_fifo``
     - DEPTH = 8
     - 5,233
     - same as ``u_azimuth.u_job_queue``
   * - ``sfr_angle``
     - ``u_place.u_grid``
     - ``sfr_angle_grid``
     - none
     - 14,319
     - itself
   * - ``sfr_angle``
     - ``u_place.u_grid_queue``
     - ``sfr_fifo``
     - DEPTH = 4
     - 2,854
     - itself
   * - ``sfr_angle``
     - ``u_place.u_meta_queue``
     - ``sfr_fifo``
     - DEPTH = 4
     - 2,438
     - same as ``u_place.u_grid_queue``
   * - ``sfr_angle``
     - ``u_place.u_tables``
     - ``sfr_angle_tables``
     - NUM_HEADS = 2
     - 1,600
     - itself
   * - ``sfr_angle``
     - ``u_place.u_write_queue``
     - ``sfr_fifo``
     - DEPTH = 16
     - 7,750
     - itself
   * - ``sfr_angle``
     - ``u_table_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 4, STAGES = 3
     - 576
     - itself
   * - ``sfr_angle``
     - sfr_angle glue
     - -
     - -
     - 459
     - itself
   * - ``sfr_angle``
     - u_azimuth glue
     - -
     - -
     - 13,679
     - itself
   * - ``sfr_angle``
     - u_azimuth.u_fft glue
     - -
     - -
     - 553
     - itself
   * - ``sfr_angle``
     - u_elevation glue
     - -
     - -
     - 5,930
     - itself
   * - ``sfr_angle``
     - u_elevation.u_fft glue
     - -
     - -
     - 464
     - itself
   * - ``sfr_angle``
     - u_place glue
     - -
     - -
     - 14,316
     - itself
   * - ``sfr_detect``
     - ``g_line[0].u_line``
     - ``sfr_detect_line``
     - HEAD = 2'b0, TILE_SIZE = 16384
     - 7,261
     - itself
   * - ``sfr_detect``
     - ``g_line[1].u_line``
     - ``sfr_detect_line``
     - HEAD = 2'b1, TILE_SIZE = 16384
     - 7,321
     - itself
   * - ``sfr_detect``
     - ``g_queue[0].u_queue``
     - ``sfr_detect_queue``
     - HEAD_ID = 0
     - 3,764
     - itself
   * - ``sfr_detect``
     - ``g_queue[1].u_queue``
     - ``sfr_detect_queue``
     - HEAD_ID = 1
     - 3,759
     - itself
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[0].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - itself
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[0].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - itself
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[1].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[1].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[2].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[2].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[3].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[3].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[4].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[4].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[5].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[5].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[6].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[6].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[7].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[0].g_bank[7].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[0].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[0].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[1].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[1].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[2].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[2].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[3].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[3].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[4].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[4].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[5].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[5].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[6].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[6].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[7].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[1].g_bank[7].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[0].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[0].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[1].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[1].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[2].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[2].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[3].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[3].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[4].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[4].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[5].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[5].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[6].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[6].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[7].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[2].g_bank[7].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[0].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[0].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[1].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[1].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[2].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[2].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[3].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[3].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[4].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[4].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[5].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[5].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[6].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[6].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 96
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[7].u_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 36, DEPTH = 512, READ_LATENCY = 2
     - 385
     - same as ``g_row_bank[0].g_bank[0].u_ram``
   * - ``sfr_detect``
     - ``g_row_bank[3].g_bank[7].u_ram_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 512, READ_LATENCY = 2, RAM_INDEX = 9, OWNER_HEAD = -1, HEAD_STRIDE = 256
     - 99
     - same as ``g_row_bank[0].g_bank[0].u_ram_ecc``
   * - ``sfr_detect``
     - ``u_cfar``
     - ``sfr_detect_cfar``
     - none
     - 47,687
     - not routed, over the limit
   * - ``sfr_detect``
     - ``u_line_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 32, STAGES = 3
     - 3,565
     - itself
   * - ``sfr_detect``
     - ``u_push``
     - ``sfr_detect_push``
     - NUM_HEADS = 2
     - 2,114
     - itself
   * - ``sfr_detect``
     - ``u_queue_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 2, STAGES = 3
     - 396
     - itself
   * - ``sfr_detect``
     - ``u_seq.u_feed_fifo``
     - ``sfr_fifo``
     - DEPTH = 12
     - 15,689
     - itself
   * - ``sfr_detect``
     - ``u_seq.u_range_fifo``
     - ``sfr_fifo``
     - DEPTH = 4
     - 4,991
     - itself
   * - ``sfr_detect``
     - ``u_seq.u_rank``
     - ``sfr_detect_rank``
     - none
     - 103,085
     - not routed, over the limit
   * - ``sfr_detect``
     - ``u_seq.u_row_fifo``
     - ``sfr_fifo``
     - DEPTH = 4
     - 4,505
     - same as ``u_seq.u_range_fifo``
   * - ``sfr_detect``
     - ``u_seq.u_sum_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 64, READ_LATENCY = 2, RAM_INDEX = 10, OWNER_HEAD = -1, HEAD_STRIDE = 32
     - 78
     - itself
   * - ``sfr_detect``
     - ``u_seq.u_sum_ram``
     - ``sfr_ram_1r1w``
     - WIDTH = 296, DEPTH = 64, READ_LATENCY = 2
     - 3,008
     - itself
   * - ``sfr_detect``
     - ``u_sum_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 1, STAGES = 3
     - 319
     - itself
   * - ``sfr_detect``
     - sfr_detect glue
     - -
     - -
     - 1,486
     - itself
   * - ``sfr_detect``
     - u_seq glue
     - -
     - -
     - 12,273
     - itself
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_accum``
     - ``sfr_ingest_accum``
     - RANGE_FFT_SIZE = 256
     - 7,997
     - itself
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_buffer``
     - ``sfr_ram_1r1w``
     - WIDTH = 128, DEPTH = 1024, READ_LATENCY = 2
     - 1,298
     - itself
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_buffer_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 1024, READ_LATENCY = 2, RAM_INDEX = 0, OWNER_HEAD = 0, HEAD_STRIDE = 0
     - 84
     - itself
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_frame``
     - ``sfr_ingest_frame``
     - RANGE_FFT_SIZE = 256
     - 864
     - itself
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_meta``
     - ``sfr_ingest_meta``
     - HEAD_ID = 0
     - 1,726
     - itself
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_window.g_window[0].u_window``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 128, READ_LATENCY = 2
     - 14,759
     - itself
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_window.g_window[0].u_window_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 128, READ_LATENCY = 2, RAM_INDEX = 1, OWNER_HEAD = 0, HEAD_STRIDE = 0
     - 71
     - itself
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_window.g_window[1].u_window``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 128, READ_LATENCY = 2
     - 14,759
     - same as ``g_head[0].u_head.u_window.g_window[0].u_window``
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_window.g_window[1].u_window_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 128, READ_LATENCY = 2, RAM_INDEX = 1, OWNER_HEAD = 0, HEAD_STRIDE = 0
     - 71
     - same as ``g_head[0].u_head.u_window.g_window[0].u_window_ecc``
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_window.g_window[2].u_window``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 128, READ_LATENCY = 2
     - 14,763
     - same as ``g_head[0].u_head.u_window.g_window[0].u_window``
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_window.g_window[2].u_window_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 128, READ_LATENCY = 2, RAM_INDEX = 1, OWNER_HEAD = 0, HEAD_STRIDE = 0
     - 71
     - same as ``g_head[0].u_head.u_window.g_window[0].u_window_ecc``
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_window.g_window[3].u_window``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 128, READ_LATENCY = 2
     - 14,759
     - same as ``g_head[0].u_head.u_window.g_window[0].u_window``
   * - ``sfr_ingest``
     - ``g_head[0].u_head.u_window.g_window[3].u_window_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 128, READ_LATENCY = 2, RAM_INDEX = 1, OWNER_HEAD = 0, HEAD_STRIDE = 0
     - 71
     - same as ``g_head[0].u_head.u_window.g_window[0].u_window_ecc``
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_accum``
     - ``sfr_ingest_accum``
     - RANGE_FFT_SIZE = 256
     - 8,024
     - same as ``g_head[0].u_head.u_accum``
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_buffer``
     - ``sfr_ram_1r1w``
     - WIDTH = 128, DEPTH = 1024, READ_LATENCY = 2
     - 1,298
     - same as ``g_head[0].u_head.u_buffer``
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_buffer_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 1024, READ_LATENCY = 2, RAM_INDEX = 0, OWNER_HEAD = 1, HEAD_STRIDE = 0
     - 85
     - itself
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_frame``
     - ``sfr_ingest_frame``
     - RANGE_FFT_SIZE = 256
     - 864
     - same as ``g_head[0].u_head.u_frame``
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_meta``
     - ``sfr_ingest_meta``
     - HEAD_ID = 1
     - 1,749
     - itself
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_window.g_window[0].u_window``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 128, READ_LATENCY = 2
     - 14,759
     - same as ``g_head[0].u_head.u_window.g_window[0].u_window``
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_window.g_window[0].u_window_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 128, READ_LATENCY = 2, RAM_INDEX = 1, OWNER_HEAD = 1, HEAD_STRIDE = 0
     - 76
     - itself
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_window.g_window[1].u_window``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 128, READ_LATENCY = 2
     - 14,759
     - same as ``g_head[0].u_head.u_window.g_window[0].u_window``
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_window.g_window[1].u_window_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 128, READ_LATENCY = 2, RAM_INDEX = 1, OWNER_HEAD = 1, HEAD_STRIDE = 0
     - 76
     - same as ``g_head[1].u_head.u_window.g_window[0].u_window_ecc``
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_window.g_window[2].u_window``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 128, READ_LATENCY = 2
     - 14,759
     - same as ``g_head[0].u_head.u_window.g_window[0].u_window``
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_window.g_window[2].u_window_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 128, READ_LATENCY = 2, RAM_INDEX = 1, OWNER_HEAD = 1, HEAD_STRIDE = 0
     - 76
     - same as ``g_head[1].u_head.u_window.g_window[0].u_window_ecc``
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_window.g_window[3].u_window``
     - ``sfr_ram_1r1w``
     - WIDTH = 16, DEPTH = 128, READ_LATENCY = 2
     - 14,759
     - same as ``g_head[0].u_head.u_window.g_window[0].u_window``
   * - ``sfr_ingest``
     - ``g_head[1].u_head.u_window.g_window[3].u_window_ecc``
     - ``sfr_ram_ecc_tap``
     - DEPTH = 128, READ_LATENCY = 2, RAM_INDEX = 1, OWNER_HEAD = 1, HEAD_STRIDE = 0
     - 76
     - same as ``g_head[1].u_head.u_window.g_window[0].u_window_ecc``
   * - ``sfr_ingest``
     - ``g_pipe[0].u_pipe``
     - ``sfr_ingest_pipe``
     - NUM_HEADS = 2, READY_LEAD = 8
     - 18,038
     - itself
   * - ``sfr_ingest``
     - ``g_pipe[1].u_pipe``
     - ``sfr_ingest_pipe``
     - NUM_HEADS = 2, READY_LEAD = 8
     - 17,964
     - same as ``g_pipe[0].u_pipe``
   * - ``sfr_ingest``
     - ``u_buffer_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 4, STAGES = 3
     - 576
     - itself
   * - ``sfr_ingest``
     - ``u_window_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 8, STAGES = 3
     - 954
     - itself
   * - ``sfr_ingest``
     - sfr_ingest glue
     - -
     - -
     - 500
     - itself
   * - ``sfr_ingest``
     - g_head[0].u_head glue
     - -
     - -
     - 3,860
     - itself
   * - ``sfr_ingest``
     - g_head[0].u_head.u_window glue
     - -
     - -
     - 90
     - itself
   * - ``sfr_ingest``
     - g_head[1].u_head glue
     - -
     - -
     - 3,860
     - itself
   * - ``sfr_ingest``
     - g_head[1].u_head.u_window glue
     - -
     - -
     - 90
     - itself
   * - ``sfr_cube_writer``
     - ``g_head[0].u_head``
     - ``sfr_cube_head``
     - RANGE_FFT_SIZE = 256, RX_NUM = 16, HEAD = 0
     - 10,267
     - itself
   * - ``sfr_cube_writer``
     - ``g_head[0].u_segment``
     - ``sfr_cube_segment``
     - none
     - 2,859
     - itself
   * - ``sfr_cube_writer``
     - ``g_head[1].u_head``
     - ``sfr_cube_head``
     - RANGE_FFT_SIZE = 256, RX_NUM = 16, HEAD = 1
     - 10,216
     - itself
   * - ``sfr_cube_writer``
     - ``g_head[1].u_segment``
     - ``sfr_cube_segment``
     - none
     - 2,859
     - same as ``g_head[0].u_segment``
   * - ``sfr_cube_writer``
     - ``g_order[0].u_order``
     - ``sfr_fifo``
     - DEPTH = 32
     - 307
     - itself
   * - ``sfr_cube_writer``
     - ``g_order[1].u_order``
     - ``sfr_fifo``
     - DEPTH = 32
     - 307
     - same as ``g_order[0].u_order``
   * - ``sfr_cube_writer``
     - ``u_bank_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 16, STAGES = 3
     - 1,848
     - itself
   * - ``sfr_cube_writer``
     - ``u_reader``
     - ``sfr_cube_reader``
     - NUM_HEADS = 2, BANK_ADDR_W = 10, QUEUE_DEPTH = 64, REQ_DEPTH = 16
     - 8,860
     - itself
   * - ``sfr_cube_writer``
     - ``u_wqueue``
     - ``sfr_cube_wqueue``
     - QUEUE_DEPTH = 64, REQ_DEPTH = 16
     - 13,947
     - itself
   * - ``sfr_cube_writer``
     - ``u_wqueue_ecc_merge``
     - ``sfr_ram_ecc_merge``
     - NUM_INPUTS = 1, STAGES = 3
     - 319
     - itself
   * - ``sfr_cube_writer``
     - sfr_cube_writer glue
     - -
     - -
     - 3,275
     - itself
   * - ``sfr_ctrl``
     - ``(whole unit)``
     - ``sfr_ctrl``
     - none
     - 34,683
     - itself
   * - ``sfr_output``
     - ``(whole unit)``
     - ``sfr_output``
     - none
     - 16,667
     - itself
