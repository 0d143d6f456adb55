Silverfish-RSP test plan
========================

The block is verified at its ports against one transaction-level reference
model. The model and the tests are written from the interface specification
and the port list of ``sfr_top`` only. Where the design and the model disagree,
the specification decides which one is fixed.

Reference model
---------------

The model is the Python package ``model/sfr_model`` (NumPy and SciPy, listed in
``model/requirements.txt``). It is bit-accurate with every number format of the
interface specification:

* ``fft.py`` holds the fixed-point FFT of "Fixed-point FFT" (``fft_fixed``,
  ``bitrev``, ``twiddle``, ``rnd``, ``sat``) and its floating-point twin
  ``fft_float``, which runs the same in-place algorithm with exact twiddles and
  no rounding.
* ``chain.py`` runs one head frame from its 16-bit samples to point records and
  the frame summary: DC removal, range window, range FFT and output rounding,
  Doppler window and FFT, band powers, shift search, NCI, VC extraction, CA- and
  OS-CFAR with the range edge rule and the circular Doppler window, point
  limit, SNR code, calibration, grid placement, azimuth and elevation FFTs,
  peaks and parabolic interpolation. ``float_frame``, ``float_nci``,
  ``float_cfar`` and ``float_angle`` are its floating-point twin.
* ``ingest.py`` finds interference spans and their weights as "Interference
  zeroing" gives them: channel levels kept from frame to frame in an
  ``IngestState``, threshold, guard, carry across the chirp boundary, taper
  ROM and wide count. ``process_frame`` takes the head's state and applies the
  weights before the range window, and ``float_frame`` takes the same weights.
* ``records.py`` packs and decodes the 128-bit records.
* ``scene.py`` synthesizes point targets and foreign chirps in Python, for the
  model's own tests.

The model decides a few points that the specification leaves open. You should
read them as the model's reading, to be confirmed by the specification:

* The multiply by ``-j`` inside a stage pair sets the saturation flag of the
  pair's first stage.
* The summary's ``saturated`` flag is the OR of every range and Doppler FFT
  stage, both output roundings, and the azimuth and elevation FFTs and their
  roundings for the reported cells. Calibration saturation is not included.
* ``points_dropped`` is clamped at 8191, the largest value of its field.

The model checks itself against NumPy's FFT, the independent check of both
transforms (``model/tests/test_fft.py`` and ``model/tests/test_chain.py``).

Testbench
---------

The top-level testbench ``sfr_tb_top`` (``dv/tb``) is plain SystemVerilog for
Verilator (``--binary --timing --assert``). It contains:

* One transceiver per head (``sfr_tb_sensor``). It synthesizes FMCW beat
  signals for point targets at a range, unfolded Doppler bin, azimuth and
  elevation over the array geometry given by receiver and transmitter
  positions. Transmitter ``t`` at chirp ``c`` carries the DDMA code
  ``exp(j 2 pi band_t c / B)``. Gaussian noise is added, the result is rounded
  to 16-bit I/Q and driven with the markers of "Sensor stream", paced at the
  scene's sample rate per receive channel (40 Msps gives one beat every
  ``42.5 / N_rx`` cycles) with optional random idle cycles. Every accepted beat
  is logged. A scene can fix the noise seed, so that several heads or scenes
  get exactly the same noise, and can add trains of foreign FMCW chirps (see
  `Interference`_).
* An AXI memory (``sfr_tb_axi_mem``), sparse by 32-byte beat, with random
  ready on AW, W and AR, random response latency, write responses and read
  data reordered and interleaved across IDs (in order within an ID), and
  SLVERR or DECERR by address range. It checks the two-phase cube invariant of
  "Memory layout" per 4-byte sample, telling the phases apart by the client in
  the AXI ID. A range sample may be written once and read by the Doppler engine
  only after its write response. A VC sample may be written once, only over
  range data that the Doppler engine has read, and gathered by the angle engine
  only after its write response. The memory also knows each head's Doppler
  tiles (from the cube buffers and the tile geometry of "Memory layout"), and a
  gather that reads any VC word of a tile fails unless every VC word of that
  tile has its write response, which is the tile's fence. A head whose
  configuration sets differ in cube shape gets no tile map, and its gathers are
  checked word by word only. A planted fault that admits a cell one tile
  before its fence, applied to a copy of the design, failed ``top_smallest_sizes``
  and ``top_uc1_long_range`` on this check first. Per-client extra latency of write responses and
  read data, for every head of a client or for one head alone, a log of read requests and a check that a head's summary record
  is written with none of its gathers or write-backs open can be switched on by
  a case. It also checks WLAST against the burst length, the attributes of
  every burst (32-byte INCR beats, ``AxCACHE`` 0011, ``AxPROT`` 000, at most 16
  beats, aligned), that no burst crosses 4 KB, and that no write strobe covers
  part of a sample. The memory is reset with the core, as the specification
  requires of the interconnect.

  The fabric testbench (``unit_fabric``) uses the same model from
  ``dv/tb/sfr_tb_axi_mem.sv`` with the cube checks off and the window check
  on, which fails a burst that leaves the window of the head in its ID. It
  sets ``REPLAY_TIMING``, so the memory draws from its own generator, which
  the testbench restarts to replay an isolation phase with exactly the same
  memory timing, and can fix every latency at its maximum. The top-level
  testbench picks its responses among transactions in arrival order instead,
  and the fabric testbench among IDs in ID order, because the figures of each
  were measured that way.
* An APB host (``sfr_tb_apb_host``) on ``pclk``, asynchronous to ``clk``, that
  checks PSLVERR on every access and fails an access that waits more than 4,000
  cycles for PREADY.
* A host model of the point rings. It polls ``RING_WR_PTR`` over APB, reads the
  new entries from the memory, writes them to a file and advances
  ``RING_RD_PTR`` like software. It fails the test if ``wr_ptr`` moves back or
  runs more than a ring ahead of ``rd_ptr``.
* A cycle watchdog (``+max_cycles``). Every flop starts from random state
  (``+verilator+rand+reset+2``) with the case's fixed seed.
* Traffic counters of AR, R, AW and B handshakes per head and client. A script
  step can wait for a count since a mark (for example the Doppler engine's
  last read beat of a tile) and log the counters around an APB write, so a
  soft reset can be placed in a phase of a frame that the ports show.
* A quiet check for drained heads. From the drain until the head is started
  again, the memory must hold no open transaction of the head and the master
  must issue no request with the head's ID.
* After a head has drained, its cube buffers are released in the memory's
  cube check, so the next frame may write them again while a stale Doppler
  write-back still fails the check.
* The port checker ``sfr_top_checker`` (``dv/checkers``), bound to
  ``sfr_top``, with concurrent assertions on every handshake at the ports.

.. list-table:: Port checker properties
   :header-rows: 1

   * - Property
     - Rule
   * - ``stream_ready_out_of_reset``
     - TREADY of every head high from 16 cycles after core reset release
   * - ``stream_ready_low_in_reset``
     - TREADY low from the third cycle of a core reset
   * - ``stream_valid_held``, ``aw_held``, ``w_held``, ``ar_held``, ``b_held``,
       ``r_held``
     - A transfer that waits keeps its valid and its payload
   * - ``responses_ready``
     - BREADY and RREADY high out of reset
   * - ``quiet_in_reset``
     - No AXI request from the third cycle of a core reset
   * - ``aw_shape``, ``ar_shape``
     - INCR, 32-byte beats, at most 16 beats, aligned, AxCACHE 4'b0011,
       AxPROT 3'b000
   * - ``aw_in_page``, ``ar_in_page``
     - No burst crosses a 4 KB boundary
   * - ``aw_id_head``, ``ar_id_head``
     - The ID names a head of the build
   * - ``writes_limited``, ``reads_limited``, ``no_stray_write_response``
     - At most 32 writes and 32 reads outstanding
   * - ``apb_setup_then_access``, ``apb_access_held``
     - APB phases of the host
   * - ``apb_error_in_core_reset``
     - An access while the core is in reset completes at once with PSLVERR

A second checker, ``sfr_top_window_checker``, is bound to ``sfr_top`` in every
top-level test. Its ``a_aw_inside_window`` and ``a_ar_inside_window`` check
that every burst on the AXI port, from its first byte to its last, lies inside
the window of the head in its ID, as the window registers hold it in the cycle
the burst is offered. ``make formal`` proves the same property of the fabric
alone (see the README).

A third checker, ``sfr_top_range_checker``, watches the range beats that
enter and leave the two range pipelines. Its ``a_input_one_pipe`` and
``a_input_serial`` check that a head's input enters one pipeline at a time and
one channel-chirp after the other, and ``a_output_order`` that a head's
channel-chirps reach the cube writer in the order in which they entered,
whichever pipelines they took. Its cover point ``c_pipe_switch`` is a head's
channel-chirp entering the other pipeline while its previous output is still
inside.

A fourth, ``sfr_sched_turn_trace_checker``, is bound to each reserved round
robin of the scheduler and reads the signals that the round robin's own checker
reads. When a case sets ``turn_trace`` (``+turn_trace``) it writes one line per
turn (head, first and last cycle, timer load, counted cycles, first ready
cycle, first dispatch, member or passed, skipped) and one line per dispatch
with the timer and budget in its decision cycle, so that a test can check the
turn rules of "Shares" in the interface specification in wall-clock cycles.

A fifth, ``sfr_apb_bridge_checker``, is bound to the APB bridge.

.. list-table:: Bridge checker properties
   :header-rows: 1

   * - Property
     - Rule
   * - ``a_ready_in_access``, ``a_ready_one_cycle``
     - PREADY is high for one cycle, in an access phase
   * - ``a_request_once``, ``a_request_in_access``
     - The core gets at most one request per APB access and none without
       one, except in the four ``clk`` cycles after an APB reset cut an
       access
   * - ``a_okay_from_core``, ``a_error_from_core``
     - An OKAY answer carries the core's response to the same access, and a
       core error is answered with PSLVERR
   * - ``a_error_in_core_reset``, ``a_error_bound_in_core_reset``
     - An access with the core in reset throughout ends with PSLVERR, with at
       most six wait states once the reset has been seen for three cycles
   * - ``a_apb_reset_pclk_edges``, ``a_apb_reset_clk_edges``
     - An APB reset spans at least four rising edges of ``pclk`` and four of
       ``clk``. An edge at the instant of the release counts, an edge at the
       instant of the fall does not, and a pulse between two edges spans none
   * - ``a_access_not_short``, ``a_access_not_long``
     - The register side answers in the third ``clk`` cycle of an access,
       counting the cycle of ``bridge_regs_req``

Both rules are assumptions of the bridge's reset handling (microarchitecture,
APB bridge). A request that the core took just before it saw an APB reset must
end while the core still sees the APB side in reset, so the register access
must not take longer. The lower bound is not needed by the bridge and guards
the fixed latency of the register side. Each edge count is judged at the first
edge of its clock after the release, because the testbench releases
``presetn`` at the instant of a ``pclk`` edge.

Simulation releases every flop of a domain on the same edge, so it cannot show
two flops leaving a reset on different edges. ``make elab`` therefore fails
when a raw reset port reaches anything but its reset synchronizer, or when a
flop of one clock takes the other domain's reset. It then splits each reset
synchronizer into its stages and fails when a flop outside it takes its reset
from anything but the last stage, or when an earlier stage drives anything but
the next stage.

Test flow
---------

Each top-level test is a scene description in ``dv/tests/cases`` (JSON). The
script ``dv/tb/sfr_tb_case.py`` writes the scene files of the transceivers and
an APB script for the testbench into ``build/tb/<case>``, runs the simulation,
and then runs the model on exactly the samples that the design accepted (read
back from the beat logs). Expected records are therefore computed after the
simulation. The register offsets come from the C register header.

Software programming follows "Configuration sets": the window registers, the
pending registers, the ring registers, all four tables into bank 1 (bank 0 is
active and busy after reset), then ``COMMIT`` with every swap bit, then
``HEAD_ENABLE``, after which the test waits for RUN in ``HEAD_STATE``.

A test passes only when the simulation ends with its own checks clean
(assertions, memory checks, APB responses, ring pointers, watchdog), every ring
entry equals the model's entry exactly and in order, ``DROP_COUNT`` is zero for
every cause and ``FRAMES_STARTED`` equals the frames sent. A missing log, beat
file or register dump fails the test.

Tests
-----

``make test`` runs ``dv/run_tests.py --coverage``. It builds the testbench
with coverage into ``build/coverage/tb/obj`` and runs the tests below on a
pool of ``JOBS`` workers, one per core unless ``JOBS`` is given. The two
top-level builds are tasks of the pool and take half the cores each, and the
tests start longest first, in the order of the last measured times in
``dv/tests/durations.txt``. The runner prints one line per test and a last
line ``N passed, N failed``, and it exits non-zero when a test fails that is
not listed in ``dv/tests/known_failures.txt``. A wall-clock limit of an hour
only stops a hung simulation. Each testbench's cycle watchdog is the check.

Tests listed in the runner's ``REGRESS`` table are stress variants that run
in ``make regress`` and not in CI. The README lists them with their last
result.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``model_fft``
     - Random and full-scale data at every size from 1 to 1,024
     - The vectorized model equals a literal transcription of the
       specification's algorithm, both twins against NumPy, no saturation for
       a full-scale tone with every scale bit set
     - Model correctness
   * - ``model_chain``
     - A synthesized frame with one target in each of 8 DDMA bands
     - Range and Doppler stages against NumPy, the float twin against a NumPy
       chain, every target found with its shift, CFAR edge windows, SNR code,
       parabola, record packing. CA and OS over 1,026 settings (every window
       size and rank, guards, both dimensions and each alone, values with
       many ties) against a separate transcription of the window limits, and
       the float twin's CFAR against the fixed one on the same NCI. The tie
       example of the specification, and a weak target masked under CA and
       found by OS
     - Model correctness
   * - ``unit_ingest``
     - ``sfr_ingest`` alone with one head: seven cases of noise and a tone
       with foreign-chirp bursts, inside a chirp, across a chirp boundary,
       ending exactly on it and wider than a third of the chirp, at N = 64 to
       1,024 with 1 to 4 RX, beats back to back or paced, taper lengths 1 to
       64, guards 0 to 255, a saturated threshold, and mitigation off. A
       window case, at ``RANGE_FFT_SIZE`` 1,024 and 256, loads all 1,024
       entries of bank 1, then writes all 1,024 entries of bank 0 while the
       first frame reads bank 1, and reads bank 0 in the second frame
     - Every range beat equals the sample computed in the test script from
       "DC removal" and "Interference zeroing", and the wide-span events and
       the last frame's summary count equal the script's. A case with
       mitigation on and a taper fails if it reaches no carry-in, carry-only
       span, clipped span or tapered sample. In the window case every beat
       carries the coefficients of its frame's bank, where entries at and
       above ``RANGE_FFT_SIZE`` are not held, and the bound checker asserts
       that every window write and read stays in its own bank
     - Interference zeroing, the burst across a chirp boundary, the range
       window banks
   * - ``unit_sched`` (turn cases)
     - ``sfr_sched_dwrr`` alone for the Doppler and angle engines, four
       heads, with an engine model in the testbench that works each job for
       exactly its estimate, one after the other, and is ready while it holds
       fewer jobs than its room (2 tiles or 4 items). ``late_admit``: weights
       1, full tiles, head 0 behind a real job bucket one tile deep that
       refills in about 17,500 cycles against a round of 16,392, so its tile
       is covered later in each round. ``halted_angle``: head 2 halted, the
       engine not ready for 40 cycles from the 30th cycle of every turn of
       heads 1 and 2. ``cut_idle``: head 1 (angle weight 8) leaves RUN 300
       cycles into a turn and enters IDLE 100 cycles later, is passed, and
       rejoins. ``halted_enable_write``: head 3 halts right after a
       dispatch and stays a member (a write of 0 to ``HEAD_ENABLE`` leaves
       the scheduler's inputs as they are), with the engine not ready for
       500 cycles from the 4,396th cycle of each of its turns, after the
       wait for a tile buffer at the turn start. ``idle_round``: every head
       leaves the round three times for 1,001, 1,002 and 1,003 cycles and
       rejoins at once. ``solo_halt``: the only member, with 256-cycle cells
       against its angle quantum of 202, halts in the cycle after a dispatch
       that leaves its budget more than a quantum below zero
     - Every turn lasts its cycles before the engine's first ready cycle
       followed by exactly its loaded timer, never loaded above its quantum.
       A head not in RUN owes nothing. A dispatch that is a turn's first
       after its first counted cycle has at least ``e + 2`` cycles left.
       ``late_admit``: at every turn end a working head's work left in the
       engine is at most its charged overdraw plus the work the engine held
       at the turn's first counted cycle and two cycles, no turn of heads 1
       to 3 waits longer than one tile feed for the engine, and head 0's
       tile is covered late in its turn at least twice and still dispatched
       at least 5 times. ``halted_angle``: the halted head's turns are no
       longer than a working head's. ``cut_idle``: exactly one cut turn,
       ending in the first IDLE cycle, the next head's turn in the cycle
       after, at least four passes, and the rejoined head's first turn
       loaded with its whole quantum. ``halted_enable_write``: the halted
       head's turns last at most 4,098 cycles after a wait of at most one
       tile feed, and no other turn waits longer than one tile feed.
       ``idle_round``: each join starts head 0's whole turn in the join
       cycle. In every case a turn of a head out of RUN is never skipped and
       is loaded with its whole quantum
     - T1, T2, T6, S15. ``late_admit``, ``halted_angle``,
       ``halted_enable_write`` and ``idle_round`` fail on the round robin
       before these rules (uncharged work after a turn, halted turns of 242
       and 4,598 cycles, the latter with the stall from the 300th cycle of
       the turn, a join at head 2). ``cut_idle`` also passes on it,
       because the cut itself was already built
   * - ``top_smallest_sizes``
     - Two heads at once at N = 64 and N_c = 32, one with 1 RX and B = 8, one
       with 4 RX and range-only CFAR, 2 frames each
     - Records and summaries exact, no drop
     - R3 (``R_t`` capped at ``N``), multi-head operation
   * - ``top_full_rate_n64``
     - One head at N = 64 with 16 RX at 40 Msps, 4 frames back to back
     - Records exact, ``DROP_COUNT`` zero. The Doppler tile rate is not
       measured, because each frame's two tiles never wait behind a busy
       engine. The fence spacing is printed
     - R9
   * - ``top_uc1_long_range``
     - Use case 1: N = 256, N_c = 64, 8 RX, 6 TX, B = 8, 2 frames. One target
       in every band (``s*`` 0 to 7), one at range bin 0, targets at
       ``d' = 0`` and ``d' = D' - 1`` and at the last range bin, 4 x 12 grid
       with elevation, random calibration
     - Records and summaries exact
     - Use case 1, R6, corner cases at range bin 0 and at a Doppler wrap
   * - ``top_range_sqnr_1024``
     - A near-full-scale tone (amplitude 30,000) at N = 1,024, window 32767,
       every range scale bit set
     - SQNR of chirp 0's range data, read from the cube writes, against a
       double-precision NumPy FFT of the same 16-bit input, at least 66.0 dB.
       Also records exact
     - Use case 1 SQNR target
   * - ``top_angle_accuracy``
     - 4 targets at fractional azimuth and elevation, 20 dB SNR per virtual
       channel after the range and Doppler transforms, 2 frames
     - Every target cell reported. Azimuth and elevation within 0.1 bin of
       the floating-point model on the same samples (largest error printed).
       Records exact
     - Use case 1 angle target
   * - ``top_ring_full``
     - 4 frames of about 36 points into a 64-entry ring while the host does not
       read, then the host drains the ring, then 2 more frames
     - The first frames fill the ring exactly as the model predicts (records
       while two entries are free, summaries while one is), including
       ``points_dropped`` and ``ring_drop``. The later frames match exactly
     - R4
   * - ``top_core_reset``
     - Core reset in mid-frame with an APB read in flight, a read and a write
       during reset, a read in the first cycles after it, then the head is
       programmed again and 2 frames are sent
     - Accesses in reset end with PSLVERR at once (checker), the write had no
       effect (register reads its reset value), the first access after reset
       completes normally, later frames exact. Frames cut by the reset are not
       compared
     - R5, reset requirement
   * - ``top_apb_reset``
     - APB reset in mid-access and again between accesses while 3 frames
       stream, each followed by an access at once
     - The configuration reads back unchanged, every frame exact
     - R5, reset requirement
   * - ``top_backpressure``
     - The two-head scene of ``top_smallest_sizes`` with 25% ready on every
       request channel, 40 to 400 cycles of latency and 40% random stream gaps
     - Records exact, no drop
     - R7 (cube invariant under reordering), backpressure
   * - ``top_doppler_rate_1rx``, ``_2rx``, ``_3rx``, ``_3rx_pairs``,
       ``_16rx``
     - One frame of eight full-height tiles at 1 RX with 7 TX and B = 8
       (N_c = 128), 2 RX with 12 TX and B = 16, 3 RX with 12 TX and B = 16,
       3 RX with 7 TX and B = 8, and 16 RX with 12 TX and B = 16. The 2 RX
       and 3 RX/B = 8 band tables split as many extraction steps as the
       pair rule allows
     - The Doppler rate checker measures at least six full-height tiles at
       the engine's ports, and their engine times add up to at most their
       transform time (``R_t x N_rx x N_c / 4`` cycles each). Records exact
     - Doppler engine at four samples per cycle
   * - ``top_fast_chirps``
     - One head at N = 64, N_c = 32 and 4 RX at 100 Msps per channel, four
       frames 20 cycles apart, so every chirp is shorter than the
       range-pipeline latency
     - No frame dropped, every frame started, records exact. The chirp
       buffer checker asserts that no live channel-chirp finds its buffer
       taken
     - Chirp buffer slots reserved at dispatch, a frame's first chirp
       admitted without waiting for the previous frame's output

Every top-level test except the Doppler rate tests runs with random memory
latency, backpressure on every request channel, reordering across IDs and the
cube invariant checker. The rate tests keep the checker and reordering but use
a fixed latency of 60 cycles and no backpressure.

The rate checker (``sfr_doppler_rate_checker``, bound to ``sfr_top``)
measures the Doppler engine's time per tile at the engine's own ports and
never uses its hold reports. Once both tile buffers are in use, the engine
raises ``doppler_sched_ready`` when the tile two starts back has left the
transform. After a tile start, the next rise of the ready therefore comes
when the tile before that start has left the transform, and the distance
between the rise that the start answered and that next rise is the engine
time of the tile before. The checker counts a tile's read beats as they
return and measures the tile when

* the tile and the next one form a pair of starts of one head, and the
  scheduler's Doppler turn (the round robin's ``decide_head``) stayed with
  that head between them,
* the tile's read data had all returned by the rise that the next start
  answered, and the ready was low between the two starts, so the engine had
  the tile waiting and both buffers in use,
* the tile has full height.

It prints the engine time and count of the measured tiles against their
transform time, and how many pairs it skipped because another head's turn or
tile came between them, because they were not back to back, or because the
tile was not full height. A run fails when the measured engine times add up
to more than the transform time of the measured tiles, unless the case sets
``tile_rate_unchecked``, and when fewer tiles than ``tile_rate_min`` were
measured. A deliberate fault planted in a copy of the column feed, which
never chained a tile to the next and so left one idle cycle between tiles,
made ``top_doppler_rate_1rx`` fail with 24,582 cycles over 6 tiles against
24,576. The spacing of the full-height tiles' fences is printed beside it
and not checked, because it also carries the write-back's response latency
and the write arbiter's order. A case can also ask for a trace of the
engine's ready, dispatches, read bursts, last read beats, hold reports and
fences (``+doppler_trace``).

Slot ownership, limits and the reduced build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first three tests below are the ownership-model cases of "Cases from the
model" that had no top-level test. The next four each reach one limit of the
specification with the smallest frame that reaches it. The last two run on
other builds, which ``dv/run_tests.py`` builds as testbenches of their own: the
reduced build that place and route uses (``NUM_HEADS = 2``, ``RANGE_FFT_SIZE =
256``) and a build with ``TILE_SIZE = 4096``.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``top_marker_fence``
     - N = 256 in two tiles, every target in the first tile, Doppler write
       responses held back by 3,000 cycles, 2 frames
     - Records exact, no gather before its tile's fence, each summary written
       with none of the head's gathers or write-backs open
     - Marker before the last fence
   * - ``top_second_frame``
     - Cube write responses held back by 4,000 cycles, a commit of a set with
       2 RX instead of 4 (with its calibration and geometry banks) during the
       first frame, and the second frame 200 cycles after the first
     - Both slots FILLING when the second frame has started, each frame exact
       under its own set
     - Second frame during the first frame's last writes
   * - ``top_both_slots``
     - N = 256 in four tiles, Doppler read data held back by 12,000 cycles,
       three frames back to back, then one more frame once the first is done
     - The third frame is dropped with cause 6 while one slot is WRITTEN and
       the other TRANSFORMING, the Doppler reads come in one run per frame in
       cube buffers 0, 1, 0, and the other three frames are exact (the fourth
       with frame number 3)
     - Both slots written, cube buffer not free at the next frame start
   * - ``top_max_channels``
     - 16 RX and 12 TX (192 virtual channels, B = 16) on a 64 x 4 grid with
       elevation, random calibration, 1 frame
     - Records exact, angles within 0.1 bin of the floating-point model.
       The Doppler tile rate is not checked, because its one full-height
       tile's fence spacing carries the random response latency (4,119
       against 4,096 cycles measured)
     - 192 virtual channels with elevation
   * - ``top_doppler_512``
     - 512 chirps at N = 64 and 4 RX (eight tiles), 40 Msps per channel
     - Records exact. The engine time that the rate checker measures at the
       Doppler engine's ports within the transform time of the measured
       tiles
     - 512-point Doppler FFT
   * - ``top_range_1024``
     - N = 1,024 with 64 chirps, 1 RX and 2 TX at 40 Msps
     - Records exact
     - 1,024-point range FFT with a Doppler size above 32
   * - ``top_points_limit``
     - 8,192 cells (N = 64, N_c = 256, 4 RX, B = 2) with a range CFAR
       threshold of 1/256 of the noise
     - The model detects more than 4,096 cells (checked), exactly 4,096
       records and the summary's dropped count exact
     - Point limit
   * - ``top_points_dropped_saturate``
     - 8,192 cells of noise (N = 128, N_c = 128, 4 RX, B = 2, 1 TX), both
       CFAR dimensions with guard 1, training log2 1 and alpha 0, point limit
       0, 1 frame at the beat rate of 16 RX at 40 Msps
     - The model detects every cell (checked). The ring holds one summary and
       no record, with ``points_written`` 0, ``points_dropped`` 8,191 and
       ``truncated`` 1, checked against the specification's rule and against
       the model. ``POINT_EXCESS`` advances by exactly 8,192 and ``STATUS``
       bit 8 is set
     - Saturation of the summary's dropped count
   * - ``top_cube_partial_strobes``
     - N = 64, N_c = 256 and 9 RX, so ``R_t = 4`` and every segment is 144
       bytes. Odd chirps start their segments and even chirps end them in
       mid-beat, 1 frame
     - Records exact. The cube writer's checker requires every W beat's
       strobes to cover exactly the beat's samples that lie inside its
       segment, and the memory model that every cube address is written once.
       A planted fault that drops the last beat's lane mask, applied to a
       copy of the design, failed this case on that strobe check, and
       ``top_smallest_sizes`` passed with it, because its segments fill
       whole beats
     - Segments that share a beat, strobes kept out of RAM
   * - ``top_reduced_build``
     - Reduced build: head 0 at N = 256, 64 chirps, 4 RX; head 1 at N = 128,
       32 chirps, 8 RX, 2 frames each
     - Records exact, no drop. The Doppler tile rate is not checked, because
       with two heads enabled the fence spacing includes the idle reserved
       turns of the other head (37,457 against 32,768 cycles over 8 tiles
       measured)
     - The place-and-route configuration
   * - ``top_tile_size_4k``
     - The scene of ``top_uc1_long_range`` (N = 256, N_c = 64, 8 RX, 6 TX,
       B = 8, 2 frames) on the build with ``TILE_SIZE = 4096``, so ``R_t =
       8`` and a frame has 32 tiles
     - Records and summaries exact, the model run with the same tile size,
       and the Doppler rate checker with the build's tile size
     - A ``TILE_SIZE`` other than 16,384

Configuration sets and resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests below follow "Configuration sets", "Tables", "Clocks and resets"
and "Abort and drain" of the interface specification. Each frame's records are
compared with the model run under the set that the specification assigns to
that frame. To show that the comparison can tell the sets apart, the model is
also run on the same samples under every set that a fault would give (the
other set, or a mix of old and new settings or banks), and the case fails if
any of them gives the same ring entries. Register checks are exact under the
stored fields of each register. Besides the ring, these cases require
``FRAMES_STARTED`` and ``FRAMES_DONE`` to equal the frames sent and written,
and every ``DROP_COUNT`` to be zero.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``top_commit_lock``
     - Set A is committed with every swap bit before the head starts, then
       every pending register and ``TBL_DATA`` is written with other values.
       After the first frame start set B is written and committed, and set C
       is written to every pending register and ``TBL_DATA`` while no frame
       start can arrive. After the next frame start set C is written again
       without a commit. Three frames
     - Each refused write ends with PSLVERR, ``TBL_SEL`` does not advance and
       every pending register reads back the pending set. ``COMMIT`` and
       ``STATE`` show set A pending before the enable and set B before the
       frame start that takes it, and each clear after the next frame start,
       when writes are taken again. Frame 0 matches set A and frames 1 and
       2 set B (not A, not C)
     - Commit lock
   * - ``top_table_swap``
     - Four tables in bank 1 and a commit with every swap bit, one frame. Then
       other contents into all four tables of bank 0, a new ``nci_shift`` and
       range threshold committed with no swap bit, one frame. Then a commit
       with the calibration swap bit alone, one frame
     - ``TBL_STATE`` exact at each step (``0x0F00`` after the commit, with
       bank 0 active and busy, ``0xF00F`` after the first frame start,
       ``0xF40B`` right after the calibration swap, while the previous frame
       still uses bank 1, and ``0xB40B`` once it is done). Writes to an active
       bank, and to bank 1 calibration while the previous frame is in flight
       (its slot is checked after the write), end with PSLVERR and leave
       ``TBL_SEL``. Bank 1 calibration takes writes again after the frames.
       The second frame matches the new settings with the bank 1 tables, the
       third the bank 0 calibration with the bank 1 windows and geometry
     - Per-table swap
   * - ``top_reduced_window_banks``
     - Reduced build (two heads, ``RANGE_FFT_SIZE`` = 256), head 0 at N = 256,
       32 chirps, 4 RX. Set A with a Hann range window in bank 1 of every table
       and a commit with every swap bit, one frame. Then a rectangular range
       window (coefficients B) into all 256 entries of bank 0, one frame with
       no commit. Then ``TBL_DATA`` writes to bank 0 entries 256 to 259, 512
       to 515 and 1020 to 1023, a commit with the range window swap bit alone,
       one frame
     - ``TBL_STATE`` reads ``0xF00F`` from the first frame start to the commit
       (bank 0 free) and ``0xE10E`` after the last frame. Every ``TBL_DATA``
       write ends without PSLVERR, and ``TBL_SEL`` has advanced by the writes
       after each group but the last, which ends at entry 1,023. The first two
       frames match coefficients A and the third coefficients B, in their ring
       entries and in every range sample that the cube writer writes, and the
       other coefficients give other entries and other samples. The
       specification gives the table ``RANGE_FFT_SIZE`` entries, reads none
       at or above N and lets a write to an entry that the table does not
       hold change no entry, so the writes above 255 must change no frame
     - Range window banks of a build whose ``RANGE_FFT_SIZE`` is below 1,024
   * - ``top_reconfig``
     - Use case 4. Head 0 runs two frames at N = 64, and during the second one
       a new set is committed (N = 128, ``nci_shift``, both thresholds, range
       window and calibration in bank 0, swap bits for those two tables). Two
       frames follow at once. Head 1 runs a steady scene throughout
     - The old frames match the old set and the new frames the new set,
       neither matches a mix of old and new settings, calibration or (for the
       old frames) range window, and the last old frame still holds its slot
       when the first new frame starts.
       Head 1 matches exactly. ``TBL_STATE`` shows the two swapped tables
     - Use case 4
   * - ``top_reconfig_heads``
     - Use case 4 on four heads. Head 0 goes through eight sets, each
       committed while the previous set's last frame is in flight, each
       changing one thing: A (N = 64, N_c = 64, 4 RX, 2 TX, B = 4, range CA
       with T = 2, two frames), B (N = 128, new range window), C (N_c = 32,
       new Doppler window), D (both CFAR thresholds), E (calibration), F
       (range OS, rank 1), G (range rank 3), H (Doppler OS, rank 2, so range
       OS and Doppler OS together), one frame each. Every frame has at least
       4,096 samples per channel, so that the frame before the last one has
       written its summary when a frame starts and no frame finds both slots
       taken. Heads 1 to 3 stream 21 frames each throughout, without noise,
       because the transceivers share one random stream and noise would make
       their samples differ between runs. The case is then run again with
       head 0 kept on set A
     - Every frame of head 0 matches its own set and none of the other sets
       of its frame shape. None matches its set with one register (or one
       table) taken from the set before or after it, where that register is
       read by the set. ``TBL_STATE`` shows the active bank of every table
       after each switch, and at each switch head 0 has no free slot and
       heads 1 to 3 have started at least one frame and not all. Heads 1 to 3
       match the model, and their beat logs and ring entries are
       bit-identical to the run without the changes
     - Use case 4 with FFT sizes, CFAR mode, rank, thresholds and calibration
   * - ``top_reconfig_fields``
     - Use case 4 inside single registers, on the four-head scene of
       ``top_reconfig_heads``. Head 0 runs set A for two frames, then sets
       that change two fields of one register each: B (``range_scale`` and
       ``doppler_scale`` in ``SCALE_RD``), C (``nci_shift`` and ``az_scale``
       in ``SCALE_ANGLE``) and D (both training sizes in ``CFAR``), each
       committed while the previous frame is in flight. While each commit is
       pending, the script writes the changed register once per field with
       that field old and the others new
     - Each such write ends with PSLVERR and the register still reads the
       committed value. Every frame matches its own set, and none matches its
       set with the changed register, or any single field of it, taken from
       the set before or after (each of those must give other ring entries,
       or the case fails). Heads 1 to 3 bit-identical to the run without the
       changes, as in ``top_reconfig_heads``
     - Use case 4, fields of one register never mixed
   * - ``top_config_refused``
     - The two heads of ``top_reconfig``. During head 0's second frame an
       invalid set (``az_log2`` 3, below the check's 4) with another
       ``nci_shift``, other thresholds and new calibration in bank 0 is
       committed with the calibration swap bit. Two more frames follow, and
       head 1 streams 4 frames throughout
     - The commit is pending until the next frame start and clear after it,
       ``STATUS`` bit 2 is set and ``CONFIG_ERRORS`` reads 1 for head 0 and
       stay clear for head 1, and the bit clears by W1C. Every frame of head
       0 matches set A with its bank 1 calibration, and set A with the
       refused shift and thresholds, or with the refused calibration, gives
       other ring entries. Head 1 matches exactly
     - Invalid configuration at commit, a misconfigured head beside a
       running one
   * - ``top_commit_refused_idle``
     - After core reset head 1 starts and streams 6 frames throughout. Heads 0
       and 2 in turn get their window, ring registers and every table in bank
       1, a set that is valid except for ``stall_timeout`` 0, ``COMMIT``
       0xF1 and the enable. Head 2 then gets a soft reset. Each head then
       writes a valid set into the sixteen pending registers, commits it with
       every swap bit, is enabled and runs 2 frames
     - The enable is refused (``SAFETY_STATUS`` bit 8+h, head IDLE). Without
       a frame start, ``COMMIT[0]`` clears within 1,000 cycles of polling,
       ``STATE[8]`` is clear, ``CONFIG_ERRORS`` reads 1, ``STATUS`` bit 2 is
       set and ``TBL_STATE`` still shows bank 0 active. The soft reset keeps
       all of this. Every pending write of the valid set completes without
       PSLVERR and reads back, the enable is taken, and after the first frame
       start the commit is clear and bank 1 active. Records of all three heads
       exact, head 1 inside its scene when each head starts and when their
       streams end, ``CONFIG_ERRORS`` 1, 0 and 1 at the end
     - Refused commit of an IDLE head, a misconfigured head freed without a
       core reset while another runs
   * - ``top_commit_refused_halted``
     - Head 1 streams 6 frames throughout. Head 0 starts with set A and
       every table in bank 1, and its first frame writes into a cube range
       that the memory answers with SLVERR. While head 0 is HALTED, set B
       (another shift, other thresholds, a Hann range window and other
       calibration) with ``stall_timeout`` 0 is written with its tables into
       bank 0 and committed with ``COMMIT`` 0xF1. A soft reset follows, then
       the valid set B with 0xF1, the enable and 2 frames
     - Without a frame start, the first read after the commit finds the
       head HALTED with no commit pending in ``STATE``, ``COMMIT[0]`` clear,
       ``CONFIG_ERRORS`` reads 1, ``STATUS`` bit 2 is set and ``TBL_STATE``
       still shows bank 1 active. The soft reset keeps all of this. The
       valid set's writes complete without PSLVERR, the enable is taken, and
       the first frame start clears the commit and makes bank 0 active. The
       aborted frame wrote no summary, head 0's frames match set B exactly
       and neither set A nor set B with the bank 1 tables gives the same
       entries. Head 1 matches exactly, is inside its scene at the refusal,
       at the restart and after head 0's frames, and ends with
       ``CONFIG_ERRORS`` 0
     - Refused commit of a HALTED head (``c_refused_halted``), restart
       without a core reset while another head runs
   * - ``top_commit_refused_after_drain``
     - The scene of ``top_commit_refused_halted`` without the bus error. The
       memory holds head 0's tile reads for 500 cycles more. During head 0's
       first frame, set B with ``stall_timeout`` 0 and its tables in bank 0
       is committed with 0xF1. Once slot 0 is TRANSFORMING, head 0 is
       disabled. After the drain the valid set B is committed with 0xF1,
       head 0 is enabled and runs 2 frames
     - The commit is pending in RUN until the disable, and two reads of
       ``STATE`` in the drain show DRAINING with the commit still pending and
       ``CONFIG_ERRORS`` 0. Once the head is IDLE the commit is clear,
       ``CONFIG_ERRORS`` reads 1, ``STATUS`` bits 2 and 9 are set, bank 1 is
       still active and the head has no transaction open. The rest as in
       ``top_commit_refused_halted``
     - Refused commit of a draining head on reaching IDLE
       (``c_refused_after_drain``)
   * - ``top_commit_refused_enable``
     - The scene of ``top_commit_refused_after_drain`` with a fixed memory
       latency of 40 cycles, always ready, and head 0's tile reads held 501
       cycles more. With the bus held against the ring hosts, head 0 is
       disabled at the first pclk edge after core cycle 34,303 and enabled
       again 80 pclk periods later, at the first edge after cycle 34,642.
       The timing was found by runs in which a 502-cycle hold put the enable
       one cycle before the refusal, into DRAINING, where it was ignored, and
       a 500-cycle hold one cycle after it. Head 0 then runs a frame, takes
       the valid set B with 0xF1 and runs one more
     - The enable starts the head with its active set A and no
       ``SAFETY_STATUS`` bit, and the commit is refused (clear,
       ``CONFIG_ERRORS`` 1, ``STATUS`` bit 2, bank 1 active). The next frame
       matches set A and differs from set B and from set A with the bank 0
       tables, and the frame after the valid commit matches set B. On the
       coverage build the run's own coverage data must show
       ``c_enable_meets_refusal`` hit, which places the enable in the cycle
       of the refusal. A run without coverage data fails, because it cannot
       see the cycle. Head 1 matches exactly and is inside its scene at the
       restart and after head 0's frames
     - An enable that starts an IDLE head in the cycle in which it refuses
       its commit (``c_enable_meets_refusal``)
   * - ``top_enable_takes_set``
     - Heads 0 and 1 stream 9 frames each throughout. After core reset head 2
       (N = 64, 32 chirps, 1 RX, B = 8, one TX, 340 Msps) gets its window,
       ring, ``IRQ_ENABLE`` (bits 1 to 3), every table in bank 1, set A and
       ``COMMIT`` 0xF1, and is enabled once the check has passed. Then
       ``JOB_DEPTH[2]`` is written 1 and ``JOB_BUCKET[2]`` 0x8000FFFF, below
       the tile cost of 9,216 bytes. Two frames follow 3,000 idle cycles
       apart and are held for 20,000 cycles. The bucket is then disabled, set
       B (another shift, other thresholds, a Hann range window and other
       calibration) is written with its tables into bank 0 and committed with
       0xF1, and 8 frames follow at a period of 10,000 cycles
     - Before the enable the commit is pending with no configuration error.
       After it ``COMMIT`` reads 0, ``STATE`` shows RUN with nothing pending
       and ``TBL_STATE`` reads ``0xF00F``. The bucket writes read back and
       refuse nothing. After the hold both slots are WRITTEN, with 2 frames
       started, none done and ``DOPPLER_TIME`` 0. Once the bucket is disabled
       both frames end and match set A (not B), while set B stays pending
       until the next frame start, which clears ``COMMIT`` and makes bank 0
       active. The 8 frames match set B and differ from set A and from set B
       with the bank 1 tables. On every head each ``DROP_COUNT`` and
       ``CONFIG_ERRORS`` stay 0 and ``STATUS`` bits 1 to 3 stay clear, and
       ``irq_head[2]`` is low after the hold and after the frames. Heads 0 and
       1 match exactly and are inside their scenes during the hold, when set B
       is taken and after head 2's frames. The specification bounds no frame
       latency, so the check that no frame is dropped for want of a slot
       assumes that each frame ends within the 17,440 cycles from its frame
       end to the start of the frame two later
     - The enable that takes the pending set (``c_enable_takes_set``), a job
       bucket lowered below the set's costs after the enable

   * - ``top_apb_reset_odd``
     - Three frames. During the first, the script holds the bus, evens out
       the access count, writes ``TBL_DATA`` (request toggle 1) and resets the
       APB domain alone for 4 pclk cycles. A second round does the same with
       the toggle at 0 and 6 cycles
     - The first access, a read whose setup phase is driven in the release
       cycle, finds ``TBL_SEL`` advanced once per write, the head in RUN, no commit
       pending, no drop, configuration error or drain in ``STATUS``. One more
       ``TBL_DATA`` write advances it once. Every frame matches
     - R5, APB reset alone with an access in the first cycle
   * - ``top_apb_reset_first_cycle``
     - Three frames of the ``top_apb_reset_odd`` scene. During them the APB
       domain alone is reset 12 times for 4 pclk cycles. Each time the host
       puts the setup phase of an access on the bus at a pclk edge and
       ``presetn`` rises 1, 1,176, 2,900, 4,987, 7,300 or 9,973 ps later
       (pclk period 9,974 ps), once for a ``TBL_DATA`` write and once for a
       read of ``TBL_SEL`` at each offset, with the request toggle at both
       values. After the frames the core is reset three times, a period and
       300 ps, a period and a half, and two periods less 300 ps after the
       edge of a ``GEOMETRY`` write's setup phase, so the write is in its
       access phase. A read and a write follow in reset, and the reset is
       released 1, 4,987 or 9,973 ps after the edge of a ``TBL_SEL`` write's
       setup phase
     - The access in the release cycle ends without PSLVERR after at most 16
       wait states, a figure of this test because the specification gives
       none, and the read returns ``TBL_SEL``. ``TBL_SEL`` advances exactly
       once per ``TBL_DATA`` write, the head stays in RUN with no commit
       pending and no drop, refused commit or drain, and every frame matches.
       Each access during a core reset ends with PSLVERR after at most six
       wait states. After each core reset the access in the release cycle
       ends normally, ``TBL_SEL`` reads it back and advances once on a
       ``TBL_DATA`` write, and ``GEOMETRY`` reads zero
     - R5, either reset released in the cycle of a setup phase
   * - ``top_registers``
     - Every register of the register map, typed into the case file from the
       specification's tables: the reset value on every page, then the
       access type on the supervisor page and on head 1 (RW all ones and all
       zeros, RO and W1C written with ones, WO and the registers with side
       effects written with zero). Unmapped offsets of both pages and the
       pages of heads the build lacks, read and written. A write to a busy
       table bank and to the other bank, a window write to a running head,
       ring size writes out of range and to a running head, an enable
       refused for a head with no set. Single-bit injections into head 0's
       chirp buffers, head 0's record staging and the shared beat buffer of
       point output, then one frame, then ``WINDOW_LOCK``
     - Reset values and field read-back exact, PSLVERR exactly where the
       register map says and nowhere else, ``SAFETY_STATUS`` reports the
       refused enable and clears by W1C. After the frame ``ECC_COUNT`` holds
       10 corrected errors (one per chirp-buffer bank, one in each output
       RAM) and no uncorrectable one,
       ``ECC_STATUS`` the corrected and captured bits, ``ECC_FIRST`` group 2
       of head 0, ``SAFETY_STATUS`` bit 13, and the head still runs. The
       frame matches the model. W1C clears the ECC status and capture but not
       the counts. A locked window refuses writes
     - Register map, SECDED single error
   * - ``top_response_limit``
     - ``RESP_LIMIT`` read after core reset, written with all ones, zero and
       ``0x5A5A5`` and read back. Then the four heads of the use case 3
       scene run one frame each with the limit at 2,000 cycles, while the
       memory answers head 0's Doppler reads and head 2's Doppler write-back
       3,000 cycles late and head 3's Doppler reads 1,000 and head 1's
       write-back 500 cycles late. Then the limit is written 0, and head 0 is
       soft-reset, started again and sends one frame on the same memory
     - Reset value ``0x1000`` and the 20-bit field read back. Heads 0 and 2
       head-fatal with ``STATUS`` bit 15, drained only once their late
       responses have arrived, their frame's records at most a prefix of the
       model's. Heads 1 and 3 in RUN with no error and exact records. With
       the limit off, head 0's frame exact with no error
     - Response limit register and its effect
   * - ``top_slow_memory``
     - N = 64, 16 RX, two tiles per frame, with the Doppler engine's write
       responses delayed by 1,500 more cycles, so responses of two tiles of
       one head are outstanding together
     - Every record matches the model, the two-phase cube check holds
       (gathers only after the right tile's write-back responses)
     - Per-tile fences under overlapping write-backs
   * - ``top_writeback_order``
     - One head at N = 128, N_c = 64, 8 RX, one TX in 16 bands, so four
       tiles of 32 range bins that write back 8 bursts each, 2 frames. The
       Doppler engine's write responses are delayed by 6,000 more cycles,
       longer than a tile, so the write-backs of two finished tiles wait for
       their responses at once while the next tile is written. No target
       lies in the first tile, so the second tile's cells lead the cell queue
     - Every record matches the model, and every gather follows the write
       responses of its own tile
     - The order in which a head's tiles in its fence queue take their
       responses (cover point ``c_two_contexts_waiting``)
   * - ``top_soft_reset``
     - N = 128, 8 RX, two Doppler tiles. Soft reset at five points, timed on
       the AXI traffic: after 60 cube write bursts (the stream is then cut),
       at tile 0's last read beat, 200 cycles after it, at tile 1's last read
       beat and at the second angle gather. After each drain the head is
       started again and one frame is sent into the same slot. After the first
       two resets, 15 frames are first dropped on a link error in that slot,
       which brings its epoch back to the value of the cut work (the model's
       cases of a range job, a response count and a tile held across an
       abort)
     - ``HEAD_STATE`` back to IDLE, drain done in ``STATUS`` (and cleared by
       W1C), both slots FREE, no fatal error, no open transaction and no
       request of the head until it is started again. An aborted frame
       writes no summary and at most a prefix of its records. Every good frame
       matches exactly (numbered after the dropped frames), ``DROP_COUNT[3]``
       is 30 and the cube check sees no stale write. The traffic
       counters must show at least one reset after tile 0's last read beat
       and before its first write-back burst
     - R2, corner case of a head reset with a Doppler tile in flight

Deadline monitors
~~~~~~~~~~~~~~~~~

The summary's ``deadline`` flag is part of every ring comparison. In the
other tests ``DEADLINE`` is written with its largest value, so the model
expects the flag clear. A head of a case can name its own ``deadline`` and
whether its frames are all expected late.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``top_deadline``
     - The two heads of ``top_smallest_sizes``, 2 frames each. Head 0 has a
       deadline of 100 cycles, less than any frame's processing after its
       end marker, head 1 a deadline of 200,000 cycles. Both enable the
       deadline-miss interrupt alone
     - Every summary of head 0 has the ``deadline`` flag and none of head 1
       has it (records and summaries exact), ``DEADLINE_MISSES`` reads 2 and
       0, ``STATUS`` bit 3 is set for head 0 alone, and ``irq_head[0]`` is
       high and ``irq_head[1]`` low after the last summaries. The case fails
       unless it has both a late head and a head on time
     - Deadline monitors, deadline-miss event and interrupt

Isolation
~~~~~~~~~

The tests below follow use case 3 of the requirements at the smallest sizes.
Head 0 runs the one-receiver scene of ``top_smallest_sizes`` and head 1, the
faulted head, its four-receiver scene. The transceiver can put one fault into a
frame at a beat index counted from the frame start: a flipped chirp start, a
chirp cut short (TLAST on that beat and the rest of the channel-chirp left
out), a link error flag, or a silent stream of a given length before the beat.
The rest of a faulted frame is still sent. Head 1's frames are sent one at a
time, each after the previous one's summary or drop, and the memory's cube
check is released for head 1's cube buffers once both of its slots are FREE
after a drop, because a dropped frame's range writes are never read and the
next frame writes them again. Head 0's records must equal the
model's exactly, its ``STATUS`` must show no drop, fatal error or drain, its
``SAFETY_STATUS`` bits must stay clear, and ``DROP_COUNT``, ``FRAMES_STARTED``
and ``FRAMES_DONE`` of both heads must equal the frames sent, dropped and
written.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``top_isolation_markers``
     - Head 0 streams 9 frames. Head 1 sends 7 frames, one by one: good, a
       chirp start at chirp 3 RX 2, good, a chirp cut after beat 9 of chirp 5
       RX 3, good, a link error flag at chirp 10, good
     - After each faulted frame ``DROP_COUNT`` holds exactly the causes so
       far (0 marker, 1 chirp length, 3 link error) and ``STATUS`` shows the
       drop. Head 1's good frames match the model under their frame numbers
       (1, 3 and 5 are missing), and its faulted frames write nothing to the
       ring
     - Use case 3, malformed markers
   * - ``top_isolation_stall``
     - ``stall_timeout`` 64 (1,024 cycles) on head 1. Head 0 streams 5
       frames. Head 1 sends a good frame, a frame with a pause of 900 cycles,
       a frame that stops for 3,000 cycles at chirp 7 and then continues, and
       a good frame
     - The paused frame is kept and matches the model. The stopped frame is
       dropped with cause 4 alone. Head 1's last frame matches
     - Use case 3, stalled stream
   * - ``top_isolation_slverr``
     - The memory answers SLVERR for 4 KB inside head 1's cube buffer 0.
       Head 0 streams 4 frames, head 1 sends one frame into the faulty range.
       Software then soft-resets head 1, removes the error range, starts head
       1 again and sends one frame
     - Head 1 reaches HALTED with both slots FREE, its fatal bit in
       ``SAFETY_STATUS`` and fatal and drain-done bits in ``STATUS``, no open
       transaction and no request until it is started again. The soft reset
       brings it to IDLE. The faulted frame writes no summary and at most a
       prefix of its records. The frame after the restart (frame 0 again)
       matches the model
     - Use case 3, SLVERR on a head's cube
   * - ``top_isolation_decerr``
     - As ``top_isolation_slverr``, with DECERR in the same range
     - As ``top_isolation_slverr``
     - Use case 3, DECERR handled like SLVERR
   * - ``top_isolation_flood``
     - Head 0 streams 2 frames alone (head 1 disabled). Then head 1 is
       started and streams one beat per cycle back to back, with a ring that
       the host never reads, and head 0 streams 2 more frames
     - Head 0's 4 frames match the model. Head 0's latency from its frame end
       beat to the write of its summary record is printed for each frame,
       with the growth of the worst frame during the flood. The growth is
       measured only and is not a pass condition, because the reserved turns
       of the Doppler and angle round robins make it depend on where the
       flood's turns fall. Head 1's counters are printed, and every frame
       start in its beat log must be either accepted (``FRAMES_STARTED``) or
       refused for want of a slot (``DROP_COUNT[6]``)
     - Use case 3, flood, latency measurement

Interference
~~~~~~~~~~~~

The transceiver adds the beat of a foreign FMCW chirp against ours. While the
two chirps' frequencies are close the beat sweeps through the band at a rate
``sweep`` (cycles per sample per sample, the difference of the two slopes
over the sample rate squared), so the burst in the samples is
``amp g(f) exp(j (pi sweep dt^2 + phase + 2 pi az col / N_az))`` with
``f = sweep dt`` and ``dt`` the time from the zero-beat crossing. The
receiver's anti-alias response ``g`` is one up to 0.4 cycles per sample and
falls along a raised cosine to zero at 0.5. A train repeats the crossing
``count`` times with a ``period`` in samples, so a foreign radar with another
chirp period hits a different place of every chirp. Time runs over the
frame's samples as if its chirps were back to back, so a crossing near a
chirp's end runs on into the next chirp. ``model/sfr_model/scene.py`` holds
the same synthesis in Python.

The noise floor of use case 5 is the median range-spectrum power
``|X[r]|^2`` over the target-free range bins of every chirp and receive
channel of the frames, measured on the range data that the design writes to
the cube. A bin is target-free when it is more than 4 bins from every target
and is not bin 0, which DC removal empties. The range data is observable at
the AXI port, while NCI values are not, and every range sample is also
compared with the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``model_interference``
     - Random bursts and settings (guard 0 to 79, taper ``k`` 0 to 6, any
       threshold and wide fraction), directed bursts at the chirp boundary,
       the first chirps after a start, a capped threshold, and the use case 5
       scene synthesized in Python
     - The vectorized model equals a literal transcription of "Interference
       zeroing" (weights and wide count), taper ROM values, carry and both
       tapers at a boundary, levels carried across frames and kept with
       mitigation off, the summary field, the float twin with the same
       weights (43 dB SQNR against the fixed chain), and on the Python scene
       the floor with mitigation within 3 dB of clean and 10 dB above it
       without
     - Model correctness
   * - ``top_interference``
     - Use case 5. Heads 0 to 2 get the same scene (N = 256, N_c = 32, 4 RX,
       3 TX, three targets, the same noise seed), 2 frames each at once.
       Head 0 is clean, heads 1 and 2 get a foreign chirp train that crosses
       the band every 279 samples (sweep 1/40, amplitude 6,000). Heads 0 and
       2 have mitigation on (threshold 4.0, guard 6, ``k`` = 3, wide 45/256),
       head 1 has it off and is otherwise the same. The memory is ready 90%
       of cycles with 10 to 60 cycles of latency. Every head has weight 1,
       so every pair of Doppler tiles is split by another head's turn and the
       rate checker measures no tile
     - Records and summaries of all three heads exact, every range sample in
       the cube equal to the model's, ``STATUS`` bit 13 and ``INTF_WIDE`` as
       modelled. Heads 1 and 2 got identical samples and head 0 differs from
       them only during the foreign chirps, and the model flags nothing on
       head 0. Pass condition: head 2's noise floor within 3.0 dB of head
       0's, every target reported by head 2 in every frame, and head 1's floor
       at least 10 dB above head 0's, which shows that the mitigation made the
       difference. The three floors are printed
     - Use case 5
   * - ``top_interference_boundary``
     - N = 128, N_c = 32, 4 RX, mitigation on (threshold 3.0, guard 5,
       ``k`` = 4, wide 128/256), 2 frames. One foreign train crosses the band
       4 samples before the end of every third chirp and runs 8 samples into
       the next chirp, a slow one covers about 100 samples of three chirps
     - Records, summaries and every range sample exact, ``STATUS`` bit 13 and
       ``INTF_WIDE`` as modelled, every target reported. The model must see
       spans that reach a chirp's end, carry spans, wide spans and a span in
       chirp 0 of the second frame (level from the frame before), or the case
       fails
     - Corner case of a burst spanning a chirp boundary, wide count

Detection testbench
~~~~~~~~~~~~~~~~~~~

``unit_detect`` (``make -f dv/detect/detect.mk test``) drives ``sfr_detect``
at its ports alone. A script writes random NCI frames for four heads and the
cells that the model's CFAR expects, and the testbench plays the scheduler,
the Doppler engine and the angle engine around the unit:

* Each head's frames take its two slots in turn. A slot's snapshot is written
  only after the frame before it in that slot has popped its frame-end marker
  and its busy bit is clear, and the epochs are fixed per slot.
* Tiles are dispatched round robin over heads whose
  ``detect_sched_line_room`` is high. Dispatches to different heads can come
  in consecutive cycles, and dispatches to one head are at least three cycles
  apart, because the flag shows a dispatch two cycles after the dispatch
  cycle. A model engine
  sends each tile's rows at least 16 cycles after its dispatch, one cell per
  accepted cycle in range order, with ``row_last`` and ``frame_last``, and
  random idle cycles.
* Queue heads are popped at random, at least two cycles apart. The item on
  ``detect_angle_cell`` in the next cycle must equal the queue head that was
  popped, and no item may appear without a pop.

The check requires every head's popped items to equal the model's cells in
range-bin then ``d'`` order, with tag, shift, power and noise, up to the point
limit, then the frame-end marker with the excess count. The ``point_excess``
events of each head must add up to the excess, ``doppler_detect_ready`` must
stay high, no other event may be driven, and after the last frame no busy bit
and no queue item may be left. A marker's excess count is expected to hold at
8,191, while the events must add up to the true excess. The unit's bound
checkers run throughout. Among them, ``sfr_detect_push_checker`` asserts that
every cell leaving the CFAR datapath finds its row's queue reservation, which
is made one cycle after the row is picked, and that a head's excess count
never returns to zero before a frame start, the frame's marker or a purge
clears it.

.. list-table::
   :header-rows: 1

   * - Run
     - Drives
     - Covers
   * - ``full``
     - 102 frames. Every range window size (T = 1 to 16) with CA and every
       range rank with OS (T = 1 to 8, ranks 1 to 2T), every Doppler window
       size with CA and every Doppler rank with OS (T = 1 to 16, ranks 1 to
       2T), each with its dimension enabled, random guards of 0 to 3, AND of
       both dimensions and each alone, D' from 2 to 128, N of 64 and 128,
       alpha from 0 to 17. NCI values of few levels (many ties), spread
       values, and values near 2^32 - 1 with zeros, 4% of cells scaled up as
       targets. Point limits of 0, 3, 40 and 4,096. Pops 60% of cycles,
       10% idle cycles on the NCI input
     - Both range edges and the Doppler wrap of every cell, the tie rule, the
       widest products, truncation and excess counts
   * - ``slow_pops``
     - 12 frames with thresholds below 2 and no point limit, so that half of
       the cells are detected, popped in 3% of cycles
     - Full cell queues holding back rows and tile admission
   * - ``free``
     - The same frames popped whenever a head has an item
     - Back-to-back pops
   * - ``purge``
     - 12 frames with no point limit. Heads 1 and 2 are each aborted once in
       mid-frame, after a quarter to three quarters of a frame's cells, as
       control does it: the slot's epoch advances, ``sched_head_purge`` is
       held, the frame's tiles not yet dispatched are dropped, the tiles
       already dispatched are still sent with the old epoch, and no pop or
       dispatch of the head is made until the unit's busy bits and the
       engine are clear. The later frames of those heads reuse the slot with
       the new epoch. In heads 0 and 3 one frame each turns stale without a
       purge, after a quarter to three quarters of its cells: the slot's
       epoch advances, the frame's tiles not yet dispatched are dropped, the
       dispatched ones are still sent with the old epoch, and the head's next
       frame in the other slot may already be arriving. The frame counts as
       ended once the unit's busy bit of its slot is clear
     - Purge, stale rows, a stale front frame dropped beside a later frame,
       and a slot reused after an abort. A cut frame may show any prefix of
       its cells and no marker, and every later frame must be exact
   * - ``rate``
     - Eight frames, two per head, of range OS alone over 16 training cells
       (T = 8, random rank and guard) at N = 128 and D' = 64, popped whenever
       a head has an item, with no idle input cycles. The run must end
       within 110% of one cycle per cell sent, and the rest allows for the
       model engine's 16 to 79 cycles between a dispatch and its first cell
     - Range OS at its largest window keeping up with one NCI cell per
       cycle
   * - ``excess``
     - Five frames in which every cell is detected (both alphas 0, CA in
       both dimensions with guard 1 and T = 2, no zero NCI), 4 RX and two
       bands, popped whenever a head has an item, with no idle input cycles.
       Head 0 gets N = 128 and D' = 64 with a point limit of 0 (8,192
       excess), then the same frame with a limit of 4,096. Head 1 gets N = 256
       with a limit of 3 (16,381 excess), head 2 N = 128 with a limit of 1
       (8,191 excess), and head 3 N = 128 and D' = 128 with a limit of 0
       (16,384 excess)
     - Excess counts at and beyond the marker's 13 bits, which must hold at
       8,191, and a count that starts again from zero in the frame after a
       held one

Point output testbench
~~~~~~~~~~~~~~~~~~~~~~

``unit_output`` (``make -f dv/output/output.mk test``) drives ``sfr_output``
at its ports alone, with its bound checkers, from random initial state. The
testbench ``dv/output/sfr_output_tb.sv`` plays the scheduler, the angle
engine, the memory fabric and the host around the unit, and its scoreboard is
written from "Point ring", "Records" and "Point ring writes" of the interface
specification:

* Each head runs a list of frames in its two slots, the lower free slot first.
  A frame's slot flags (``sched_slot_sat``, ``sched_slot_late``,
  ``ingest_slot_wide``) are set when it takes the slot and held until the slot
  is released. A slot is released only once the frame's marker has been taken
  and ``output_sched_busy`` of the slot reads low after that, so a busy bit
  that clears before the summary is built gives the summary the next frame's
  flags.
* Pops are made at random, at least two cycles apart, only for a head whose
  ``output_sched_room`` is high. The angle model offers each popped item 2 to
  6 cycles later in pop order, holds it until taken, and turns a point item
  whose epoch has gone stale into a record built from zero data.
* The fabric model takes requests and write beats with separate random
  ready, pairs them in request order, and returns each burst's response
  after a random latency, in order per head and interleaved across heads,
  with SLVERR or DECERR on chosen bursts.
* The host moves ``rd_ptr`` up to the acknowledged ``RING_WR_PTR`` at once,
  after random delays, or holds it.

Every ring entry must be the next entry of its head, at
``ring_base + (entry mod size) x 16``, with a whole record's strobes in its
half, and equal to the next message taken or, for a marker, to the summary
computed from the frame's own entries, excess and slot flags. A message may be
missing only when it was stale when taken, when its frame was aborted, or when
the ring had no room for it with the ``rd_ptr`` in force when it was taken.
An entry written with too little room for the ``rd_ptr`` in force when its beat
or request was first offered fails, and so does a burst that runs past 16
beats, a 4 KB boundary or the end of the ring, or goes on after a summary.
``RING_WR_PTR`` may only move to the end of a burst whose response has been
delivered, within four cycles. Every entry's slot must show busy from the
cycle after the message is taken until its write response. Each summary must
be reported once, in order per head and not before its response, and the
``ring_drop``, ``summary_drop`` and ``frame_done`` events must add up to the
records and summaries dropped and the summaries written without an error.
No other event and no ECC report may be raised, and at the end no busy bit
may be set and every room flag must be high.

.. list-table::
   :header-rows: 1

   * - Run
     - Drives
     - Covers
   * - ``basic``
     - 12 frames per head of up to 40 points, rings of 64 to 512 entries,
       fabric always ready, responses after 2 to 6 cycles
     - Records and summaries in order, ring wrap, truncated frames
   * - ``backpressure``
     - 20 frames per head, request and write data ready 40% and 50% of
       cycles, responses after 1 to 80 cycles, a host that lags behind
     - Backpressure on both channels, drops on a nearly full ring while
       ``rd_ptr`` moves
   * - ``ring_full``
     - Heads 0 and 1 hold ``rd_ptr`` at 0 with 64-entry rings (head 1 with
       ``size_log2`` 3, which is limited to 6). Their first frame has 70
       points and an excess of 8,190, the second 5 points, then the host
       catches up and a frame of 20 points follows
     - 63 records and the summary written, 7 dropped, ``points_dropped``
       saturated at 8,191, the second frame's records and summary dropped,
       the third frame whole
   * - ``abort``
     - 24 frames per head, 12 head aborts in mid-frame: the epochs of the
       head's slots in use advance, the purge rises 0 to 3 cycles later and
       is held until the head's busy bits clear. Fabric stalled for 300 of
       every 1,000 cycles
     - Purge, stale messages discarded, an aborted frame writes only a prefix
       of what was taken before the abort, the slot reused with its new epoch
   * - ``stale_epoch``
     - As ``abort``, but the epoch of one slot advances with no purge, as a
       frame drop does it
     - As ``abort``, and every summary's ``points_written`` counts only its
       own frame's records
   * - ``errors``
     - 15% of bursts answered with an error
     - ``RING_WR_PTR`` advances over errored bursts, their summaries are
       reported without ``frame_done``
   * - ``stall``
     - Fabric stalled for 2,000 of every 3,000 cycles, pops whenever a head
       has room
     - The room flag of a head with items left falls during every stall,
       and nothing is lost
   * - ``reset``
     - Core reset at cycle 1,500 in mid-traffic, then 12 new frames per head
     - No ready, valid, report or busy bit and write pointers at zero during
       reset, normal operation after it

``unit_output`` also runs ``ring_full_slow``, which is ``ring_full`` with
responses after 150 to 200 cycles, so that a summary is dropped while the
head's previous burst waits for its response, and ``backpressure`` with
seeds 17, 19 and 30.

The testbench does not check the exact cycle of a room flag, the pop to
message latency, or which cycle a written summary's report comes in. It
cannot tell when an entry was allocated, so an aborted frame's entries that
were taken before the abort may be written or discarded. ECC injection is
not driven.

Order-statistic CFAR
~~~~~~~~~~~~~~~~~~~~

Each head of ``top_os_cfar`` names the cells that must be detected in every
frame, and the masked cells that OS must detect and CA must miss. Both are
checked on the model's results for the samples the design accepted, so the
case fails when its scene no longer reaches them. The model is also run with
CA in place of OS on the same samples, and the case fails if that gives the
same ring entries, so exact records show that the OS path ran.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``top_os_cfar``
     - Four heads at N = 64, N_c = 32, 4 RX, one TX, B = 2 (D' = 16), rect
       windows, DC removal off, two frames each. Head 0 has range OS over 16
       training cells (T = 8, rank 12) with Doppler CA, and a target of
       amplitude 0.03 two range bins from a full target. Head 1 has range CA with Doppler OS (T = 2,
       rank 2), and a weak target two Doppler bins from a full one. Head 2
       has OS in both dimensions (range rank 1 of 4, Doppler rank 3 of 8)
       with targets at range bins 0 and 63 and at ``d'`` 0 and 15. Head 3 has
       Doppler OS alone (T = 1, rank 2) with targets at range bins 0 and 63
       and at ``d'`` 15 and 0. Heads 0 and 1 also have targets at range bins
       0 and 63
     - Every record and summary equals the model's, each named cell is
       detected in every frame, the weak targets are detected with OS and
       missed with CA, and CA in place of OS gives other ring entries
     - OS in range, OS in Doppler, mixed CA and OS, OS alone, masking of a
       weak neighbour, corner cases of a detection at range bin 0, at the
       last range bin and at both Doppler wrap cells with OS on

Saturation
~~~~~~~~~~

The saturation case checks the per-stage sticky flags against the stage masks
of the model on the samples the design accepted. Each head names the corner
it reaches, and the case fails when the model's masks show that its full-scale
frame does not saturate that last stage together with the output rounding
and nothing else.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``top_saturation``
     - Two heads at N = 64, N_c = 32, 4 RX, one TX. Head 0 gets a tone of
       amplitude 30,000 with every range scale bit set except the last stage
       (``range_scale`` 0x1F) and a Doppler window of 16,384, so that only the
       last range stage and the range output rounding saturate. Head 1 gets a
       tone of amplitude 24,000 with every range scale bit set and
       ``doppler_scale`` 0x0F, so that only the last Doppler stage and its
       output rounding saturate. One frame each, then the flags are cleared by
       W1C and a frame at amplitude 4,000 follows
     - ``RANGE_SAT``, ``DOPPLER_SAT`` and ``ANGLE_SAT`` of each head equal the
       model's masks after each frame (0x420 and 0x410 after the full-scale
       frames, zero after the quiet ones), ``STATUS`` bits 4 to 6 are set
       exactly for the nonzero masks, the flags read zero after W1C, and every
       record and summary (with its ``saturated`` flag) equals the model's
     - Corner case of full-scale saturation in the last range and Doppler
       FFT stages

Four heads
~~~~~~~~~~

The tests below run four heads of different sizes and weights at once. Their
transceivers draw samples and pacing from generators of their own
(``+sensor_seed``), restarted for each scene, so a head's stimulus does not
depend on the traffic of the others. The testbench writes a trace of every
AXI handshake and of the chirp ends of every head (``+axi_trace``), from
which the port figures below are taken. The shares come from the monitors of
`Share measurement`_. In the use case 3
tests the memory also draws its ready, latency and ordering choices from
hashes of the cycle and of each ID's own transaction count
(``+mem_hashed``), so a head's memory timing changes only when its own
requests do. Latency is counted from a frame's end beat to the write of its
summary record, which follows its last point record. The Doppler tile-rate
check is switched off in these tests (``+tile_rate_unchecked``), and the
checker only prints its figures. These tests have not been run with the
check on, which measures at the engine's ports.

Share measurement
^^^^^^^^^^^^^^^^^

Two bound monitors give the testbench the engine and write shares. The
scheduler's trace checker (``sfr_sched_trace_checker``, ``+sched_trace``)
logs every Doppler dispatch, angle pop, hold report and fence, the slot
states, the cell-queue flags, both engines' ready flags and the head whose
turn each round robin runs (its ``decide_head``), each with the testbench's
cycle. The
fabric's share checker (``sfr_fabric_share_checker``) counts the write beats
granted in the cycles in which the cube writer's request waits, from the
write arbiter signals that the microarchitecture document lists, and prints
them at the end of every top-level run. A case that sets
``write_share_min`` passes ``+write_share_min`` to it. The run then fails
when fewer beats of other clients than that were granted while the cube
writer waited, or when the cube writer's share of the beats is below four
fifths. The fabric testbench runs every seed with the same checker and
``+write_share_min=256``. A planted change in a copy of the arbiter that
charged other clients two credits per beat instead of four failed both
seeds that were run (share 0.79).

After its saturated phase the fabric testbench returns head 0's stream
bucket to its reset settings, with all four heads in RUN, and floods the cube
writer for 30,000 cycles with head 0's 16-beat bursts against 16-beat
Doppler write-back and ring writes. Its cube writer model takes a burst of
head 0 only while ``fabric_cube_stream_open[0]`` is set, at most every
other cycle so that each decision sees the previous debit. The test requires
the bytes taken to stay within the write credit rate and depth (6.25 bytes
per cycle plus 64 KB and one burst), the regulator to hold head 0 in some
cycles, and the other clients to receive at least 40 % of the write beats
granted from cycle 10,000 of the phase, when the depth is spent. The 40 %
bound also holds for an arbiter in which bursts above the rate take the
other clients' turns, so it is looser than the write arbiter needs. The
write arbiter's bound checker
asserts in every run that the cube writer is never granted through the other
clients' round robin. In the bucket phases the model takes bursts on the
stream bucket's own open bit, so that the buckets' rates are measured without
the regulator. Every isolation phase starts with full regulators.

The scheduler reserves every head's turns and lends no idle time, so a head's
share of an engine is first the turn time it holds. A head's turn time is
counted as the specification defines the turn's counted cycles: every cycle
of the head's turn counts from the first one in which the engine's ready is
high. A ready change takes effect in the cycle that the trace gives it,
before a turn change of the same cycle. A round starts when
the turn moves to the lowest head. The turn share is measured over the whole
rounds from the engine's first dispatch to its last hold report, and the
measurement fails when there is no whole round or less turn time than one
round of full quanta.

A share of engine time used is the sum of the hold reports over whole
rounds in which every head was backlogged. Hold reports are matched to the
dispatches in order. Because the round visits the heads in order 0 to 3, a
dispatch for a lower head than the one before it starts a new round, and the
dispatches before the first such one belong to no round. A head
is backlogged as the specification defines it (Engine ready), which the
testbench works out from the scheduler trace: for the Doppler engine while
one of its slots is WRITTEN or TRANSFORMING with tiles not yet dispatched and
its detection line buffer has room, and for the angle engine while the front
item of its cell queue is admitted (its tile fenced, its frame's tiles all
fenced for a frame-end marker, or stale) and its record staging has room.
The trace does not show the job buckets, so a scene that sets one fails the
measurement. A round counts only when every head was
backlogged in every cycle from the round's first dispatch to the next
round's first dispatch. A round in which a head runs out of work is left out
whole, because the heads after it in the round order would otherwise be
measured for a shorter time than the heads before it. The measurement fails
when no round counts, or when the counted rounds hold less engine time than
four rounds at the weights.


Each use case 3 test runs the scene twice. The baseline run is the same
scene with the faulted head enabled, with the same weight, running its normal
frames. The faulted run differs from it only in the fault. Both runs enable
their heads in cycle 26,000 (``enable_cycle`` of the scene, the script's
``wait_until``), which fails the run if its programming is not done by then,
because the round robins' phase at the enable depends on the enable cycle and
a faulted head's settings can take longer to program. The test then
requires the other three heads' ring entries to be bit-identical between the
two runs (and equal to the model's in both) and the latency of each of their
frames to grow by at most 5 % against the same frame of the baseline. Every
frame's growth is printed. Several cases share the same baseline run, so
the case runner simulates a baseline once per testbench build and copies its
outputs for every later case whose script, stimulus files, plusargs and
testbench binary are byte-identical (the coverage file name aside). The
four heads are

.. list-table::
   :header-rows: 1

   * - Head
     - Size (``N`` x ``N_c`` x RX, TX, ``B``)
     - Weight (range, Doppler, angle)
     - Frames
   * - 0
     - 64 x 32 x 1, 3 TX, 8 bands
     - 1
     - 3 or 4 at 40 Msps, 20,000 cycles apart
   * - 1 (faulted)
     - 64 x 32 x 4, 1 TX, 2 bands
     - 1
     - 3 at 40 Msps, or the fault's sequence
   * - 2
     - 128 x 32 x 2, 3 TX, 4 bands
     - 2
     - 3 or 4 at 40 Msps, 20,000 cycles apart
   * - 3
     - 64 x 64 x 8, 2 TX, 4 bands
     - 3
     - 3 or 4 at 40 Msps, 10,000 cycles apart

In every faulted run the other heads' ``STATUS`` must show no drop, fatal
error or drain, their ``SAFETY_STATUS`` bits and interrupts must stay clear,
and their counters must equal the frames sent and written. Every head has
``IRQ_ENABLE`` set for drops, fatal errors and drain timeouts and
``SAFETY_IRQ_ENABLE`` for every bit. A head-fatal fault must leave the faulted
head HALTED with both slots FREE, ``SAFETY_STATUS`` bit ``h``, ``STATUS`` fatal
and drain done, ``FRAMES_DONE`` zero, no drop count other than cause 6, both
interrupt lines high, and no open transaction or request of the head.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``top_uc2_four_heads``
     - Use case 2. Head 0 on the CI scene (256 x 64 x 16, 3 TX, 256
       detections per frame at far range), head 1 at 128 x 128 x 8 (2 TX, 128
       detections), head 2 at 64 x 128 x 8 (3 TX, 20 Msps, about 70
       detections), head 3 at 512 x 32 x 4 (1 TX, 64 detections), weights 4,
       2, 1 and 1, so that each head's tiles and cells fill its share of a
       round. Frames 60,000 cycles apart, five with aligned frame starts,
       then five with starts 43,000 cycles apart. Memory with 70 % ready and 10 to 80 cycles of
       latency
     - Records exact. Every frame of every head within 600,000 cycles from
       last chirp to summary. Each head's share of the Doppler and of the
       angle engine's turn time within ±5 % of the weight's share over the
       whole rounds of the ten frames. Each head's share of the Doppler
       engine's time within ±5 % of the weight's share over the whole rounds
       in which every head was backlogged (see `Share measurement`_), failing
       when no round counts. The same share of the angle engine is measured
       when the scene has such a round, and it has none (the cells take 4 to
       24 cycles and the queues empty as fast as the Doppler engine fills
       them), so ``top_angle_shares`` measures it on a scene of its own.
       ``DOPPLER_TIME`` and ``ANGLE_TIME`` equal to the sum of the head's
       hold reports, ``DOPPLER_BACKLOG_TIME`` and ``ANGLE_BACKLOG_TIME``
       between the sums of the jobs of the whole rounds that the trace
       shows backlogged with their ends moved two cycles outward and inward,
       rounds taken from the decisions as the specification states.
       Every hold report against the specification's hold time of its job:
       ``F`` to the largest extraction count for a whole tile, ``max(P, A)``
       for a cell with data and one for a frame-end marker
     - Use case 2, R10, R11
   * - ``top_angle_shares``
     - Four heads at 64 x 32 x 16 with 12 TX (192 virtual channels, 16
       bands), one frame each at 20 Msps with aligned frame starts. The
       arrays are placed on grids of 16 rows at ``N_az = 64`` (head 0), 12
       rows at 64 (head 1), 16 rows at 32 (head 2) and 8 rows at 64 (head 3),
       so a cell holds the angle engine 256, 192, 128 and 128 cycles. Range
       CFAR at a quarter of the training mean on noise with three weak
       targets detects nearly every cell, and point limits of 128, 112, 96
       and 96 keep each head's queue filled for about as long as its angle
       weight (4, 2, 1 and 1) needs. Doppler weights are equal. Memory as in
       use case 2
     - Records exact. Angle shares within ±5 % of the angle weight's share
       over the whole rounds in which every head was backlogged, measured as
       for use case 2, and failing when no round counts. Engine-time
       counters and hold reports of both engines checked as in
       ``top_uc2_four_heads``
     - Use case 2 (angle share), R10
   * - ``top_angle_shares_short``
     - As ``top_angle_shares``, with the channel counts, transmitters, bands
       and one-row grids of the four use case 2 heads (16 RX and 3 TX at
       ``N_az = 64``, 8 RX and 2 TX at 32, 8 RX and 3 TX at 32, 4 RX and 1 TX
       at 16), so a cell holds the angle engine about 24, 8, 12 and 4 cycles.
       Point limits of 512, 512, 512 and 1,000
     - As ``top_angle_shares``. A dispatch charged ``e + 2`` would give these
       holds shares of about 0.542, 0.235, 0.126 and 0.098
     - Use case 2 (angle share), R10, charge of a dispatch
   * - ``top_peak_rate``
     - Four heads at 16 RX and 40 Msps (256 x 32, 128 x 64, 64 x 128 and
       256 x 32 with 6 TX), three frames each with 50,000 cycles between
       frames, so that each frame's Doppler write-back and gathers run during
       the next frame's chirps. Memory always ready with 10 to 80 cycles of
       latency
     - No frame dropped, records exact. The cube writer's share of the write
       beats granted while its request waits at the write arbiter at least
       80 %, with at least 256 beats of other clients granted in those
       cycles (see `Share measurement`_). Every head's ingest buffer below
       its size at its highest fill, with the margin printed. The longest
       wait of a Doppler or point output write, counted in the cycles in
       which it could be granted, within the specification's bound of 983
       cycles. For information the test prints the cube writer's share of W
       beats in windows of 1,024 cycles with the W channel at least 90 % busy
       and other clients writing
     - R8, P2, P3
   * - ``top_doppler_mixed_sizes``
     - Two heads, one frame each with aligned starts: 64 x 256 x 4 (5 TX in 8
       bands) and 512 x 32 x 4 (1 TX in 2 bands), weights 1 and 1, the head
       2 and head 3 settings of an earlier use case 2 scene
     - Records exact, no drop
     - Doppler tiles of different chirp counts in one engine
   * - ``top_isolation4_markers``
     - Head 1 sends 7 frames one at a time: good, a chirp start at chirp 3 RX
       2, good, a chirp cut after beat 9 of chirp 5 RX 3, good, a link error
       at chirp 10, good. The other heads send 4 frames
     - Drop counts by cause after each faulted frame, ``STATUS`` drop bit and
       the head's interrupt, cleared by W1C. Head 1's good frames exact
     - Use case 3, malformed markers
   * - ``top_isolation4_stall``
     - ``stall_timeout`` 64 on head 1. A good frame, a pause of 900 cycles, a
       stop of 3,000 cycles at chirp 7, a good frame
     - The paused frame is kept, the stopped one dropped with cause 4 alone
     - Use case 3, stalled stream
   * - ``top_isolation4_slverr``, ``top_isolation4_decerr``
     - SLVERR or DECERR for the second 4 KB of head 1's cube buffer 0
     - Head-fatal as above
     - Use case 3, SLVERR and DECERR on the cube
   * - ``top_isolation4_decerr_ring``
     - DECERR for the whole of head 1's ring
     - Head-fatal as above
     - DECERR on the ring
   * - ``top_isolation4_firewall``
     - Head 1's ring placed right past the end of its window, which the
       configuration check does not look at
     - Head-fatal as above, with no ring write of the head on the port
     - Firewall violation
   * - ``top_isolation4_bucket``
     - Head 1's job bucket enabled with a refill of one byte per 16 cycles and
       a depth of 65,536 bytes, which pays for one tile. The baseline refills
       it at 65,535 bytes per 16 cycles
     - Head 1 stays in RUN with no fatal error and fewer frames done than
       sent, drop counts only of cause 6, and every frame it sent either
       accepted (``FRAMES_STARTED``) or counted in ``DROP_COUNT[6]``, at least
       one of them
     - R1, starved bucket
   * - ``top_isolation4_overrun``
     - Head 1 at 64 x 128 x 1 with 7 TX in 8 bands at 160 Msps. Its tiles
       report 2,048 cycles of hold and their fences follow their dispatch
       by about 3,900 cycles. The baseline runs head 1's normal settings
     - Head 1's records exact in both runs
     - Head whose jobs overrun
   * - ``top_isolation4_flood``
     - Head 1 streams one beat per cycle back to back into a ring that is
       never read, for as long as the other heads run
     - Every frame start of head 1 accepted or refused for want of a slot,
       head 1 in RUN with no fatal error
     - Use case 3, flood
   * - ``top_isolation4_late_doppler_read``
     - Both runs set ``RESP_LIMIT`` to 400 cycles. In the faulted run the
       memory returns the read data of head 1's Doppler tile reads 30,000
       cycles late (``+mem_r_extra_doppler_h1``), while every other
       transaction keeps the baseline's timing rules
     - Head-fatal as above, with ``STATUS`` bit 15 (late response) set and
       the drain ended only after the late data has arrived. The baseline's
       longest response time of every client, counted as the response limit
       counts it from the AXI trace, is printed and must stay below the
       limit. Every Doppler tile of the other heads leaves the engine at
       most ``RESP_LIMIT + 8`` cycles later than in the baseline, the
       specification's bound on the wait behind a late head's tile (tiles
       matched per head in order from the scheduler trace). The same delay
       of the other heads' angle items is printed
     - Use case 3, late read data of a Doppler tile
   * - ``top_isolation4_late_angle_read``
     - As ``top_isolation4_late_doppler_read``, with the read data of head
       1's angle gathers 30,000 cycles late (``+mem_r_extra_angle_h1``)
     - As ``top_isolation4_late_doppler_read``. The delay of the other heads'
       angle items and Doppler tiles is printed only, and the 5 % latency
       check decides
     - Use case 3, late read data of a gather
   * - ``top_isolation4_late_cube_write``
     - As ``top_isolation4_late_doppler_read``, with the write responses of
       head 1's cube writer 30,000 cycles late (``+mem_b_extra_cube_h1``)
     - As ``top_isolation4_late_angle_read``
     - Use case 3, late responses of a head's cube writes
   * - ``top_isolation4_slow_within_limit``
     - The four-head scene, with every Doppler write response of head 1 3,920
       cycles late (``doppler_b_extra_h1``), within the reset ``RESP_LIMIT``
       of 4,096, against a baseline that differs only in that delay
     - The other heads' records bit-identical and their latency within 5% in
       every frame. Head 1 in RUN with no fatal, late, drain or drop bit,
       three frames done and its records equal to the model's, and its
       longest response below 4,096 and at least 3,920 cycles
     - Use case 3, a head whose responses are slow but within the limit
   * - ``top_isolation4_slow_gather_within_limit``
     - As ``top_isolation4_slow_within_limit``, with head 1's gather read
       data 3,920 cycles late (``angle_r_extra_h1``)
     - As ``top_isolation4_slow_within_limit``
     - Use case 3, slow gathers within the limit

Turn rules and the write credit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests below run the four-head scene of the use case 3 tests twice, as
those do, and check the turn rules of "Shares" and the write arbitration of
"Arbitration" in the interface specification. Each requires the other three
heads' ring entries to be bit-identical to the baseline and, except
``top_turn_disable_idle``, their latency per frame to grow by at most 5 %, and
the turn tests add the checks below on the turn trace of both runs.

Three checks recur in the tests of the turn rule of "Turns". A quantum check
requires every member turn of both runs, on both engines, to be loaded with
its head's quantum, whatever the head's debt (a turn cut when its head leaves
the round is left out). A counted check requires every such turn to last
exactly its load in counted cycles. A start check compares the member turns
of every other head with the baseline's, turn by turn in order on both
engines, up to the last turn that both traces hold: every one must start in
the same cycle, and each head must have at least two turns after the faulted
head's first Doppler dispatch, or nothing was compared after the runs could
differ. The moved turns are printed with their shift.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``top_turn_late_admission``
     - Head 1 at 64 x 32 x 16 (1 TX, B = 2, two tiles of ``F = 4096``) with
       40,000 cycles between frames, in both runs. Its job bucket is one tile
       deep (98,304 bytes) and refills at 52 bytes per 16 cycles, about
       30,200 cycles a tile, a little longer than a Doppler round of 28,686
       counted cycles, so its second tile of a frame is admitted part-way
       into its turn. The baseline refills the same bucket at 65,535 bytes
       per 16 cycles
     - Every Doppler dispatch of every head, in both runs, finds budget and
       at least two cycles left in its turn, and a turn's first dispatch after
       its first counted cycle has ``e + 2 <= T`` in its decision cycle, so no
       late admission holds the engine past its turn uncharged. Every turn of
       every head in both runs, not skipped or cut, lasts exactly its timer
       load in counted cycles in a row from its first ready cycle. No Doppler
       turn of heads 0, 2 and 3 in the faulted run starts with a stretch that
       is not counted 1,000 cycles or more longer than the longest of the
       baseline, the margin by which ``top_isolation4_slow_writeback`` shows a
       held turn start. The longest such stretch of each head is printed for
       both runs. The faulted run must reach a late admission: head 1's job
       bucket, replayed from its Doppler and angle dispatches with each angle
       item charged nothing and the largest cell cost, covers a second tile
       after the first counted cycle of one of head 1's turns in which it has
       not yet dispatched, and each such admission is printed with the cycles
       left in the turn. Head 1's records exact in both runs
     - Late admission
   * - ``top_turn_halted``
     - Head 1 halts on a firewall violation (its ring past its window) while
       head 0, the head before it in the round, detects nearly every cell
       (range CFAR alone at half the training mean, point limit 256) and pops
       cells up to the end of its turns. The baseline runs head 1's frames
     - Every turn of every head in both runs, not skipped or cut, lasts
       exactly its timer load in counted cycles, all of them in a row from
       its first ready cycle. Every angle turn of head 1 after its last
       dispatch in the faulted run is no longer than its not-ready start plus
       its load, as a working turn that dispatches at once, and their lengths
       are printed against head 1's working turns of the baseline. Head-fatal
       as in the use case 3 tests
     - A halted head's angle turn
   * - ``top_turn_idle``
     - Head 1 at weight 4, so its turns fill 40 % of each round, is soft-reset
       3,000, 9,000 and 15,000 cycles after its frame starts, started again
       between resets by a write of 1 to every enable bit, and left in IDLE.
       The baseline runs its three frames
     - From its first member turn on, no turn of head 1 is passed or cut in
       IDLE or in RUN, and every turn lasts exactly its timer load in counted
       cycles. Head 1 ends IDLE with drain done after each reset and no
       transaction after its drains
     - A head entering IDLE mid-turn
   * - ``top_turn_disable_halted``
     - Head 1 halts on a firewall violation in both runs. In the faulted run
       software then writes ``HEAD_ENABLE`` with head 1's bit at 0
     - Head 1 stays HALTED, ``HEAD_ENABLE`` reads 0 for it, and every turn
       of head 1 that starts after the write is a member turn in both rounds,
       none passed. Head-fatal as in the use case 3 tests in both runs
     - ``HEAD_ENABLE`` written 0 while HALTED
   * - ``top_turn_disable_idle``
     - Head 1 at weight 4 runs one frame and is soft-reset into IDLE in both
       runs. In the faulted run software then writes ``HEAD_ENABLE`` with head
       1's bit at 0 in cycle 200,000, inside one of head 1's Doppler turns
     - A turn of head 1 that runs when the write takes effect is cut, no
       member turn of head 1 runs past the write, and every later turn of head
       1 in both rounds is passed in one cycle. At least one turn must be cut.
       Every other turn lasts exactly its timer load in counted cycles in a row
       from its first ready cycle. Head 1 ends IDLE. The other heads' records
       are bit-identical to the baseline. Their latency is printed and not
       compared, because a head that leaves the round moves the other heads'
       turns by the turn rules
     - A turn cut when its head leaves the round
   * - ``top_flood_no_bucket``
     - Head 1 streams one beat per cycle back to back with its stream bucket
       disabled, as ``top_isolation4_flood``, with the memory ready in 50 % of
       cycles, so that the flood alone needs the whole write channel and the
       cube writer waits nearly all the time
     - As ``top_isolation4_flood``
     - Write credit regulator holding a flood before the shared queue
   * - ``top_flood_stream_bucket``
     - As ``top_flood_no_bucket``, with head 1's stream bucket enabled at 64
       bytes per 16 cycles and 16 KB deep in both runs
     - As ``top_isolation4_flood``
     - Write credit with a flood within a stream bucket
   * - ``top_isolation4_slow_writeback``
     - Both runs set ``RESP_LIMIT`` to 400 cycles. In the faulted run the
       memory answers head 1's Doppler write-back 30,000 cycles late
       (``+mem_b_extra_doppler_h1``), longer than a Doppler round, while
       every other transaction keeps the baseline's timing rules
     - The use case 3 checks of the other heads (records bit-identical,
       latency within 5 % in every frame). Head 1 head-fatal as in the
       other use case 3 tests, with ``STATUS`` bit 15 (late response), and
       drained only after the late responses have arrived. The baseline's
       response times against the limit as in
       ``top_isolation4_late_doppler_read``. Every Doppler tile of the other
       heads leaves the engine at most ``RESP_LIMIT + 72`` cycles later than
       in the baseline: the specification's ``RESP_LIMIT + 8`` for the
       writer's wait and the refusal, and one cycle for each of the 64 beats
       that the beat queue drops. The turn traces of both runs are
       printed
     - Design review V2, slow write-back of one head
   * - ``top_turn_first_tile_100``
     - Head 1 at Doppler weight 2 with two full tiles per frame (64 x 32 x
       16, 1 TX, ``F = 4,096``) and 40,000 cycles between frames. From its
       first frame start, after the check of its commit, its job bucket is
       enabled at rate zero with depth zero, which holds every job. The
       release raises the depth, which leaves the level at zero, and then
       writes the highest rate, which covers a tile within about 24 cycles.
       The baseline writes it in cycle 60,000, inside head 0's turn, so the
       first tile is dispatched in the first counted cycle of head 1's next
       turn. The faulted run writes it in a cycle taken from the baseline's
       turn trace, so that the tile is admitted 100 counted cycles into that
       same turn, with the APB held by the script so that no ring poll
       delays the write
     - The quantum, counted and start checks. The case must reach its
       admission: the baseline dispatches the tile in its turn's first
       counted cycle, and the faulted run in the turn that starts in the same
       cycle, 96 to 100 counted cycles later (the phase of ``pclk`` against
       ``clk`` moves the write by up to four cycles), with the tile still
       fitting (``e + 2 <= T``). Records of every head exact in both runs
     - Design review V11, late first tile of a weight-2 turn
   * - ``top_turn_first_tile_4097``
     - As ``top_turn_first_tile_100``, with the tile admitted 4,093 to 4,097
       counted cycles into the turn, next to 4,098, the latest admission at
       which it still fits
     - As ``top_turn_first_tile_100``
     - Design review V11
   * - ``top_turn_short_tiles``
     - Head 1 at Doppler weight 1 with 12 RX and 32 chirps, two tiles of
       ``F = 3,072`` (charge 3,074) per frame, 40,000 cycles between frames.
       The baseline refills its job bucket at 65,535 bytes per 16 cycles, so
       a turn takes a second tile. The faulted run makes the bucket one tile
       deep (73,728 bytes) and refills it at 39 bytes per 16 cycles, about
       30,250 cycles a tile, a little longer than a Doppler round
     - The quantum, counted and start checks. The case must reach the
       difference: some turn of head 1 takes two tiles in the baseline and
       none does in the faulted run
     - Design review V12, tiles that do not fill ``TILE_SIZE``
   * - ``top_turn_join_debt``
     - Two heads of the four-head scene. Head 1 at weight 1 with four tiles
       of ``F = 2,304`` per frame (128 x 32 x 9) is enabled alone in cycle
       26,000 and runs two frames. Its job bucket pays for one tile and its
       cells and does not refill. Head 0 is enabled in cycle 70,600, inside
       the lone turn that takes head 1's first tile, and streams three
       frames. The faulted run disables head 1's bucket before the frame is
       written, so the lone turn takes a second tile and overdraws by 510.
       The baseline disables it in cycle 73,000, inside head 0's first turn
     - The quantum, counted and start checks. The case must reach its join:
       in the faulted run the lone turn takes two tiles and in the baseline
       one, and head 0's first turn is the next member turn after it. In both
       runs head 1's next turn dispatches in its first counted cycle with its
       budget equal to its timer, so no debt reached the shared round
     - Design review V13, a lone member's debt at a join

SECDED
~~~~~~

The tests below inject errors through ``ECC_INJECT`` while frames run and
check the ECC registers, the head states and the records against the
specification's SECDED section and error table. A write-side injection is
written once the head's ``FRAMES_STARTED`` shows the frame under way, so the
flipped word is written inside that frame. A write-side flip counts once per
copy of the RAM and per read of the word, and a read-side flip once per copy
that fires, so a single-bit test requires only that the corrected count
advances by at least one and that the uncorrectable count does not move. A
read-side flip of a group with one copy counts exactly once, and the framing
test requires that. The word address in ``ECC_FIRST`` is not predicted. For
a shared group the head field is not checked, and the injection carries the
number of the head whose frame it is timed on. After each frame the flows
write ``ECC_INJECT`` with no flip bit, so a copy that the frame did not
reach cannot fire in the next one.

Every test sets ``SAFETY_IRQ_ENABLE`` to all bits and reads the ECC
registers after each frame's summary. A single-bit injection must leave
every record equal to the model's, set ``ECC_STATUS`` bits 0 and 3 and
``SAFETY_STATUS`` bit 13 alone, raise ``irq_safety`` until the bit is
cleared, and leave the head in RUN with no fatal bit. A two-bit injection
of check bits leaves the data as written, so the records of every head that
keeps running must still equal the model's.

The two-bit tests into a head RAM run the four-head scene of the use case 3
tests with head 1 faulted and follow the same comparison with a baseline run
(records bit-identical, latency per frame within +5 %). The baseline writes
``ECC_INJECT`` at the same point with neither flip bit set, which disarms
nothing because nothing is armed, so the two scripts differ only in that
bit, and the baseline must end with every ECC register and
``SAFETY_STATUS`` at zero.

Every RAM group is injected by a top-level test: groups 0, 2, 3, 4, 9, 12,
15 and 16 on the write side, and the others, including the tables that are
written once, on the read side.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``top_ecc_single``
     - Head 2 alone (64 x 32 x 4, 2 TX), four frames sent one at a time.
       One flipped bit in each frame: the chirp buffers (group 2), then the
       shared beat buffer (16) without arming the capture again, then, with
       the capture armed through ``ECC_STATUS`` bit 3 before each, the
       shared segment queue (3) and the record staging (15)
     - Records exact. The corrected count advances in every frame and the
       uncorrectable count stays at zero. ``ECC_FIRST`` gives group 2 with
       head 2, holds that value unchanged through the second frame, reads
       zero after each re-arm, then gives group 3 with the shared bit and
       group 15 with head 2, never the uncorrectable bit
     - SECDED single error in head and shared RAMs, capture and re-arm
   * - ``top_ecc_single_more``
     - As ``top_ecc_single``, re-arming before every frame, into the ingest
       buffer (0), the Doppler tile buffers (4), the detection line buffers
       (9) and the angle gather buffers (12)
     - As ``top_ecc_single``
     - The same for four more groups
   * - ``top_ecc_single_read``
     - As ``top_ecc_single_more``, ten frames, each with one bit flipped on
       the next read (``ECC_INJECT`` bit 14) of the ingest window table (1),
       the Doppler transpose buffer (5), column accumulators (6), window
       table (7), band-power rings (8), the detection training sums (10),
       cell queue (11), the angle tables (13), angle grid (14) and the FFT
       delay lines (17)
     - As ``top_ecc_single``
     - SECDED single error on the read side, tables written once
   * - ``top_ecc_double_framing``
     - Head 2 alone, four frames. Before the first, two data bits flipped
       on the next read (``ECC_INJECT`` bits 13 to 15) of the shared segment
       queue (3), and before the third of the beat buffer (16). The second and fourth frames have no injection. The AXI
       protocol and cube checkers run throughout
     - ``ECC_FIRST`` the group with the uncorrectable and shared bits, the
       uncorrectable count advanced by exactly one in the injected frame and
       not at all in the clean one, ``SAFETY_STATUS`` bit 12 alone, head in
       RUN with no error, no AXI or cube checker error. Every frame ends with
       its summary, the injected frame of group 16 differs from the model in
       its first entry alone when that entry starts at an even ring index and
       in none otherwise, and every clean frame is exact
     - SECDED, double error in the data bits of a write-data queue, AXI
       framing kept
   * - ``top_ecc_double_chirp``
     - Two flipped check bits in head 1's chirp buffers (group 2) during
       its first of 3 frames, while heads 0, 2 and 3 send 3 frames each
     - Head 1 HALTED with both slots FREE and no open transaction,
       ``STATUS`` fatal, drain done and bit 14, ``SAFETY_STATUS`` bit 1
       alone, ``ECC_STATUS`` bits 1 and 3, ``ECC_FIRST`` group 2, head 1,
       uncorrectable, not shared, no corrected error and at least one
       uncorrectable one, ``irq_head[1]`` and ``irq_safety`` high, no drop
       count other than cause 6. The aborted frame writes no summary and at
       most a prefix of its records. The other heads clean as in the use
       case 3 tests, with ``STATUS`` bit 14 clear, and compared with the
       baseline
     - Use case 3 and SECDED, uncorrectable error in a head RAM
   * - ``top_ecc_double_stage``
     - As ``top_ecc_double_chirp``, into head 1's record staging (group 15)
     - As ``top_ecc_double_chirp``
     - The same for a RAM kept by address
   * - ``top_ecc_double_ingest``
     - As ``top_ecc_double_chirp``, into head 1's ingest buffer (group 0)
     - As ``top_ecc_double_chirp``
     - The same for the ingest buffer
   * - ``top_ecc_double_shared``
     - The four heads of the use case 3 scene send one frame each, twice.
       Two flipped check bits in the shared segment queue (group 3) during
       the first frames and in the shared beat buffer (16) during the
       second, the capture armed again in between
     - After each frame ``SAFETY_STATUS`` bit 12 alone, ``ECC_STATUS`` bits
       2 and 3, ``ECC_FIRST`` the group with the uncorrectable and shared
       bits, the uncorrectable count advanced and no corrected error,
       ``irq_safety`` high until bit 12 is cleared. Every head in RUN with no
       fatal bit, drop or drain and its interrupt low, every frame done and
       every record exact
     - SECDED, uncorrectable error in shared state
   * - ``top_ecc_double_shared_more``
     - As ``top_ecc_double_shared``, into the Doppler tile buffers (4) and
       the angle gather buffers (12)
     - As ``top_ecc_double_shared``
     - The same for two more shared groups
   * - ``top_gather_abort_ecc``
     - Head 1 at 16 RX and 12 TX (192 channels, two bursts per cell) sends
       one frame with twelve cells in its first tile. Once the head's 96th
       Doppler write response has arrived, which ends the write-back of
       tile 0, DECERR is placed over that tile of cube buffer 0, so the
       head's first gather read after reset fails. Reads return after
       exactly 16 cycles, a latency at which the abort lands while the third
       item holds a gather slot that no beat has written, before its first
       burst. Heads 0, 2 and 3 start two frames each when the error is
       placed. Only ``SAFETY_STATUS`` bits 12 and 13 drive ``irq_safety``
     - No bound assertion fails, ``a_report_written`` of the RAM tap checker
       among them. ``ECC_STATUS``, ``ECC_FIRST`` and ``ECC_COUNT`` read zero
       after the halt and at the end, ``SAFETY_STATUS`` holds bit 1 alone and
       ``irq_safety`` is low. Head 1 HALTED with both slots FREE and no open
       transaction, ``STATUS`` fatal and drain done without bits 0, 11, 14
       and 15, ``FRAMES_DONE`` zero, no drop count, ``irq_head[1]`` high. The
       aborted frame writes no summary and at most a prefix of its records.
       The other heads clean as in the use case 3 tests and their records
       equal the model's. The AXI trace and read log must show that the first
       96 Doppler writes carry tile 0's 1,536 beats, that the error is in
       place before the first gather read, which lies in it, and that no
       Doppler read of head 1 reaches it afterwards
     - SECDED, reads of unwritten gather words after a head abort

Coverage
--------

``make test`` builds every testbench with Verilator's line and branch coverage
(``--coverage-line``) and with the cover properties of the bound checkers
(``--coverage-user``). Every simulation writes its own data file into
``build/coverage/data``. ``make coverage`` merges these files with
``verilator_coverage`` and reports the lines and branches of every file under
``rtl/`` in ``build/coverage/report.txt``, with annotated sources in
``build/coverage/annotated``. A line or branch counts as hit when any
instance of its module hits it in any unit or top-level test. When the
sources have changed since the last ``make test``, ``make coverage`` runs the
tests first.

``make coverage`` fails when the whole RTL is below 90% of its lines or of
its branches, when an RTL file or a test has no data, or when a cover point
of the table below is not hit. Every excluded line or branch is listed with
its reason in ``dv/coverage/exclusions.txt``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Checker
     - Event
   * - ``c_detect_range_bin0``
     - ``sfr_detect_cfar_checker``
     - A detection at range bin 0
   * - ``c_detect_doppler_bin0``
     - ``sfr_detect_cfar_checker``
     - A detection at ``d' = 0``, where the Doppler training window wraps
   * - ``c_excess_saturated``
     - ``sfr_detect_push_checker``
     - A head's excess count held at 8,191
   * - ``c_carry_into_next_chirp``
     - ``sfr_ingest_accum_checker``
     - A zeroed interference span that runs on into the next channel-chirp
   * - ``c_abort_doppler_busy``
     - ``sfr_sched_checker``
     - A head aborted while a Doppler tile of that head is in flight
   * - ``c_last_stage_sat``
     - ``sfr_fft_checker``
     - Saturation in the last stage of an FFT job
   * - ``c_refused_halted``
     - ``sfr_ctrl_head_checker``
     - A failing commit refused while the head is HALTED
   * - ``c_refused_after_drain``
     - ``sfr_ctrl_head_checker``
     - A failing commit refused in the first cycle after a drain
   * - ``c_enable_meets_refusal``
     - ``sfr_ctrl_head_checker``
     - A write of ``HEAD_ENABLE`` that starts an IDLE head in the cycle in
       which the head refuses its commit
   * - ``c_enable_takes_set``
     - ``sfr_ctrl_head_checker``
     - A write of ``HEAD_ENABLE`` that starts a head without an active set
       and takes its pending set
   * - ``c_cut_before_burst``
     - ``sfr_angle_gather_checker``
     - A gather item cut by an epoch change before the fabric has taken any
       of its bursts
   * - ``c_cut_after_burst``
     - ``sfr_angle_gather_checker``
     - A gather item cut by an epoch change after the fabric has taken some
       but not all of its bursts
   * - ``c_start_without_slot``
     - ``sfr_sched_checker``
     - A frame that starts while neither cube buffer of its head is free
   * - ``c_two_contexts_waiting``
     - ``sfr_doppler_fence_checker``
     - Two finished tiles of one head in its fence queue, the front one still
       waiting for its responses. A head's write responses return in order
       and at most 4 of its shared writes are outstanding, so the later
       tile's last burst can be taken before the earlier tile's last
       response only when the later tile has about 4 bursts or fewer. That
       takes frames of one small tile each (for example ``N = 64``,
       ``N_c = 32``, 1 RX and 1 TX in 16 bands, one burst per tile) written
       back while the previous frame's response is still delayed
   * - ``c_pipe_switch``
     - ``sfr_top_range_checker``
     - A head's channel-chirp entering the other range pipeline while its
       previous output is still inside
   * - ``c_three_chirps``
     - ``sfr_cube_head_checker``
     - Three chirp buffer slots of a head used or reserved at once
   * - ``c_retire``
     - ``sfr_cube_writer_checker``
     - A queued burst of a stale slot retired without being issued
   * - ``c_written``
     - ``sfr_cube_writer_checker``
     - A cube buffer fully written
   * - ``c_full``
     - ``sfr_doppler_beatq_checker``
     - The Doppler write-back beat queue full
   * - ``c_vc_eight_lanes``
     - ``sfr_doppler_checker``
     - All eight VC read lanes in one cycle
   * - ``c_other_behind_data``
     - ``sfr_fabric_wr_arb_checker``
     - Another client granted while the cube writer waits with granted data
       only
   * - ``c_input_done``
     - ``sfr_ingest_checker``
     - The end of a head's input of a channel-chirp
   * - ``c_aw_checked``
     - ``sfr_top_window_checker``
     - A write burst checked against its head's window
   * - ``c_ar_checked``
     - ``sfr_top_window_checker``
     - A read burst checked against its head's window

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses under ``formal/``. Each
harness instantiates the RTL as it is, starts in reset and then lets the reset
and every input run free, except for the assumptions listed below. Every
property is one expression over registered state, and where a property is
about time, a counter in the harness turns it into a safety property. The same
properties are concurrent assertions in the unit's bound checker, which runs
in every Verilator test that builds the unit. A proof passes only when
SymbiYosys reports PASS, so a counterexample, an undecided induction, a
missing tool or a crashed run fails the target, and each proof prints whether
it is unbounded or the depth it reached.

.. list-table::
   :header-rows: 1

   * - Proof
     - Design and size
     - Properties
     - Result
   * - ``heads3``, ``heads2``, ``heads3_shared``, ``heads2_shared``
     - ``sfr_sched_dwrr`` with three and with two heads, in the angle variant
       and, in the ``_shared`` tasks, the Doppler variant that charges
       ``e + 2`` in a shared round, base 4, weights 0 to
       3 (quanta of 4 to 12 cycles), job estimates of 0 to 7 cycles. Debts,
       timers and budgets keep their full width. Hold reports of any value
       and head, any membership, job readiness and weight changes. A head is
       in RUN only while it is a member, and the engine is never without
       ready for more than ``U = 3`` cycles in a row
     - ``a_wait_bound``: while a member waits, the counted cycles since its
       last turn ended (a skipped turn or a passed head counts as one) never
       exceed ``W_h``, the sum of the other heads' largest quanta so far.
       ``a_wait_clock``: the wall-clock cycles never exceed
       ``W_h + (number of heads - 1) x U``. ``a_first_dispatch``: in a turn
       loaded with two cycles or more, a head in RUN with a job ready in
       every cycle of the turn dispatches in the turn's first counted cycle.
       ``a_dispatch_bound`` and ``a_dispatch_clock``: that dispatch comes
       within ``W_h + 1`` counted and ``W_h + (number of heads) x U + 1``
       wall-clock cycles of the head's previous turn end. ``a_charge``: a
       dispatch takes its variant's charge from the budget.
       ``a_budget_below``: the budget never exceeds the timer
     - Unbounded, by k-induction of depth 4 with helper invariants on the
       turn's timer, budget and output register
   * - ``cover``
     - ``sfr_sched_dwrr``, three heads, as above
     - Each head's turn starts at exactly ``W_h`` counted and exactly
       ``W_h + 2 x U`` wall-clock cycles, and dispatches at exactly
       ``W_h + 3 x U + 1`` wall-clock cycles, with every quantum loaded
     - Every cover reached within 30 cycles
   * - ``port``
     - ``sfr_fabric_port``, two heads, windows held
     - A request that the port lets pass lies inside its head's window
     - Unbounded, by k-induction of depth 8
   * - ``fabric``
     - ``sfr_fabric``, four heads, windows held, every AXI response and
       client input free
     - No burst on the AXI port leaves the window of the head in its ID
       (``a_ar_inside_window``, ``a_aw_inside_window``)
     - Unbounded, by k-induction of depth 2 with helper invariants on the
       ports' stages and the address skid buffers
   * - ``wr_arb``
     - ``sfr_fabric_wr_arb`` alone
     - While the cube writer waits, every other client's write grant is
       covered by the cube writer's granted beats
     - Unbounded, by k-induction of depth 4
   * - ``bridge``
     - ``sfr_apb_bridge`` with its synchronizers and ``INIT_CYCLES`` 8, on
       two free clocks and two free resets, an APB host and a register side
       that answers in three ``clk`` cycles (see `APB bridge proof`_)
     - Every core request belongs to exactly one APB access and carries its
       payload. PREADY comes only in an access phase, an OKAY answer only
       with the core's answer to the same access, and PSLVERR for an access
       held in core reset, within the specification's six wait states.
       Every access with both resets high completes within 27 ``pclk``
       cycles
     - Unbounded, by IC3 (``abc pdr``), not by k-induction

The round robin's properties are asserted in ``sfr_sched_dwrr_checker`` with
the same counters, so they run in ``unit_sched`` and in every top-level test.
In simulation nothing bounds the time without engine ready, so the checker
takes the longest wait for the engine at a turn start seen so far in the run
in place of ``U``. It asserts ``a_wait_clock`` at each turn start and
``a_dispatch_clock`` at the dispatch.

The turns that a head skips while it owes a quantum or more, and a turn
loaded with one cycle, each add a round before the dispatch. They are outside
the proved dispatch bound, which holds for a turn loaded with two cycles or
more. ``U`` is an assumption of the proof, because the specification does not
bound the memory time in it. The sizes above are the only bound on the
proofs: more heads, wider estimates and larger quanta are not covered by
them.

APB bridge proof
~~~~~~~~~~~~~~~~

The ``bridge`` task of ``formal/apb/apb.sby``, run by ``make formal-bridge``
and not by ``make formal`` for its CPU time, proves the bridge at its ports
with ``multiclock on``. Every flip-flop steps on the global clock, and
``pclk``, ``clk``, ``presetn`` and ``rst_n`` are free inputs, so each clock
can rise at any step and each reset can fall or rise at any step, with no
phase relation between them. The reset synchronizer and the bridge's own
synchronizers make the releases synchronous. The model has no metastability:
a flip-flop takes the value its input had before the edge, also when both
clocks rise at the same step, and a reset released at an edge holds its
flip-flop through that edge.

.. list-table:: Assumptions of the bridge proof
   :header-rows: 1

   * - Assumption
     - Reason
   * - Both resets are low at the first step
     - Power-on
   * - Each reset, once low, stays low for at least four rising edges of
       ``pclk`` and four of ``clk``
     - Microarchitecture, APB bridge
   * - Every ``pclk`` cycle holds at least one rising edge of ``clk``
     - The interface gives 425 MHz for ``clk`` and at most 100 MHz for
       ``pclk``. Without it the proof fails (``free_clocks`` below)
   * - The host drives a setup phase and then an access phase until PREADY,
       holds its payload throughout, and is reset by ``presetn``
     - APB4. A host leaving reset can start a setup phase at the first
       ``pclk`` edge after the release, which the bridge cannot tell from a
       setup phase in the release cycle, because its APB side ignores the
       bus until its reset synchronizer has released it
   * - The register side raises its answer two cycles after the request, so
       that the bridge takes it on the third ``clk`` edge, with free read data
       and error, and is reset by ``rst_n``
     - The register file's response timing. A longer answer fails
       (``slow_register`` below)

The harness keeps a ledger of the open access and of the access that the last
APB reset discarded. A core request belongs to the open access if that access
has had no request yet, or to the discarded access within the first two
``clk`` edges after ``presetn`` fell, when its toggle was already in the core's
synchronizer. Any other request is an invented or repeated access.

.. list-table:: Properties of the bridge proof
   :header-rows: 1

   * - Property
     - Rule
   * - ``a_request_known``
     - Every core request belongs to exactly one APB access, as above
   * - ``a_request_payload``, ``a_request_late_payload``
     - The request's write bit, address, data and strobes equal those of
       its access
   * - ``a_request_idle``
     - No request while the register side is still answering the previous
       one
   * - ``a_ready_in_access``
     - PREADY is high only in an access phase (PSEL and PENABLE high) of an
       open access
   * - ``a_okay_from_core``
     - PREADY with PSLVERR low only after the core request of the same access
       and the register side's answer to it without error, and on a read
       with PRDATA equal to the answer's data
   * - ``a_error_from_core``
     - An answer with error ends the access with PSLVERR
   * - ``a_error_in_core_reset``
     - An access whose setup phase is in a core reset and that ends before
       ``rst_n`` rises ends with PSLVERR
   * - ``a_refusal_bound``
     - Such an access that starts after ``rst_n`` has been low and ``presetn``
       high for three ``pclk`` edges gets PREADY in the eighth ``pclk`` cycle
       from PSEL at the latest (six wait states)
   * - ``a_access_bound``
     - An access with both resets high from its setup phase to its end
       completes within 27 ``pclk`` cycles, a figure of this proof
       because the specification gives none. It includes the wait for a core
       reset or an APB reset that ended just before the setup phase. A bound
       of 24 has a counterexample, in which the access waits for the core
       side to leave its reset and report itself ready

Two more tasks of the same harness fail and are run by no make target,
because the formal targets have no list of known failures (see the known
issues of the README). ``free_clocks`` drops the clock assumption. Its counterexample
discards an access by an APB reset while the request toggle is in the core's
synchronizer. The core sees the toggle while it sees the APB side in reset
and follows it, so the acknowledge toggle pulses for one ``clk`` cycle. With
``pclk`` faster than ``clk`` the pulse is still there after the APB side has
left reset, ``u_ack_to_apb`` takes it just after the next access has been
issued, and ``APB_WAIT`` answers that access OKAY with the old response,
although the core never received it. ``slow_register`` lets the register side
answer after three or more ``clk`` cycles. The core captures the discarded
access just before it sees the APB reset and is still busy when the next
access arrives. ``CORE_BUSY`` then loads the acknowledge toggle from the new
request toggle, so the next access is answered OKAY with the old response and
never reaches the registers.

The proof can fail. On a copy of the bridge whose payload registers are
reset with its APB side, ``bridge`` ends with a counterexample of
``a_request_late_payload``, in which the core takes a discarded access whose
payload the APB reset has cleared.

The bridge checker ``sfr_apb_bridge_checker`` holds the PREADY, request and
PSLVERR rules of this proof as concurrent assertions in simulation, but not
the payload rule, the ledger's exact attribution or the access bound.

Mutants
-------

``make mutants`` runs ``dv/mutants/run.py`` on the mutant table
``dv/mutants/mutants.tsv``. Each row is one fault on one RTL line. It gives
the row's kind (control or datapath), the file and line, the old and the new
text, the test that must catch the fault and the line's own text. The runner
copies the tracked files into ``build/mutants/<id>``, replaces the first
occurrence of the old text in the code of that line, and runs the row's test
on the copy with ``dv/run_tests.py --coverage-build --only <test>``. The
product itself is never changed.

Drawing rows
~~~~~~~~~~~~

``dv/mutants/draw.py`` takes as candidates the lines under ``rtl/`` that hold
one of its operators. Comments, declarations, lines that name a reset and
files marked as generated are left out. A line that holds a comparison, a
logical operator, an ``if`` or a one-bit constant is a control line, and any
other line is a datapath line. The lines of each kind are drawn with ``shuf``
from a seeded random source. A line's fault is the first operator of this
list, in order, that its code holds. The arithmetic and bitwise operators
match only with a space on each side:

.. list-table::
   :header-rows: 1

   * - Old
     - New
   * - ``==``
     - ``!=``
   * - ``!=``
     - ``==``
   * - ``&&``
     - ``||``
   * - ``||``
     - ``&&``
   * - ``>=``
     - ``>``
   * - ``+``
     - ``-``
   * - ``-``
     - ``+``
   * - ``1'b1``
     - ``1'b0``
   * - ``1'b0``
     - ``1'b1``
   * - ``&``
     - ``|``
   * - ``|``
     - ``&``
   * - ``!``
     - (removed)

``draw.py --add --control C --datapath D --seed S`` appends C control and D
datapath rows, numbered on from the highest id, from the candidate lines that
the table does not hold yet. Rows M39 to M41 were drawn with seed 20261221.
The table follows these rules:

* The table is committed before any run of a new row.
* A row leaves the table only when its mutant does not build or its line is
  gone, and never because of its result.
* Later draws only add rows. They keep half of the rows control rows,
  counting the kind of every row that left.
* After ``make format``, ``run.py --follow`` moves every row to its
  reformatted line, or lists the rows that cannot follow.

A row's test is the cheapest test that the specification says must catch a
fault of that line, and a unit test where the unit has one. ``draw.py``
proposes the test of the line's unit (``unit_fft`` for ``rtl/fft`` and
``rtl/range``, ``unit_sched``, ``unit_fabric``, ``unit_angle``,
``unit_ingest``, ``unit_detect``, ``unit_output``) and
``top_smallest_sizes`` for the other units. You must check the proposal against what that test checks before the
row is committed.

Outcomes
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Outcome
     - When
     - ``make mutants``
   * - killed
     - The row's test fails
     - Passes
   * - proved equivalent
     - The row is listed in ``dv/mutants/equivalent.txt`` with its reason,
       its test does not kill it, and eqy proves the mutated module equal to
       the original
     - Passes
   * - waived
     - The test column reads ``waived:`` and a reason. At most two rows may
       be waived
     - Passes, unless the table holds more than two waived rows
   * - known survivor
     - The row survives and is listed in ``dv/mutants/known_survivors.txt``
       with its reason
     - Passes, and the row is printed as failed
   * - survived
     - The row's test passes
     - Fails
   * - not run
     - The line is gone, the mutant does not build, its testbench does not
       build, or its test hits the wall-clock limit
     - Fails

A survivor gets a new or stronger test that checks what the specification
requires of its line, or an equivalence proof. A mutant that does not build
is no kill. Before its unit testbench builds it, a unit mutant is linted by
Verilator as its own module, or in the whole design when its module needs its
parent's parameters.

Run ``make mutants`` after ``make test``. A top-level mutant's test runs on
make test's full build without coverage (``tb_plain``), and ccache supplies
every compiled object that the mutant leaves unchanged. Each test stops at its
first counted error, because the runner sets ``SFR_STOP_AT_FIRST_ERROR``.

The full build without coverage is built with ``-fno-localize``, so Verilator
keeps every variable as a member of the model class. Without the flag, a
mutant that moves the split points of a large generated function turns some
locals into members. That changes the class header that every generated file
includes, and the mutant's build recompiles the whole testbench (M07 did). With
the flag, such a mutant recompiles only the generated files that hold the
pieces of the function that it shifts.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

The runner proves a row of ``dv/mutants/equivalent.txt`` with eqy in the
row's copy folder, where it writes ``equivalence.eqy`` and keeps eqy's work
folder ``equivalence`` and its output ``equivalence.log``. The gold design is
the checked-out RTL and the gate design is the mutated copy. Both are read
from the file list of ``rtl/sfr_top.f`` with ``read_slang`` at the mutated
module as top, then ``prep`` and ``memory_map`` are run, so every memory word
becomes a register that eqy can match by name. eqy matches every net of the
same name in the two designs, and a ``join *`` collect rule keeps all bits of
a net in one partition. Each partition is tried with the strategies below, in
order, and the second runs only on a partition that the first leaves
undecided:

.. list-table::
   :header-rows: 1

   * - Strategy
     - Type
     - Depth
     - Time-out
   * - ``sat``
     - ``use sat`` (SAT temporal induction)
     - 10
     - 600 s
   * - ``sby``
     - ``use sby`` (SymbiYosys prove mode, ``smtbmc bitwuzla``)
     - 10
     - 1,200 s

A row counts as proved only when eqy exits with code 0, its work folder holds
a ``PASS`` status file and no other status file, and the last strategy of
every partition reads ``PASS``. A run that makes no partition is refused, and
so is a copy whose mutated file equals the original (a row whose line is
gone), because it would prove itself. A failed, undecided, timed-out or
crashed proof leaves the row with the outcome of its test, and the reason is
printed with the path of ``equivalence.log``. The whole eqy run is stopped
after 3,600 s of wall-clock time. The CPU time of the proof is added to the
row's CPU time.

Gate-level checks
-----------------

``make gate`` and ``make gate-reset`` check the netlists of the reduced build
(``NUM_HEADS=2``, ``RANGE_FFT_SIZE=256``) that ``syn/run_synth.py`` writes
under ``build/synth/reduced``. A unit without a netlist there is synthesized
first, and a netlist whose RTL differs from the checked-out commit is refused.
The ASAP7 cell models of the platform are read where they lie, and the RAM
macros of synthesis run on ``dv/gate/sfr_gate_ram.v``. That model returns the
old word on a read of the address being written, as the RTL array does, and
turns an unknown enable or address into unknown words. Neither target is in
CI.

``make gate`` builds the top-level testbench with the netlists of the units
named in ``GATE_UNITS`` in place of their RTL and runs ``top_reduced_build`` on
it. The test's own checks are the pass condition: records and summaries
against the model, the memory's checks and every bound checker that can still
bind. Each netlist sits in a module with the unit's name and RTL header, which
stops at time zero when a port's width differs from the netlist's. A checker
that reads a replaced unit's internals cannot bind to a netlist, so it is left
out, and the script prints each one with the signals it reads. Checkers bound
to modules inside a netlist, and the RAM checkers of its RAMs, are left
without an instance, and the script prints those too. ``--lint`` elaborates
the same testbench without building it.

``make gate-reset`` simulates each netlist of ``GATE_RESET_UNITS`` alone in
Icarus Verilog. Every flop starts at X through the cell models' primitives,
and every RAM word and read register of the macro model starts at X. The
inputs are held at 0, each reset is held for 16 cycles of its own clock and
released on it, and each output named as a valid or a ready, ``pready``,
``pslverr`` and the interrupts must be 0 or 1 in each of the 64 core clock
cycles after the release. Outputs that still hold X at the end are printed
without failing. Before each netlist a copy is run in which the first of
these outputs is XORed with a register that is never reset, and that copy
must fail and name that output, or the target fails. ``--whole`` adds the
whole reduced netlist, the top's own netlist linked with all ten units.

Not covered yet
---------------

No test runs a head whose memory responses are each slower than normal but
within ``RESP_LIMIT``. The specification states that such a head is not
contained, and bounds only what it costs per tile and per burst (see
"Response limit" in the interface specification). No test delays the write
responses of a head's point output, or lets a late response never arrive.

No test flips the strobe bits of the cube writer's segment queue. The
detection testbench dispatches tiles of different heads back to back, and
tiles of one head at least three cycles apart, because the head's room flag
shows a dispatch two cycles late. Both are listed in the README's known
issues.
