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
  Doppler window and FFT, band powers, shift search, NCI, VC extraction, CA-CFAR
  with the range edge rule and the circular Doppler window, point limit, SNR
  code, calibration, grid placement, azimuth and elevation FFTs, peaks and
  parabolic interpolation. ``float_frame`` and ``float_angle`` are its
  floating-point twin.
* ``records.py`` packs and decodes the 128-bit records.
* ``scene.py`` synthesizes point targets in Python, for the model's own tests.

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
  is logged.
* An AXI memory (``sfr_tb_axi_mem``), sparse by 32-byte beat, with random
  ready on AW, W and AR, random response latency, write responses and read
  data reordered and interleaved across IDs (in order within an ID), and
  SLVERR or DECERR by address range. It checks the two-phase cube invariant of
  "Memory layout" per 4-byte sample, telling the phases apart by the client in
  the AXI ID. A range sample may be written once and read by the Doppler engine
  only after its write response. A VC sample may be written once, only over
  range data that the Doppler engine has read, and gathered by the angle engine
  only after its write response. It also checks WLAST against the burst length
  and that no write strobe covers part of a sample. The memory is reset with
  the core, as the specification requires of the interconnect.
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

``make test`` runs ``dv/run_tests.py``. It builds the testbench into
``build/tb/obj`` and runs the tests below, two at a time. It prints one line
per test and a last line ``N passed, N failed``, and it exits non-zero when a
test fails that is not listed in ``dv/tests/known_failures.txt``.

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
       parabola, record packing
     - Model correctness
   * - ``top_smallest_sizes``
     - Two heads at once at N = 64 and N_c = 32, one with 1 RX and B = 8, one
       with 4 RX and range-only CFAR, 2 frames each
     - Records and summaries exact, no drop
     - R3 (``R_t`` capped at ``N``), multi-head operation
   * - ``top_full_rate_n64``
     - One head at N = 64 with 16 RX at 40 Msps, 4 frames back to back
     - Records exact, ``DROP_COUNT`` zero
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

Every top-level test runs with random memory latency, backpressure on every
request channel, reordering across IDs and the cube invariant checker.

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
       ``STATE`` show the commit pending until the frame start and clear after
       it, when writes are taken again. Frame 0 matches set A and frames 1 and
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
   * - ``top_slow_memory``
     - N = 64, 16 RX, two tiles per frame, with the Doppler engine's write
       responses delayed by 1,500 more cycles, so responses of two tiles of
       one head are outstanding together
     - Every record matches the model, the two-phase cube check holds
       (gathers only after the right tile's write-back responses)
     - Per-tile fences under overlapping write-backs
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

Not covered yet
---------------

These are not written yet and are listed in the README's known issues:
use case 2 (four heads, latency and shares), the use case 3 latency limit
of 5 % as a pass condition, use case 3 with more than two heads, with DECERR
and with a firewall violation, use case 5 (interference), the cube writer's
share of write beats at peak input (R8), and the use case 2 latency
measurement (R10, R11).
