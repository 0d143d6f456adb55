Every beat of a running head is checked against the position it should hold
in the open frame. The position is counted from the frame start beat as
chirp ``c``, receive channel ``rx`` and beat ``t`` of the channel-chirp, with
the frame's own ``N``, ``N_c`` and ``N_rx``. Once a frame has been dropped, you
get no further events for it, and beats are discarded until the next frame
start.

Stream ready
~~~~~~~~~~~~

TREADY of every head is high in every cycle after the core leaves reset,
whether the head is enabled or not. Beats of a head that is not in RUN are
taken and discarded. They are not counted and raise no event. Beats of a
running head that arrive while no frame is open and that carry no frame start
are discarded in the same way.

Frame start
~~~~~~~~~~~

A beat with TUSER bit 0 starts a frame. If the head has a free frame slot, the
frame is accepted and counted in ``FRAMES_STARTED``, and its settings and
table banks are those of the committed set at that beat (see `Configuration
sets`_). If no slot is free, the frame is dropped whole with cause 6 (no free
slot) and all its beats are discarded. A frame start that arrives while a
frame is open drops the open frame with cause 0 (marker) and then starts the
new frame, which gets its slot decision one cycle later. If that decision is
still open when the next beat is another frame start, the first of the two
frame starts takes no slot and is counted as a marker drop.

The frame start beat is itself checked as the first beat of the frame. A frame
whose first beat fails a check takes its slot and is dropped at once with the
cause of that check.

Checks
~~~~~~

The expected markers at position ``(c, rx, t)`` are:

.. list-table::
   :header-rows: 1

   * - Marker
     - Expected exactly when
   * - Chirp start (TUSER bit 1)
     - ``rx = 0`` and ``t = 0``
   * - TLAST
     - ``rx = N_rx - 1`` and ``t = N/4 - 1``
   * - Frame end (TUSER bit 2)
     - TLAST is expected and ``c = N_c - 1``

The first check that fails on a beat gives the frame's drop cause. Each
dropped frame is counted once, under the first cause found, in the
``DROP_COUNT`` register of that cause.

.. list-table::
   :header-rows: 1

   * - Order
     - Check on one beat
     - Cause
   * - 1
     - TUSER bit 3 (link error) is set
     - 3 link error
   * - 2
     - TLAST differs from the expected value (a channel-chirp length other
       than ``N/4`` beats, or a chirp other than ``N_rx`` channel-chirps)
     - 1 chirp length
   * - 3
     - Chirp start differs from the expected value, or frame end on a beat
       without TLAST
     - 0 marker
   * - 4
     - Frame end differs from the expected value (early end, or no end on
       the last beat of chirp ``N_c - 1``)
     - 2 chirp count
   * - 5
     - The channel-chirp buffer is full (see below)
     - 5 buffer overflow

A frame is also dropped with cause 4 (stall timeout) when more than
``stall_timeout x 16`` consecutive cycles pass without a beat while it is
open. The timer starts again at every beat, and a frame is open from its
accepted frame start to its frame end beat. A correct frame end beat closes
the frame and counts nothing.

A dropped frame loses its slot (the slot is aborted and its epoch advances).
Complete channel-chirps of the frame that are still buffered are discarded,
except one already offered for dispatch, which is described under
"Ordering" below. Channel-chirps of the frame that have already entered a range
pipeline are finished and then discarded by their stale epoch.

A head soft reset, a fatal error or a disable purges the head. The open frame
is closed without an event. Buffered channel-chirps are discarded, and a
channel-chirp already on its way to a range pipeline is sent whole, as
described under "Ordering" below.

Channel-chirp buffer
~~~~~~~~~~~~~~~~~~~~

Each head buffers 4,096 samples (1,024 beats) as a ring of channel-chirps. A
channel-chirp occupies ``N/4`` beats from its first beat until its last beat
has been read out towards the range pipeline. A beat of an open frame that
finds all 1,024 beats occupied drops the frame with cause 5. Because the range
pipelines and the cube writer are shared, a head whose chirps arrive much
faster than the specification's 40 Msps per receive channel can overflow even
when the other heads are idle.

For each channel-chirp ingest computes the DC estimate of "DC removal", the
mean magnitude that becomes its channel's interference level, and the spans
of "Interference zeroing". The DC estimate and the spans are applied when the
channel-chirp is read out towards the range pipeline.

Range window table
~~~~~~~~~~~~~~~~~~

Each head has a range window table of two banks of ``RANGE_FFT_SIZE``
entries (1,024 in the full build), written by sample index through
``TBL_SEL`` and ``TBL_DATA``. A write to one bank never changes the other. A
channel-chirp reads the bank named in its frame's snapshot. Entries at and
above ``N`` are not read.

Range data in the cube
~~~~~~~~~~~~~~~~~~~~~~

The range output of a chirp is collected for all ``N_rx`` channels and then
written as one segment per Doppler tile, ``R_t x N_rx`` samples each, at the
addresses given in `Memory layout`_. Segments go out in tile order within a
chirp and chirps go out in order within a head. Each segment is split into
write bursts (AXI ID client 0) of at most 16 beats that never cross a 4 KB
boundary. The first and last beats of a segment that does not fill them carry
byte strobes only for the segment's samples. A beat shared by two neighbouring
segments (for example ``N_rx = 9`` with ``R_t = 2`` gives 72-byte segments)
is therefore written twice with disjoint strobes, once by each segment, and
every sample of the cube is written by exactly one burst.

A burst is requested only when all of its data is held in the cube writer's
write queue. When every burst of all ``N_c`` chirps of a frame has its write
response, the frame's slot becomes WRITTEN. SLVERR and DECERR responses count
as responses here, and the error itself is handled as a fatal error of the
head (see `Errors`_).

Each head's chirp buffer memory holds ``2 x RANGE_FFT_SIZE x RX_NUM``
samples in four slots. A chirp of at most ``RANGE_FFT_SIZE x RX_NUM / 2``
samples takes one slot, and a larger chirp takes two. A chirp reserves its
slots when its first channel-chirp is admitted to a range pipeline and frees
them when its last segment has been read into the write queue. A channel-chirp
that starts a chirp is admitted only while two slots are neither held nor
reserved, and the rest of its chirp follows without a check. A head therefore
holds at most three chirps of one slot or two of two slots. The first chirp
of a frame is admitted in the same way and does not wait for the previous
frame's range output.

The shortest chirp this specification allows is ``N`` samples per channel at
40 Msps, ``T = N / 40 MHz``, which is 680 cycles of ``clk`` at ``N = 64``.
A chirp holds its slots for about ``T (1 - 1 / N_rx) + L + N / 4 + W``
cycles, where ``L`` is the range-pipeline latency (298 cycles in the full
build) and ``W`` the time to read the chirp's segments into the write queue.
``W`` stays below ``T`` even when four heads chirp at 16 RX and 40 Msps,
because their cube data then takes 75% of the write channel. The input is
lossless while that holding time is at most the number of chirps a head may
hold times ``T``. With ``W = T`` this is 1,632 against 2,040 cycles at
``N = 64`` with three chirps, and 21,634 against 21,760 cycles at
``N = 1024`` with 16 RX and two chirps. Chirps shorter than ``T`` can
overflow the channel-chirp buffer, which drops the frame with cause 5.

Ordering
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Frame start while a frame is open
     - The open frame is dropped in that cycle, the new frame's slot is
       decided in the next cycle. A drop and an acceptance never fall in one
       cycle
   * - Fault on the first beat of an accepted frame
     - The frame is accepted, then dropped in the next cycle
   * - Frame drop and dispatch of the same head in one cycle
     - The dispatched channel-chirp is sent and later discarded by its
       epoch. The oldest channel-chirp of the dropped frame that was
       already offered for dispatch is kept for four more cycles so that a
       dispatch already decided finds it, and is then discarded unread
   * - Purge and an open frame
     - The frame is closed without an event. Channel-chirps already in a
       range pipeline finish and are discarded by epoch
   * - Purge while a channel-chirp of the head is sent
     - A purge never cuts a channel-chirp short. A channel-chirp whose
       dispatch reaches ingest before the purge or in its first cycle sends
       all ``N/4`` of its beats, in consecutive cycles from its first beat,
       and its range output is discarded at the cube writer. No dispatch of
       the head is decided while its purge is held, and the head's buffered
       channel-chirps are discarded unread
   * - Dispatch to a head with nothing buffered (only around a purge)
     - Nothing is sent, and the head's input-done pulse follows one cycle
       later
   * - Range window write and a read of the same bank
     - The order is free. The register block refuses writes to a bank that
       a frame in flight uses
   * - Range beats of two heads from the two pipelines in one cycle
     - Both are taken. Beats of one head never come from both pipelines at
       once
   * - A channel-chirp with a stale epoch reaching the cube writer
     - Its beats are discarded and no cube address is written
   * - Epoch change while bursts of the frame are queued
     - No further bursts are formed, and no queued burst of the slot is
       offered to AXI after the change. A burst already offered in the cycle
       of the change is held until it is accepted and counts as issued.
       Queued bursts are retired unissued with their data
   * - A beat shared by two segments
     - Written by two bursts with disjoint strobes, in the order in which
       their chirps are written
   * - Two slots completing in one cycle
     - One WRITTEN report per cycle, lowest head and then lowest slot
       first, the other in a following cycle
