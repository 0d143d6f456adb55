Silverfish-RSP interface specification
======================================

Silverfish-RSP turns the raw chirps of up to four FMCW radar heads into one
point cloud per head and frame. Every frame of every head passes through the
same chain: ingest, range FFT, a tiled radar cube in LPDDR, Doppler FFT with
Doppler-division MIMO (DDMA) separation, CFAR detection, angle estimation and
a point ring in LPDDR. The engines and the AXI port are shared between the
heads. This document gives everything that can be observed at the ports and
registers, with the number formats that make the point records exactly
predictable.

.. contents::
   :local:
   :depth: 2

Parameters
----------

The top level ``sfr_top`` takes the following parameters. Field widths in
records and registers are those of the full build and do not change with the
parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full build
     - Meaning
   * - ``NUM_HEADS``
     - 4
     - Radar heads
   * - ``RANGE_FFT_SIZE``
     - 1024
     - Largest range FFT
   * - ``DOPPLER_FFT_SIZE``
     - 512
     - Largest Doppler FFT (chirps per frame)
   * - ``RX_NUM``
     - 16
     - Receive channels per head
   * - ``TX_NUM``
     - 12
     - Transmit channels per head
   * - ``TILE_SIZE``
     - 16384
     - Samples per Doppler tile, a power of two of at least 4096
   * - ``POINTS_NUM``
     - 4096
     - Point records per head and frame

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 425 MHz. Clocks the streams, the engines and AXI
   * - ``rst_n``
     - in
     - 1
     - Core reset, active low, asynchronous assertion
   * - ``pclk``
     - in
     - 1
     - APB clock, asynchronous to ``clk``, at most 100 MHz and never faster
       than ``clk``
   * - ``presetn``
     - in
     - 1
     - APB reset, active low, asynchronous assertion
   * - ``s_axis_tdata[h]``
     - in
     - 128
     - Four complex samples of one receive channel, sample ``k`` in bits
       ``32k+31:32k``, I in the low 16 bits and Q in the high 16 bits,
       two's complement, earliest sample in ``k = 0``
   * - ``s_axis_tuser[h]``
     - in
     - 4
     - Bit 0 frame start, bit 1 chirp start, bit 2 frame end, bit 3 link
       error
   * - ``s_axis_tlast[h]``
     - in
     - 1
     - Last beat of a chirp
   * - ``s_axis_tvalid[h]``, ``s_axis_tready[h]``
     - in, out
     - 1
     - AXI4-Stream handshake. TREADY is high whenever the core is out of
       reset
   * - ``psel`` ... ``pslverr``
     - APB4
     - 15-bit address, 32-bit data
     - Register access, see `Registers`_
   * - ``m_axi_*``
     - AXI4 master
     - 40-bit address, 256-bit data, 4-bit ID
     - Cube, Doppler write-back, angle gathers and point rings
   * - ``irq_head[h]``
     - out
     - 1
     - Level interrupt of head ``h``
   * - ``irq_safety``
     - out
     - 1
     - Level safety interrupt

The AXI master issues INCR bursts of full 32-byte beats (``AxSIZE`` = 5) of
at most 16 beats that never cross a 4 KB boundary. ``AxCACHE`` is 4'b0011 and
``AxPROT`` is 3'b000. The ID is ``{client, head}`` with the client in the
upper two bits: 0 cube writer, 1 Doppler engine, 2 angle engine, 3 point
output. At most 32 reads and 32 writes are outstanding. The master never
interleaves write data of different bursts and issues write data in address
order. Read data of different IDs may arrive interleaved. BREADY and RREADY
are always high out of reset.

Clocks and resets
-----------------

.. include:: interface/resets.rst

Sensor stream
-------------

A frame of head ``h`` is ``N_c`` chirps. A chirp is ``N_rx`` channel-chirps in
receive-channel order, and a channel-chirp is the ``N`` samples of one receive
channel, ``N/4`` beats. The chirp's last beat carries TLAST. The frame's first
beat carries frame start and chirp start, every other chirp's first beat
carries chirp start, and the frame's last beat carries frame end and TLAST.
Beats may be separated by any number of idle cycles. ``N``, ``N_c`` and
``N_rx`` are the values the frame takes at its frame start (see
`Configuration sets`_).

.. include:: interface/stream.rst

Signal processing and number formats
------------------------------------

Every rounding in the chain adds half an LSB of the result and shifts right
arithmetically (round half up), then saturates to the target width. The
notation ``rnd(v, s)`` means ``(v + 2^(s-1)) >> s`` for ``s > 0`` and ``v`` for
``s = 0``, with ``>>`` an arithmetic shift, and ``sat_w(v)`` clamps ``v`` to
the ``w``-bit two's complement range. Complex operations apply to the real and
imaginary parts separately unless stated otherwise.

DC removal
~~~~~~~~~~

For each channel-chirp, ``dc = (S + N/2) >> log2(N)`` where ``S`` is the sum of
its ``N`` samples, separately for I and Q. When ``dc_enable`` is clear, ``dc``
is zero. The DC-free sample is ``u = sat_16(x - dc)``, and the sample
entering the range window is ``y = sat_16(rnd(u * g, 15))``, where ``g`` is
the interference weight of the next section (32768, exactly one, for every
sample when ``intf_enable`` is clear). The DC estimate is taken over all
``N`` samples, disturbed ones included, and a zeroed sample enters the window
as 0, not as ``-dc``.

Interference zeroing
~~~~~~~~~~~~~~~~~~~~

A foreign chirp that crosses the beat band shows up in every receive channel
as a short burst of samples far above the channel's usual level. Ingest finds
the burst in each channel-chirp on the way in, and on the way out to the range
pipeline it zeroes the burst, widened by a guard, with a raised-cosine taper
on both edges. Detection, level and carry are kept per head and per receive
channel. The settings are those of the frame's snapshot: ``intf_enable``,
``intf_threshold`` (UQ8.8), ``intf_guard`` (samples), ``intf_taper_log2``
(``k``) and ``intf_wide`` (UQ0.8).

Level
  Each receive channel ``r`` of a head has a level ``L[r]`` and a valid bit.
  Whenever the last beat of a channel-chirp of channel ``r`` passes the checks
  of "Sensor stream", ``L[r]`` becomes that channel-chirp's mean magnitude
  ``(M + N/2) >> log2(N)`` (``M`` is the sum of ``|I| + |Q|`` over its ``N``
  samples) and the bit is set. This happens in every accepted frame, whether
  ``intf_enable`` is set or not and whether the frame is dropped later. The
  levels and valid bits are cleared while the head is not in RUN and during a
  purge, so they carry over from one frame to the next, and the first
  channel-chirp of each channel after the head starts has no level.

Detection
  A channel-chirp of channel ``r`` uses the level as it stood before its own
  update, that is the mean magnitude of the most recent earlier channel-chirp
  of channel ``r``, which for chirp 0 comes from an earlier frame. Its
  threshold is ``T = min((L[r] * intf_threshold) >> 8, 65536)``, and sample
  ``n`` is flagged when ``a(n) = |I(n)| + |Q(n)| > T``, computed on the raw
  input sample (``|-32768|`` is 32768). Nothing is flagged when
  ``intf_enable`` is clear or the channel has no valid level.

Own span
  If any sample is flagged, let ``F`` and ``P`` be the first and last flagged
  sample. The own span is ``[S, E] = [F - intf_guard, P + intf_guard]``
  clipped to ``[0, N-1]``. Every sample between ``F`` and ``P`` lies in the
  span, so two bursts in one channel-chirp are zeroed together with the gap
  between them.

Carry across the chirp boundary
  The channel-chirp's carry-out is ``P + intf_guard - (N - 1)`` when that is
  positive and a sample is flagged, and 0 otherwise. The carry-in of chirp
  ``c`` of channel ``r`` is the carry-out of chirp ``c - 1`` of channel ``r``
  in the same frame, and 0 for chirp 0. A carry-in ``C > 0`` adds the carry
  span ``[0, C - 1]``. The guard is never carried backwards, because the
  previous channel-chirp may already be in a range pipeline when the next one
  arrives. A burst that crosses the end of chirp ``c`` is therefore zeroed at
  the end of chirp ``c`` by its own detection, with the taper on the span's
  left edge, and at the start of chirp ``c + 1`` by that chirp's own
  detection and by the carry, with the taper on the right edge.

Weight
  With ``K = 2^k``, the distance ``d(n)`` of sample ``n`` is the smaller of
  ``max(S - n, n - E, 0)`` for the own span and ``max(n - C + 1, 0)`` for the
  carry span, taking only the spans that exist. The weight is

  .. code-block:: text

     g(n) = 32768                 if no span exists or d(n) >= K
     g(n) = R[d(n) * 2^(6-k)]     otherwise
     R[j] = floor(16384 * (1 - cos(pi * j / 64)) + 0.5),   j = 0 .. 63

  So the span itself gets weight 0 and the ``K - 1`` samples on each side of
  it rise along a raised cosine. ``k = 0`` zeroes the span with no taper. The
  table ``R`` is a constant ROM in the design (``R[32] = 16384``,
  ``R[63] = 32748``).

Wide burst
  A channel-chirp is wide when it has an own span and
  ``(E - S + 1) * 256 > intf_wide * N``. The carry span is not counted.
  Every wide channel-chirp of an accepted frame whose last beat passes the
  checks sets ``STATUS`` bit 13 and increments ``INTF_WIDE``, and the frame
  summary's ``intf_wide`` field counts the wide channel-chirps of its frame.

The floating-point twin applies the same spans, found on the same integer
input samples, and multiplies ``u`` by ``g(n) / 32768``.

Range window
~~~~~~~~~~~~

The range window table holds one coefficient ``w[n]`` per sample in Q1.15
(16-bit two's complement, 32767 is just under one). The FFT input is
``v[n] = sat_20(rnd(y[n] * w[n], 11))``, which keeps four fraction bits below
the sample LSB.

Fixed-point FFT
~~~~~~~~~~~~~~~

All transforms (range, Doppler, azimuth and elevation) use one fixed-point
algorithm on 20-bit complex data. For a size ``N = 2^m`` and a scale mask
``sc`` with one bit per stage, the transform works in place on ``x[0..N-1]``
in natural order and leaves bin ``k`` at position ``bitrev_m(k)``. Stage
``s`` counts from 0 at the first butterfly.

.. code-block:: text

   bf(v, s)      = sat_20(rnd(v, sc[s]))
   mj(v)         = (v.im, sat_20(-v.re))                # multiply by -j
   tw(v, L, e)   = sat_20(rnd(v * T(L, e), 16))          # complex product
   T(L, e)       = floor(65536 * cos(2 pi e / L) + 0.5)
                   + j floor(-65536 * sin(2 pi e / L) + 0.5)

   s = 0
   if m is odd:                                    # one radix-2 stage
       for p in 0 .. N/2-1:
           a, c = x[p], x[p + N/2]
           x[p]       = bf(a + c, s)
           x[p + N/2] = tw(bf(a - c, s), N, p)
       s = 1; L = N/2
   else:
       L = N
   while L >= 4:                                   # radix-2^2 stage pairs
       q = L/4
       for each block b in 0, L, 2L, ... N-L:
           for j in 0 .. L/2-1:                    # first butterfly, span L/2
               a, c = x[b+j], x[b+j+L/2]
               x[b+j] = bf(a + c, s); x[b+j+L/2] = bf(a - c, s)
           for j in 3q .. 4q-1:
               x[b+j] = mj(x[b+j])
           for h in 0, L/2:                        # second butterfly, span L/4
               for j in 0 .. q-1:
                   a, c = x[b+h+j], x[b+h+j+q]
                   x[b+h+j] = bf(a + c, s+1); x[b+h+j+q] = bf(a - c, s+1)
           if L > 4:
               for p in 0 .. L-1:
                   k1 = p / (L/2); k2 = (p / q) mod 2; n3 = p mod q
                   x[b+p] = tw(x[b+p], L, n3 * (k1 + 2 * k2))
       s = s + 2; L = L/4

``T`` has 18-bit parts (65536 at ``e = 0``). The products in ``tw`` are exact
before the rounding. A size of 1 leaves the data unchanged, and a size of 2 is
the single radix-2 stage, whose twiddle is exactly one. Saturation in ``bf``,
``mj`` or ``tw`` sets the saturation flag of the stage that produced the value
(a twiddle after a pair belongs to its second stage, and the multiply by
``-j`` to the pair's first stage). With every scale bit set, a full-scale tone
cannot saturate.

Range output
~~~~~~~~~~~~

Range bin ``r`` of a channel-chirp is ``X[r] = sat_16(rnd(Y[r], 4))``, where
``Y`` is the 20-bit FFT result of size ``N`` with the head's ``range_scale``.
Saturation in this rounding sets output flag bit 10.

Doppler transform and DDMA separation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every range bin ``r`` and receive channel, the ``N_c`` cube samples of
the column are windowed with the Doppler window table ``wd[c]`` (Q1.15) as
``sat_20(rnd(x[c] * wd[c], 11))``, transformed with ``doppler_scale``, and
rounded to ``X_rx(k) = sat_16(rnd(Y(k), 4))``.

With ``B = 2^band_log2`` bands and ``D' = N_c / B``, for ``d'`` in
``[0, D')``:

.. code-block:: text

   |X|^2        = X.re^2 + X.im^2                       (exact, unsigned)
   P_b(r, d')   = sum over rx of |X_rx(d' + b D')|^2    (exact)
   empty        = bands with no transmitter
   M(s)         = sum over b in empty of P_((b + s) mod B)
   s*           = the s in [0, B) with the smallest M(s), lowest s on a tie
   NCI(r, d')   = sum over tx < N_tx of P_((band_tx + s*) mod B)
   nci(r, d')   = min(2^32 - 1, NCI(r, d') >> nci_shift)
   VC(r, d', tx, rx) = X_rx(d' + ((band_tx + s*) mod B) D')

The unfolded Doppler bin of a cell is ``d' + s* D'``. Software must choose band
tables whose empty pattern is unique under rotation, otherwise ``s*`` is
ambiguous and the lowest candidate is reported.

Detection
~~~~~~~~~

Detection runs on ``nci(r, d')`` over ``r`` in ``[0, N)`` and ``d'`` in
``[0, D')``, one frame at a time. Each enabled dimension uses cell averaging
(CA) or an order statistic (OS), chosen by ``range_os`` and ``doppler_os``.
Along range with guard ``G = range_guard`` and training
``T = 2^range_train_log2`` cells per side, the lagging cells are
``r-G-T .. r-G-1`` and the leading cells ``r+G+1 .. r+G+T``. When ``m`` lagging
cells fall below 0 they are replaced by the ``m`` cells following the leading
ones, ``r+G+T+1 .. r+G+T+m``, and when ``m`` leading cells fall beyond ``N-1``
they are replaced by the ``m`` cells preceding the lagging ones. The window so
slides inward at both edges and always holds ``2T`` cells. Along Doppler the
same windows with ``doppler_guard`` and ``doppler_train_log2`` wrap circularly
modulo ``D'``. The guard cells and the cell under test are never training
cells, and CA and OS use the same training cells.

With CA, ``S`` is the sum of the ``2T`` training cells and ``t`` the training
log2. The dimension detects when ``nci << (9 + t) > alpha * S`` (``alpha`` is
UQ8.8), and its noise estimate is ``S >> (t + 1)``.

With OS, the ``2T`` training values are sorted in ascending order and counted
from 1, and ``X_k`` is the value in place ``k``, where ``k`` is the dimension's
rank (``range_rank`` or ``doppler_rank``). Equal values are ordered by value
only, so ``X_k`` is the same whichever of several equal cells is taken first.
For example, the training values 7, 3, 7, 5 give ``X_1 = 3``, ``X_2 = 5`` and
``X_3 = X_4 = 7``. The dimension detects when ``nci << 8 > alpha * X_k`` and
its noise estimate is ``X_k``.

In both cases the product is the exact unsigned product of the 16-bit
``alpha`` and the 37-bit sum or 32-bit ``X_k``, the shifted ``nci`` is exact,
and the comparison is strictly greater, with no rounding or saturation.

``cfar_dims`` selects the AND of both dimensions (noise is the larger of the
two estimates), range alone or Doppler alone. The two dimensions choose CA or
OS independently. A dimension that ``cfar_dims`` leaves out ignores its
``_os`` bit and rank. Cells are reported in order of range bin and then ``d'``.
A frame reports at most ``point_limit`` cells. Later detections are counted as
excess and appear only in the frame summary.

The SNR field is ``clamp(L(nci) - L(noise), 0, 255)``, where ``L(0) = 0`` and
otherwise ``L(x) = 8 e + f`` with ``e = floor(log2 x)`` and ``f`` the three
bits of ``x`` below its leading one (zero-filled when ``e < 3``). One step is
an eighth of a factor of two, about 0.38 dB.

Angle estimation
~~~~~~~~~~~~~~~~

A detected cell's virtual channels are gathered from the cube in the order
``v = tx * N_rx + rx``. Calibration entry ``C[v]`` is complex Q2.14, and the
calibrated value is ``a[v] = sat_20(rnd(VC[v] * C[v], 10))`` with the complex
product exact before rounding. Geometry entry ``v`` places ``a[v]`` at row
``el`` and column ``az`` of an ``N_el x N_az`` grid when its enable bit is set
and both positions are inside the grid. When two enabled channels share a
position, the higher ``v`` is used. Grid positions without a channel are zero,
and a row is occupied when at least one channel is placed in it.

Each occupied row is transformed with ``az_scale`` to ``Ya``, and
``A = sat_16(rnd(Ya, 4))``. The azimuth power is
``Paz(k) = sum over occupied rows of |A_row(k)|^2`` and ``k_az`` is its
largest value, lowest ``k`` on a tie. The elevation input is ``Ya(k_az)`` of
each row (zero for unoccupied rows), transformed with ``el_scale`` to ``Ye``,
and ``E = sat_16(rnd(Ye, 4))``, ``Pel(k) = |E(k)|^2``, ``k_el`` its largest
value, lowest ``k`` on a tie.

Both peaks are refined by a parabola through the peak and its circular
neighbours ``pm = P(k-1)``, ``p0 = P(k)``, ``pp = P(k+1)``:

.. code-block:: text

   num = pm - pp
   den = 2 (pm - 2 p0 + pp)
   q   = 0 if den == 0 else min(32, floor(|num| * 64 / |den|))
   d64 = -q if (num < 0) != (den < 0) else q
   pos = (k * 64 + d64) mod (Nsize * 64)

The record's azimuth is ``pos`` for the azimuth (UQ6.6) and its elevation is
``pos`` for the elevation (UQ4.6), or zero when ``N_el = 1``.

Memory layout
-------------

Each head owns one address window (supervisor registers). Software places two
cube buffers and one point ring inside it. Cube buffer ``s`` starts at
``cube_base[s]``, which is 4 KB aligned, and holds ``N x N_c x N_rx`` samples
of 4 bytes (I in the low half).

The cube is cut into Doppler tiles of ``R_t`` consecutive range bins, where
``R_t`` is the largest power of two with ``R_t x N_c x N_rx <= TILE_SIZE``,
capped at ``N``. The configuration check refuses settings whose tile cannot
hold one range bin (``N_c x N_rx > TILE_SIZE``), which never happens in the
full build. Because ``TILE_SIZE`` is at least 4096, every tile starts on a
512-byte boundary. Tile ``j`` starts at ``cube_base + j x R_t x N_c x N_rx x 4``. In the
first phase of a frame a tile holds range samples ordered by chirp, range bin
and receive channel:

.. code-block:: text

   range sample (c, r, rx) at  tile(r / R_t) + ((c R_t + r mod R_t) N_rx + rx) 4

After the Doppler engine has read the tile, it writes the virtual-channel data
into the same region, ordered by range bin, ``d'``, transmitter and receive
channel:

.. code-block:: text

   VC (r, d', tx, rx) at  tile(r / R_t) + ((((r mod R_t) D' + d') N_tx + tx) N_rx + rx) 4

One cell's ``N_tx x N_rx`` channels are contiguous. The VC region is never
larger than the range data it replaces. Partial beats at the ends of the VC
region are written with byte strobes. Every cube address is written exactly
once per phase: range data is read only after its write response, and VC data
is gathered only after the tile's fence (all its write-back responses).

Point ring
~~~~~~~~~~

A ring of ``2^size_log2`` entries of 16 bytes starts at ``ring_base``
(32-byte aligned). Entry ``i`` is at ``ring_base + (i mod size) x 16``, so two
records share a beat. ``wr_ptr`` and ``rd_ptr`` are free-running 32-bit entry
counts. ``wr_ptr`` advances only after the write response of the entries it
covers, and software advances ``rd_ptr`` after consuming entries. A point
record is written only while at least two entries are free, counting writes
already issued, so one entry is always kept for the frame's summary. A summary
needs one free entry. A record that finds no room is dropped and counted.

Records
~~~~~~~

Records are 128 bits, little-endian, field bit positions as below.

.. list-table:: Point record
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 1:0
     - type
     - 1 (point)
   * - 3:2
     - head
     -
   * - 7:4
     - shift
     - DDMA shift ``s*``
   * - 23:8
     - frame
     - Frame number
   * - 33:24
     - range_bin
     - ``r``
   * - 42:34
     - doppler
     - Unfolded Doppler bin ``d' + s* D'``
   * - 54:43
     - az
     - UQ6.6 azimuth bin
   * - 64:55
     - el
     - UQ4.6 elevation bin
   * - 96:65
     - power
     - ``nci``
   * - 104:97
     - snr
     - SNR code
   * - 127:105
     - reserved
     - Zero

.. list-table:: Frame summary record
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 1:0
     - type
     - 2 (summary)
   * - 3:2
     - head
     -
   * - 7:4
     - reserved
     - Zero
   * - 23:8
     - frame
     - Frame number
   * - 36:24
     - points_written
     - Point records written to the ring
   * - 49:37
     - points_dropped
     - Excess detections plus records dropped on a full ring, saturating at
       8191
   * - 50
     - saturated
     - Any stage or output rounding of the frame's range and Doppler
       transforms, or of the angle transforms of its reported cells,
       saturated. Calibration saturation is not included
   * - 51
     - truncated
     - Detections beyond ``point_limit``
   * - 52
     - ring_drop
     - At least one point record found the ring full
   * - 53
     - deadline
     - The frame missed its deadline before the summary was built
   * - 67:54
     - intf_wide
     - Wide channel-chirps of the frame (see `Interference zeroing`_)
   * - 127:68
     - reserved
     - Zero

A frame's point records appear in detection order, followed by its summary.
The frame number is the one that the frame takes at its frame start (see
`Admission of a frame`_). Frames that are dropped or aborted write no
summary, except after the record staging errors that `SECDED`_ describes.

A summary counts only the records of its own frame. Point output keeps the
``points_written`` and ``points_dropped`` counts per frame slot, and clears a
slot's counts whenever its epoch changes, whether or not the head is purged
with it. Records of a frame that was dropped or aborted after some of them
were written therefore never appear in a later summary's counts.

Frame processing
----------------

.. include:: interface/frames.rst

Memory traffic
--------------

.. include:: interface/fabric.rst

Configuration sets
------------------

A head's functional settings are written into pending registers and take
effect as one set. Software writes the pending registers and the inactive
table banks, then sets commit. The pending set is checked in the four cycles
after the write that sets commit, and the head's first accepted frame start
after the check takes the result (see `Where requests meet`_), unless the
head is stopped and refuses the set, or is started without an active set and
takes it at the enable, as described below. A valid set is
copied into the frame's slot snapshot and becomes the active set, and the
tables whose swap bit was set in the commit change bank. An invalid set
refuses the commit, reports a configuration error, and the frame runs with
the active set. From the write that sets commit until the commit is taken or
refused, writes to the pending registers and to the table banks are refused
with PSLVERR, so a frame never takes a half-written set. Every stage of a
frame reads its settings from the frame's snapshot.

A head in IDLE or HALTED accepts no frame start, so it refuses an invalid set
as soon as the check completes, and a head that is DRAINING refuses it as
soon as it reaches IDLE or HALTED. ``COMMIT`` bit 0 clears, ``CONFIG_ERRORS``
advances and ``STATUS`` bit 2 is set, with the head interrupt where enabled,
as for a refusal at a frame start. The head keeps its active set and its
table banks. While the commit is pending, the check is repeated with the
head's window, ring and job bucket registers as they are, so a write to one
of them that makes the set invalid also refuses the commit of a head in IDLE
or HALTED. In those two states the refusal takes effect within six core
clock cycles of the write that sets commit or that makes the set invalid.
You can then write a new pending set, commit it and enable the head without
a core reset. A valid set stays pending until the next accepted frame start,
in every head state, and in RUN every commit is decided by a frame start. The
one exception is a head without an active set (after core reset): the enable
that starts it takes the valid pending set (see `Head states`_), so a refusal
at a frame start always leaves the frame an active set to run on.

The check refuses a set unless all of these hold:

* ``6 <= range_log2 <= log2(RANGE_FFT_SIZE)``, ``5 <= chirp_log2 <= 9``,
  ``1 <= num_rx <= 16``, ``1 <= band_log2 <= 4``,
  ``1 <= num_tx <= min(12, B - 1)`` and ``num_rx x B >= 8``.
* The bands of transmitters ``0 .. num_tx-1`` are distinct and below ``B``.
* ``range_train_log2 <= 4`` and ``doppler_train_log2 <= 4``. When range CFAR
  is enabled, ``N >= 2 (range_guard + T_r) + 1``. When Doppler CFAR is
  enabled, ``D' >= 2 (doppler_guard + T_d) + 1``.
* ``N_c x N_rx <= TILE_SIZE`` (a tile holds at least one range bin).
* ``(2 (range_guard + T_r) + 1 + R_t) x D' <= 8192`` (line buffer cells).
* When range CFAR is enabled with ``range_os`` set,
  ``range_train_log2 <= 3`` (up to 16 training cells, eight per side) and
  ``1 <= range_rank <= 2 T_r``. When Doppler CFAR is enabled with
  ``doppler_os`` set, ``1 <= doppler_rank <= 2 T_d`` (up to 32 training
  cells). Range OS is held to 16 cells because every range training value
  of a cell is read from the line buffer for each row, while CA keeps running
  sums.
* ``intf_taper_log2 <= 6`` when ``intf_enable`` is set.
* ``4 <= az_log2 <= 6``, ``el_log2 <= 4``, ``point_limit <= POINTS_NUM``.
* Both cube buffers are 4 KB aligned, inside the head's window and do not
  overlap each other or the ring.
* ``stall_timeout`` is not zero.
* When the head's job bucket is enabled, ``JOB_DEPTH`` is at least the byte
  cost of the set's Doppler tile, of its angle cell and of a frame-end marker
  (see `Token buckets`_), with the enable bit and depth as they are when the
  check is made. A later change of the bucket registers is not checked again
  and can only hold that head's jobs.

Registers
---------

.. include:: interface/registers.rst

Errors
------

.. include:: interface/errors.rst

Where requests meet
-------------------

.. include:: interface/ordering.rst
