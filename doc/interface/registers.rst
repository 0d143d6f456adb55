The register space is 32 KB of 32-bit registers on APB4, in 4 KB pages so
that a system MPU can give each page to its own partition. Page 0 is the
supervisor page and page ``h + 1`` belongs to head ``h``.

.. list-table::
   :header-rows: 1

   * - Address
     - Page
   * - ``0x0000``
     - Supervisor
   * - ``0x1000 + h x 0x1000``
     - Head ``h`` (``h`` = 0 to 3)

Accesses are word accesses. ``PSTRB`` selects the bytes of a write, and
``PPROT`` is ignored. An access to an address that holds no register, or
to the page of a head the build does not have, completes with PSLVERR. Writes
to read-only registers are ignored without error. Every register resets to
zero unless its table says otherwise. Register type RW is read-write, RO
read-only, W1C write-one-to-clear, W1S write-one-to-set (reads as the current
state) and WO write-only (reads as zero). Bits outside every field of a
register are reserved. They have no effect, read as zero or as last written,
and should be written as zero.

Each access crosses into the core clock domain and takes a few cycles of both
clocks, so ``PREADY`` is low for several cycles. While the core domain is in
reset every access completes with PSLVERR after at most six wait states
(eight ``pclk`` cycles from ``PSEL`` to the ``PREADY`` cycle) and has no
effect (see `Clocks and resets`_).

Supervisor page
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x53465201``
   * - ``0x004``
     - ``BUILD``
     - RO
     - [3:0] heads, [7:4] log2 of the largest range FFT, [11:8] log2 of the
       largest Doppler FFT, [16:12] receive channels, [20:17] transmit channels
   * - ``0x008``
     - ``HEAD_ENABLE``
     - RW
     - Bit ``h`` starts or stops head ``h``, see `Head states`_. Reads give
       the heads in RUN
   * - ``0x00C``
     - ``WINDOW_LOCK``
     - W1S
     - [0] locks every window register until the next core reset
   * - ``0x010``
     - ``HEAD_STATE``
     - RO
     - [2h+1:2h] state of head ``h``: 0 IDLE, 1 RUN, 2 DRAINING, 3 HALTED
   * - ``0x014``
     - ``SAFETY_STATUS``
     - W1C
     - [h] fatal error of head ``h`` (bus error, firewall, uncorrectable
       ECC, response limit), [4+h] drain timeout of head ``h``, [8+h] enable of head ``h``
       refused, [12] uncorrectable ECC in shared state, [13] corrected ECC
   * - ``0x018``
     - ``SAFETY_IRQ_ENABLE``
     - RW
     - Same bits as ``SAFETY_STATUS``. ``irq_safety`` is the OR of the
       enabled status bits
   * - ``0x01C``
     - ``ECC_STATUS``
     - W1C
     - [0] corrected error, [1] uncorrectable error in a head's RAM, [2]
       uncorrectable error in shared state, [3] first failure captured in
       ``ECC_FIRST``. Writing 1 to [3] clears ``ECC_FIRST`` and arms the
       capture again
   * - ``0x020 + 4h``
     - ``WEIGHT[h]``
     - RW
     - [7:0] range, [15:8] Doppler, [23:16] angle weight of head ``h``.
       Reset value ``0x00010101``
   * - ``0x040 + 16h``
     - ``WIN_BASE_LO[h]``
     - RW
     - Window base [31:0] of head ``h``
   * - ``0x044 + 16h``
     - ``WIN_BASE_HI[h]``
     - RW
     - [7:0] window base [39:32]
   * - ``0x048 + 16h``
     - ``WIN_SIZE_LO[h]``
     - RW
     - Window size in bytes [31:0]
   * - ``0x04C + 16h``
     - ``WIN_SIZE_HI[h]``
     - RW
     - [7:0] window size [39:32]
   * - ``0x080 + 16h``
     - ``STREAM_BUCKET[h]``
     - RW
     - [15:0] refill rate of the stream bucket in bytes per 16 cycles,
       [31] enable
   * - ``0x084 + 16h``
     - ``STREAM_DEPTH[h]``
     - RW
     - [23:0] depth of the stream bucket in bytes
   * - ``0x088 + 16h``
     - ``JOB_BUCKET[h]``
     - RW
     - [15:0] refill rate of the job bucket in bytes per 16 cycles,
       [31] enable
   * - ``0x08C + 16h``
     - ``JOB_DEPTH[h]``
     - RW
     - [23:0] depth of the job bucket in bytes
   * - ``0x0C0``
     - ``ECC_FIRST``
     - RO
     - First failure since the capture was armed: [15:0] word address in
       the RAM, [21:16] RAM index, [24] uncorrectable, [26:25] head of
       the word (head RAMs only), [28] shared state
   * - ``0x0C4``
     - ``ECC_COUNT``
     - RO
     - [15:0] corrected errors, [31:16] uncorrectable errors. Both
       saturate at ``0xFFFF`` and clear only on core reset
   * - ``0x0C8``
     - ``ECC_INJECT``
     - WO
     - [5:0] RAM index, [9:8] head, [12] flip one bit, [13] flip two
       bits, [14] flip on the next read instead of the next write, [15]
       flip two data bits instead of two check bits. A write with neither
       bit 12 nor 13 set disarms every copy
   * - ``0x0CC``
     - ``RESP_LIMIT``
     - RW
     - [19:0] response limit in cycles, 0 turns it off. Reset value
       ``0x00001000`` (4,096 cycles)

``RESP_LIMIT`` can be written at any time. Each of the fabric's timers takes
a new value when it is next loaded, as the memory traffic section describes.

The window registers of a head can be written only while the head is IDLE or
HALTED and the windows are not locked; otherwise the write completes with
PSLVERR and has no effect. The token-bucket registers can be written at any
time and take effect in the next cycle. A bucket whose enable bit is clear
holds nothing back, which is the state after reset. The enable bit and the
rate of ``STREAM_BUCKET[h]`` also set the rate of head ``h``'s write credit
regulator, which the memory traffic section describes. Bits [30:16] of
``STREAM_BUCKET`` and ``JOB_BUCKET`` and bits [31:24] of the depth registers
are stored and have no effect. The buckets are described in the memory
traffic section.

SECDED
~~~~~~

Every internal RAM stores each word with SECDED check bits. A read that
finds one flipped bit returns the corrected word, and a read that finds two
returns the stored word unchanged and reports it as uncorrectable. Each
such read counts once in ``ECC_COUNT`` and sets its ``ECC_STATUS`` bit and
its ``SAFETY_STATUS`` bit. The first failure after core reset, or after
software writes 1 to ``ECC_STATUS`` bit 3, is held in ``ECC_FIRST`` until
the capture is armed again. When several RAMs, or several copies of one RAM
group, fail in the same cycle, every failing read is counted and the lowest
RAM index is captured. Within a group the first copy is captured in the order
head, then buffer or bank, then lane. In group 17 the range FFT's delay lines
come before the Doppler engine's, and those before the angle engine's.

Some units read words whose data they discard, and such a word may never
have been written. Examples are an FFT delay line in its first pass after
reset, the unused lanes of a detection line-buffer word, and a grid cell of
the angle engine that the current item does not occupy. These reads never
count or raise an error. Every other read is checked, so a table must be
loaded before a frame uses it.

The RAM index names a RAM group in the table below. A group holds one RAM
or several copies of one RAM (lanes, banks or one per head). An uncorrectable
error in a head RAM is a fatal error of the head that owns the word: the head
aborts, drains and halts, and its ``STATUS`` bits 10 and 14 are set. Records
written from the failing word before the head stops may be wrong, and their
frame writes no summary. The exception is an error in the record staging on
a frame-end marker or on one of the two entries before it, where the summary
can still be written. A head that is not in RUN only reports the error. An
uncorrectable error in shared state sets ``SAFETY_STATUS`` bit 12 and leaves
every head running. Shared state holds the work of any head, one job at a
time, and the RAM cannot tell whose word it read, so the error is raised on
the safety line for the system to act on. The records of the job that read
the word may be wrong.

.. list-table:: RAM groups
   :header-rows: 1

   * - Index
     - RAM
     - Owner
   * - 0
     - Ingest channel-chirp buffer and channel-chirp metadata queue
     - Head
   * - 1
     - Ingest range window table
     - Head
   * - 2
     - Cube writer chirp buffers
     - Head
   * - 3
     - Cube writer segment queue
     - Shared
   * - 4
     - Doppler tile buffers, write-back beat queue and write-back park
     - Shared
   * - 5
     - Doppler transpose buffer
     - Shared
   * - 6
     - Doppler column accumulators
     - Shared
   * - 7
     - Doppler window table
     - Head, by address
   * - 8
     - Doppler band-power and shift rings
     - Shared
   * - 9
     - Detection line buffers
     - Head, by address
   * - 10
     - Detection training sums
     - Head, by address
   * - 11
     - Detection cell queues
     - Head
   * - 12
     - Angle gather buffers
     - Shared
   * - 13
     - Angle calibration and geometry tables
     - Head, by address
   * - 14
     - Angle grid, azimuth spectrum and row powers
     - Shared
   * - 15
     - Point output record staging
     - Head, by address
   * - 16
     - Point output beat buffer
     - Shared
   * - 17
     - FFT delay lines (range, Doppler and angle)
     - Shared

A RAM group marked "by address" keeps every head's words in its own address
range, and the head is taken from the failing address.

Error injection
~~~~~~~~~~~~~~~

``ECC_INJECT`` arms every copy in the selected group (for head RAMs, only
the copies of the selected head). An armed copy fires once and then
disarms. A request replaces an earlier one in the copies it arms and leaves
the other groups' copies as they are, so several groups can be armed at
once. A write with neither bit 12 nor 13 set disarms every copy.

.. list-table:: Injection modes
   :header-rows: 1

   * - Bit 14
     - A copy fires on
     - The flip
   * - 0
     - The next word written to it (for a group by address, the next word
       written in the selected head's range)
     - Is stored with the word. It is seen on every read of the word until
       the word is written again, and counts once per read
   * - 1
     - Its next checked read (for a group by address, the next checked read
       in the selected head's range)
     - Is applied to the word read from the array, in front of the decoder,
       and is not stored. It counts once in every copy that fires

The read-side mode reaches tables that are written once and then only read
(the windows, calibration and geometry) without a rewrite of the table.
Reads that are never checked (see above) never fire. Note that a copy that
is not written, or not read, after the request stays armed, and can fire in
a later frame. Write ``ECC_INJECT`` with bits 12 and 13 clear when the frame
that the injection was meant for is done.

A one-bit flip inverts data bit 0, which is always corrected. A two-bit flip
inverts the first two check bits, so the word is reported as uncorrectable
but its data are returned as written. With bit 15 set, a two-bit flip
inverts two data bits instead, as a real double error would, and the data
are returned with both bits inverted. They are the two highest data bits of
the word's first code word. A word of up to 64 bits is one code word, and a
wider one is split evenly into code words of at most 64 bits, lowest bits
first (bits 63 and 62 of the segment queue's 256-bit word and of the beat
buffer's 256-bit word).

Write bursts under an uncorrectable error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cube writer's segment queue and point output's beat buffer hold the data
of write beats alone. Neither holds the last-beat flag. The last beat of each
burst is found by counting beats
against the burst's length, which is kept in flip-flops. An uncorrectable
error in either queue therefore never cuts or stretches a burst, and the AXI
write framing is kept. The beat itself is written as read, like every other
word of shared state, so a double error in its data bits writes wrong data.

The strobes come from flip-flops too. Every beat of a segment's burst is full
except its first and last beats, whose strobes cover only the segment's
samples, and the sample lanes of those two beats are kept per burst beside the
length. Every beat of a ring burst is full except that the first beat's lower
record and the last beat's upper record may be empty, and these two enables
are kept per burst beside the length. A double error in either queue therefore
never changes a strobe.

Head page
~~~~~~~~~

Offsets are relative to the head's page. The pending registers (``0x000`` to
``0x03C``) form the head's pending set. Writes to them and to ``TBL_DATA``
complete with PSLVERR while ``COMMIT`` is pending.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields
   * - ``0x000``
     - ``GEOMETRY``
     - RW
     - [3:0] ``range_log2``, [7:4] ``chirp_log2``, [12:8] ``num_rx``,
       [19:16] ``num_tx``, [22:20] ``band_log2``
   * - ``0x004``
     - ``TX_BAND_LO``
     - RW
     - [4t+3:4t] band of transmitter ``t``, ``t`` = 0 to 7
   * - ``0x008``
     - ``TX_BAND_HI``
     - RW
     - [4t+3:4t] band of transmitter ``8 + t``, ``t`` = 0 to 3
   * - ``0x00C``
     - ``FRONT``
     - RW
     - [0] ``dc_enable``, [1] ``intf_enable``, [7:4] ``intf_taper_log2``
       (0 to 6), [31:16] ``stall_timeout`` in units of 16 cycles
   * - ``0x010``
     - ``INTF_THRESHOLD``
     - RW
     - [15:0] ``intf_threshold`` (UQ8.8), [23:16] ``intf_guard`` in
       samples, [31:24] ``intf_wide`` (UQ0.8 of a channel-chirp)
   * - ``0x014``
     - ``SCALE_RD``
     - RW
     - [9:0] ``range_scale``, [24:16] ``doppler_scale``
   * - ``0x018``
     - ``SCALE_ANGLE``
     - RW
     - [5:0] ``az_scale``, [11:8] ``el_scale``, [19:16] ``nci_shift``
   * - ``0x01C``
     - ``CFAR``
     - RW
     - [1:0] ``cfar_dims`` (0 both, 1 range, 2 Doppler), [2] ``range_os``,
       [3] ``doppler_os``, [6:4] ``range_guard``, [10:8]
       ``range_train_log2``, [14:12] ``doppler_guard``, [18:16]
       ``doppler_train_log2``, [25:20] ``range_rank``, [31:26]
       ``doppler_rank``. A set ``_os`` bit selects order-statistic CFAR in
       its dimension, and the rank ``k`` counts from 1
   * - ``0x020``
     - ``CFAR_ALPHA``
     - RW
     - [15:0] ``range_alpha``, [31:16] ``doppler_alpha`` (UQ8.8)
   * - ``0x024``
     - ``ANGLE``
     - RW
     - [2:0] ``az_log2``, [6:4] ``el_log2``
   * - ``0x028``
     - ``POINT_LIMIT``
     - RW
     - [12:0] ``point_limit``
   * - ``0x02C``
     - ``DEADLINE``
     - RW
     - Frame deadline in cycles from the frame end marker to the summary
   * - ``0x030``
     - ``CUBE0_LO``
     - RW
     - Cube buffer 0 base [31:0]
   * - ``0x034``
     - ``CUBE0_HI``
     - RW
     - [7:0] cube buffer 0 base [39:32]
   * - ``0x038``
     - ``CUBE1_LO``
     - RW
     - Cube buffer 1 base [31:0]
   * - ``0x03C``
     - ``CUBE1_HI``
     - RW
     - [7:0] cube buffer 1 base [39:32]
   * - ``0x040``
     - ``COMMIT``
     - W1S
     - [0] commit the pending set (see `Configuration sets`_), [4] swap the range
       window bank, [5] swap the Doppler window bank, [6] swap the
       calibration bank, [7] swap the geometry bank. Reads [0] as pending
       and [7:4] as the requested swaps
   * - ``0x044``
     - ``CONTROL``
     - WO
     - [0] soft reset of the head
   * - ``0x048``
     - ``STATUS``
     - W1C
     - Sticky events, see below
   * - ``0x04C``
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``STATUS``. ``irq_head[h]`` is the OR of the enabled
       status bits
   * - ``0x050``
     - ``STATE``
     - RO
     - [1:0] head state, [4:2] slot 0 state, [7:5] slot 1 state (0 FREE,
       1 FILLING, 2 WRITTEN, 3 TRANSFORMING, 4 GATHERING, 5 ABORTING),
       [8] commit pending
   * - ``0x054``
     - ``RANGE_SAT``
     - W1C
     - [10:0] sticky saturation per range FFT stage, bit 10 the output
       rounding
   * - ``0x058``
     - ``DOPPLER_SAT``
     - W1C
     - [10:0] the same for the Doppler FFT
   * - ``0x05C``
     - ``ANGLE_SAT``
     - W1C
     - [10:0] the same for the angle FFTs
   * - ``0x060 + 4c``
     - ``DROP_COUNT[c]``
     - RO
     - Frames dropped for cause ``c``: 0 marker, 1 chirp length, 2 chirp
       count, 3 link error, 4 stall timeout, 5 buffer overflow, 6 no free
       slot
   * - ``0x080``
     - ``FRAMES_STARTED``
     - RO
     - Accepted frame starts
   * - ``0x084``
     - ``FRAMES_DONE``
     - RO
     - Summaries written
   * - ``0x088``
     - ``RING_DROPS``
     - RO
     - Point records dropped on a full ring
   * - ``0x08C``
     - ``SUMMARY_DROPS``
     - RO
     - Summaries dropped on a full ring
   * - ``0x090``
     - ``POINT_EXCESS``
     - RO
     - Detections beyond the point limit
   * - ``0x094``
     - ``DEADLINE_MISSES``
     - RO
     - Frames that missed their deadline
   * - ``0x098``
     - ``CONFIG_ERRORS``
     - RO
     - Refused commits
   * - ``0x09C``
     - ``INTF_WIDE``
     - RO
     - Wide interference spans (channel-chirps)
   * - ``0x0A0``
     - ``RANGE_TIME``
     - RO
     - Range pipeline input cycles of the head
   * - ``0x0A4``
     - ``DOPPLER_TIME``
     - RO
     - Hold time of the head's Doppler tiles in cycles
   * - ``0x0A8``
     - ``DOPPLER_BACKLOG_TIME``
     - RO
     - The same, for tiles reported while every enabled head was backlogged
   * - ``0x0AC``
     - ``ANGLE_TIME``
     - RO
     - Hold time of the head's angle items in cycles
   * - ``0x0B0``
     - ``ANGLE_BACKLOG_TIME``
     - RO
     - The same, for items reported while every enabled head was backlogged
   * - ``0x0C0``
     - ``RING_BASE_LO``
     - RW
     - Ring base [31:0], 32-byte aligned
   * - ``0x0C4``
     - ``RING_BASE_HI``
     - RW
     - [7:0] ring base [39:32]
   * - ``0x0C8``
     - ``RING_SIZE``
     - RW
     - [4:0] ``size_log2``, 6 to 16 entries of 16 bytes. Reset value
       ``0x00000006``
   * - ``0x0CC``
     - ``RING_WR_PTR``
     - RO
     - Entries written and acknowledged, free-running
   * - ``0x0D0``
     - ``RING_RD_PTR``
     - RW
     - Entries consumed by software, free-running
   * - ``0x0E0``
     - ``TBL_SEL``
     - RW
     - [1:0] table (0 range window, 1 Doppler window, 2 calibration,
       3 geometry), [2] bank, [13:4] entry address
   * - ``0x0E4``
     - ``TBL_DATA``
     - WO
     - Writes the selected entry and increments the entry address
   * - ``0x0E8``
     - ``TBL_STATE``
     - RO
     - [3:0] active bank of each table, [11:8] bank 0 busy, [15:12] bank 1
       busy, one bit per table. Reset value ``0x00000F00``, so bank 0 of
       every table is active and busy after core reset

Counters are 32 bits, wrap, and clear only on core reset, except the five
engine-time counters ``RANGE_TIME`` to ``ANGLE_BACKLOG_TIME``, which are also
cleared when the head is started. The ring
registers ``RING_BASE_*`` and ``RING_SIZE`` can be written only while the head
is IDLE or HALTED. Otherwise, and when the written ``size_log2`` is outside 6
to 16, the write completes with PSLVERR and has no effect. ``RING_RD_PTR`` can
be written at any time.

.. list-table:: ``STATUS`` and ``IRQ_ENABLE`` bits
   :header-rows: 1

   * - Bit
     - Event
   * - 0
     - Frame done (summary written)
   * - 1
     - Frame dropped (any cause)
   * - 2
     - Configuration error (commit refused)
   * - 3
     - Deadline miss
   * - 4
     - Range FFT saturation
   * - 5
     - Doppler FFT saturation
   * - 6
     - Angle FFT saturation
   * - 7
     - Point record dropped on a full ring
   * - 8
     - Detections beyond the point limit
   * - 9
     - Drain done
   * - 10
     - Fatal error (bus error, firewall, uncorrectable ECC or response
       limit)
   * - 11
     - Drain timeout
   * - 12
     - Summary dropped on a full ring
   * - 13
     - Wide interference span in a channel-chirp
   * - 14
     - Uncorrectable ECC in one of the head's RAMs (fatal cause)
   * - 15
     - Read data or a write response of the head not received within
       ``RESP_LIMIT`` cycles (fatal cause)

Tables
~~~~~~

Tables are written through ``TBL_SEL`` and ``TBL_DATA`` and cannot be read
back. Each has two banks per head.

.. list-table::
   :header-rows: 1

   * - Table
     - Entries
     - Entry format
   * - Range window
     - ``RANGE_FFT_SIZE`` (1024), by sample index
     - [15:0] Q1.15
   * - Doppler window
     - ``DOPPLER_FFT_SIZE`` (512), by chirp index
     - [15:0] Q1.15
   * - Calibration
     - 192, by virtual channel ``v = tx N_rx + rx``
     - [15:0] real, [31:16] imaginary, Q2.14
   * - Geometry
     - 192, by virtual channel
     - [15] enable, [11:8] elevation row, [5:0] azimuth column

A bank is busy while it is the active bank or while a frame in flight uses
it. A write to ``TBL_DATA`` that selects a busy bank, or that arrives while
``COMMIT`` is pending, completes with PSLVERR and has no effect. Software
therefore writes the inactive bank and commits with the table's swap bit. A
commit without a table's swap bit keeps that table's bank, so a change of
registers alone never brings in an old or unwritten table.

The entry address counts up to 1023 in every build, but a table holds only
the entries in the list above. A write to ``TBL_DATA`` that selects an entry
the table does not hold (for example entry 256 of the range window when
``RANGE_FFT_SIZE`` is 256) is checked and answered as any other write, and
changes no entry of either bank.

Head states
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Left by
   * - IDLE
     - Stream discarded, registers writable
     - Writing 1 to the head's ``HEAD_ENABLE`` bit (RUN)
   * - RUN
     - Frames accepted and processed
     - Writing 0 to ``HEAD_ENABLE`` or the soft reset (DRAINING, then
       IDLE); a fatal error (DRAINING, then HALTED)
   * - DRAINING
     - Abort in progress: no admission, queued work purged, jobs in engines
       finish and are discarded
     - Drain done
   * - HALTED
     - After a fatal error, stream discarded. Writes to ``HEAD_ENABLE`` have
       no effect on the head
     - The soft reset (IDLE)

A head holds its turns in the Doppler and angle round robins (see `Shares`_)
from the enable that starts it until it is in IDLE with its ``HEAD_ENABLE``
bit written 0. A soft reset or a fatal error keeps its turns.

Enabling a head is refused when its window is empty, when its window overlaps
the window of another head that is not IDLE, or when the head has neither an
active set nor a pending commit that passes the check. A refused enable leaves
the head IDLE and sets its bit in ``SAFETY_STATUS``. Starting a head resets
its frame number to zero. The pending set, the active set and the tables are
kept through every state.

After core reset no head has an active set. The enable that starts a head
without one takes its pending set, which has passed the check: ``COMMIT`` bit
0 clears in that cycle, the set becomes the active set and the tables whose
swap bit was set change bank, as at a frame start. A head in RUN therefore
always has an active set, and every frame runs on a set that passed the check.
A later window or job bucket write cannot refuse the set that the enable took.

A head in IDLE or HALTED refuses a commit whose check fails as soon as the
check completes, and a head that drains refuses it when it reaches IDLE or
HALTED, as `Configuration sets`_ describes. A head whose first set was
refused therefore stays IDLE with no set and with its pending registers
writable. You start it by writing a valid set, setting ``COMMIT`` and writing
its ``HEAD_ENABLE`` bit again.
