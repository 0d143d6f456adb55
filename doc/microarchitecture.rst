Silverfish-RSP microarchitecture
================================

This document describes the units inside ``sfr_top`` and the rules of the
interfaces between them. The ports and types are those of ``rtl/sfr_top.sv``
and the package ``sfr_pkg``. External behaviour is specified in the interface
specification, which takes precedence.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Work
   * - Control
     - ``sfr_ctrl``
     - APB bridge, registers, pending and active sets, table writes, head
       error domains, interrupts
   * - Scheduler
     - ``sfr_sched``
     - Frame slots with state, epoch, frame number and snapshot, dispatch
       to the range pipelines, Doppler and angle engines, admission, job
       buckets, turn debts, deadline monitors, engine-time counters
   * - Ingest
     - ``sfr_ingest``
     - Stream checks, channel-chirp buffers, DC estimate, range window table,
       egress crossbar to the two range pipelines
   * - Range
     - ``sfr_range``
     - Two pipelines of window multiply, FFT core and output rounding
   * - Cube writer
     - ``sfr_cube_writer``
     - Chirp buffers, reorder, segment writes, write responses per slot
   * - Doppler engine
     - ``sfr_doppler``
     - Tile reads, Doppler window table, column FFTs, band powers, shift
       search, NCI rows, VC write-back, per-tile fence
   * - Detection
     - ``sfr_detect``
     - NCI line buffers, CFAR, per-head cell queues with frame-end markers
   * - Angle engine
     - ``sfr_angle``
     - Gathers, calibration and geometry tables, azimuth and elevation FFTs,
       peak interpolation, point records
   * - Point output
     - ``sfr_output``
     - Record staging, ring writes, summaries, write pointers
   * - Memory fabric
     - ``sfr_fabric``
     - Read and write arbiters, AXI IDs, outstanding limits, firewall and
       local error completions, stream buckets, write credit regulators,
       outstanding counts per slot, error attribution

The top's own logic sits in ``sfr_top_glue`` beside the units: the core reset
synchronizer, the OR of the units' per-head event pulses into control, and
the fixed request directions of the memory clients. It is flattened into the
top in synthesis, so every unit stays an instance directly under ``sfr_top``.

Internal interface rules
------------------------

Streams with ``valid`` and ``ready`` transfer when both are high in the same
cycle. ``valid`` never waits for ``ready``, and data holds while ``valid`` is
high without ``ready``. Streams with ``valid`` only (range beats, memory read
data, write responses) must be taken in the cycle they are offered.

Job tags
~~~~~~~~

Every piece of frame work carries ``sfr_tag_t`` (head, slot, epoch). The
scheduler advances a slot's epoch whenever the slot enters ``SLOT_ABORTING``.
A unit that is about to emit a result, issue a memory request or commit a
record compares the job's epoch with ``sched_slot_epoch[head][slot]``. On a
mismatch it discards the result, issues no further requests for the job and
retires it. Requests already issued complete normally, and their data is
dropped.

Busy vectors
~~~~~~~~~~~~

Each unit drives a registered ``busy[head][slot]`` vector. A bit is set while
the unit holds any job, data, queued item or outstanding transaction of that
slot, including an item it offers on its output that has not been accepted.
The bit reflects the unit's contents after each clock edge, so a hand-over
from one unit to the next never leaves both bits clear in the same cycle. The
scheduler releases an ``SLOT_ABORTING`` slot only in a cycle in which every
busy bit of the slot and the fabric's outstanding bit are clear, and it
releases a finished slot in the same way once the angle engine has reported
the frame's end marker.

Room flags
~~~~~~~~~~

A unit whose space gates admission (cube writer chirp buffers, detection line
buffers, point-output staging) watches the dispatches that reserve it and
drives a registered room flag per head meaning "one more job of this head can
be admitted now". After a dispatch to an engine class, the scheduler waits two
cycles before the next dispatch of that class, so that the flags have seen it.

Purge
~~~~~

``sched_head_purge[h]`` is high while head ``h`` drains after an abort. Units
drop queued work of the head that has not started (ingest buffers, cell
queues, record staging) and hold no new work of the head. Work already in an
engine finishes and is discarded by its stale epoch.

Ingest
------

Each head of ``sfr_ingest`` is one ``sfr_ingest_head``, and the two egress
pipes ``sfr_ingest_pipe`` read the heads' buffers for the two range
pipelines. A head is split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``sfr_ingest_head``
     - Input registers, buffer pointers and rollback, data buffer RAM, busy
       vector
   * - ``sfr_ingest_frame``
     - Marker checks, frame decisions, beat position, stall timer, the
       frame's settings
   * - ``sfr_ingest_accum``
     - DC and magnitude sums, receive-channel levels, interference detection,
       carry and wide-span count
   * - ``sfr_ingest_meta``
     - Channel-chirp metadata FIFO in ``sfr_ram_1r1w`` with a head register
   * - ``sfr_ingest_window``
     - Range window table, one ``sfr_ram_1r1w`` per lane of
       ``RANGE_FFT_SIZE / 2`` words with the bank in the top address bit, and
       its table write register, which ignores entries at and above
       ``RANGE_FFT_SIZE``

Beats are registered twice before the checks. The second stage holds the
beat's sums and the magnitude ``|I| + |Q|`` of each lane, and a beat that
passes the checks is written to the buffer and accumulated in the same cycle.

Metadata FIFO
~~~~~~~~~~~~~

The 64 entries of a head's metadata FIFO are held in the RAM wrapper with a
read latency of two. The entry at the read pointer is copied into a head
register, which is what the scheduler is offered and what a dispatch reads. A
push into an empty FIFO is written through into the head register. After a
pop that leaves entries behind, the next entry is read from the RAM and the
head is invalid for two cycles, during which ``cc_ready`` is low. A rollback
or purge that leaves the FIFO empty cancels the read, and an offered head is
never removed.

Interference detection
~~~~~~~~~~~~~~~~~~~~~~

A channel-chirp's threshold comes from its receive channel's level, which the
previous channel-chirp of that channel writes in its push cycle. With one
receive channel that write can land one cycle after the next channel-chirp's
first beat, so the level is read when beat 1 is taken. The product with
``intf_threshold`` passes two product registers before the saturation, and
the threshold is ready four cycles after beat 1. Beats 0 to 4 are held and
compared together with beat 5, which is taken at least four cycles after
beat 1, and every later beat is compared
in the cycle it is taken. The first and last flagged sample are therefore
complete when the channel-chirp is pushed, and they travel in the metadata
entry with the carry-in of the channel. Three stages after the push widen the
span by the guard, write the channel's carry-out and compare the span with the
wide fraction. A frame accept clears the carries and cancels a carry still in
these stages, because it belongs to the previous frame.

The egress pipe turns the span into a weight per lane alongside the buffer
read: the signed distances to the own span and the carry span in the issue
cycle, the clamp at zero next, the nearer span and its table address after
that, and the registered ROM ``sfr_ingest_taper_rom`` in the stage where the
DC-free sample is ready. The weight multiplies the sample in the egress
pipe's two multiply stages.

Verification
~~~~~~~~~~~~

Ingest's own bench ``dv/ingest`` (``unit_ingest``) drives one head of
``sfr_ingest`` from a beat file, dispatches each channel-chirp to pipe 0 as the
scheduler's input lock does, and logs every range beat. The script computes
the expected samples from the specification alone. Bound checkers
(``dv/checkers/sfr_ingest_*_checker.sv``) cover the metadata head register,
the threshold's readiness at beat 5, the span order, the carry bound, the
weight bound and the window table's banks. The bench is built twice, at
``RANGE_FFT_SIZE`` 1,024 and 256, and its window case runs on both.

Hold reports
~~~~~~~~~~~~

The Doppler and angle engines report every job they took back to the
scheduler exactly once, with the job's hold time as the interface
specification defines it (the busier of the engine's two serial stages, in
cycles of work). In the Doppler engine ``sfr_doppler_hold`` counts, per
context, the tile-buffer reads of the feed and the steps of the VC extraction,
which it attributes to the context of the oldest bin in the bin table that is
not yet released. ``doppler_sched_hold_valid`` pulses one cycle after the
oldest unreported context has both its feed and its extraction done, with
``doppler_sched_hold`` carrying the tile's tag and the larger count.

In the angle engine placement counts the write cycles of each item and hands
the count on with the placed item. ``angle_sched_hold_valid`` pulses in the
cycle after an item enters the azimuth feeder, with ``angle_sched_hold``
carrying the head, the slot, a bit that marks a cell with data, and the larger
of the write cycles and the item's azimuth beats. The Doppler counts are 16
bits and saturate. Reports of one engine leave in the order in which the jobs
were accepted.

Range FFT
---------

Each of the two range pipelines (``sfr_range_pipe``) multiplies the ingest
beat by its window, transforms the job in the shared FFT core ``sfr_fft`` and
rounds the result to 16 bits. The pipelines never stall. A beat offered by
ingest is always taken, and the cube writer must take every output beat in
the cycle it is offered.

FFT core
~~~~~~~~

The core is a radix-2\ :sup:`2` multipath delay-feedback pipeline with four
lanes. Input beat ``t`` carries samples ``4t`` to ``4t+3`` in lanes 0 to 3, so
every butterfly whose span is 4 samples or more pairs two samples on the same
lane. Each lane therefore runs a chain of single-path delay-feedback stages,
one per span ``S = 2^i`` from ``2^(MAX_LOG2-1)`` down to 4, with a feedback
delay of ``S/4`` beats. The four lanes share one delay line per stage. A
cross-lane unit then performs the last pair (spans 2 and 1), which needs no
twiddle.

Hardware stage ``i`` works on a job of size ``2^m`` only when ``i < m``, and it
then performs job stage ``s = m - 1 - i``. The scale bit and the saturation
flag of hardware stage ``i`` are mapped to job stage ``s`` at the core's input
and output. A stage that is not used by the job still delays the beats by its
full feedback delay, so every job sees the same latency and jobs of any sizes
can follow each other without an idle cycle.

Stages of odd ``i`` are the first butterfly of a pair and multiply the last
quarter of each block by ``-j``. Stages of even ``i`` are followed by a
twiddle multiplier with ``L = 4S``. It applies ``T(L, n3 (k1 + 2 k2))`` as the
pair twiddle. When ``i = m - 1`` with ``m`` odd, the same stage is the radix-2
stage of the job, and its twiddle ``T(N, p)`` equals ``T(2N, 2p)``. That is
the pair formula with ``k1 = 0``, which always holds for that stage because
the job has no sample position at or above ``N``.

Each lane of each multiplier has its own twiddle ROM, addressed by
``{k1 + 2 k2, beat bits below the span}``. The ROM forms the exponent
``e = (k1 + 2 k2)(4 u + lane)``, folds it onto the first octant
``m`` in ``[0, L/8]`` and reads the rounded magnitudes of ``cos`` and ``sin``
of ``2 pi m / L`` from one of three tables chosen by the low bits of ``m``
(odd, 2 mod 4, 0 mod 4). It then swaps the two by octant and negates them by
quadrant, and registers the result, all in the cycle that the full table
took before. The largest table holds 64 entries of 34 bits. The tables are
generated by ``rtl/fft/gen_twiddle.py`` with the rounding of the interface
specification, and the script checks that the fold gives exactly the value
``T(L, e)`` of that rounding for every address of every lane before it
writes them.

.. list-table:: Pipeline registers
   :header-rows: 1

   * - Block
     - Cycles
     - Registers
   * - Core input
     - 1
     - Beat index, size and scale bits by hardware stage
   * - Stage of odd ``i``
     - ``2^(i-2) + 2``
     - Feedback delay, sum and difference, ``-j`` and output
   * - Stage of even ``i``
     - ``2^(i-2) + 6``
     - Feedback delay, sum and difference, operands and ROM, two product
       stages, rounding sum, saturation
   * - Cross-lane pair
     - 4
     - Two butterflies of two registers each
   * - Core output
     - 1
     - Job saturation flags, markers and data

The core's ``LATENCY`` is the sum of these rows, from input beat to the same
output beat.

.. list-table:: Core latency
   :header-rows: 1

   * - ``MAX_LOG2``
     - Use
     - ``LATENCY`` (cycles)
   * - 10
     - Range, full build
     - 293
   * - 9
     - Doppler
     - 163
   * - 8
     - Range, 256-point build
     - 93
   * - 6
     - Azimuth
     - 37
   * - 4
     - Elevation
     - 17

The core supports ``MAX_LOG2`` from 3 to 10 and job sizes from 4 points to
``2^MAX_LOG2``. ``in_log2`` and ``in_scale`` are sampled with ``in_first``. A
job must hold ``in_valid`` high on every beat from ``in_first`` to ``in_last``.
``out_sat`` is zero except on the last output beat of a job, where bit ``s``
is the saturation flag of job stage ``s``. Bits at and above the job's
``log2`` are zero. A ``-j`` rotation that saturates counts for the first stage
of its pair, and a twiddle for the stage it follows.

The feedback delay lines hold data and beat position without reset. Each has
a fill counter that is reset and masks the delayed valid flag until every
entry has been written once after reset, so no output appears from stale
contents. Delays of 15 beats and more use ``sfr_ram_1r1w``, and shorter ones
use flip-flops. A delay word is 160 data bits plus ``3 MAX_LOG2 + 5 + TAG_W``
bits of position, scale and saturation state (229 bits in the range
pipelines), and the full-size range core holds 236 words in RAM.

Range pipeline
~~~~~~~~~~~~~~

.. list-table:: Range pipeline timing
   :header-rows: 1

   * - Step
     - Cycles
   * - Input register
     - 1
   * - Window product, two stages
     - 2
   * - Window rounding to 20 bits
     - 1
   * - FFT core
     - ``LATENCY``
   * - Output rounding to 16 bits
     - 1

An output beat leaves ``LATENCY + 5`` cycles after its input beat, which is
298 cycles in the full build and 98 cycles in the 256-point build. The output
beat carries the job header unchanged and its ``beat`` field counts from 0
within the job.

With the last output beat of a job the pipeline pulses
``range_sched_done_valid`` with the job's head. In the same cycle it pulses
``range_sat_valid`` if any flag of the job is set. ``range_sat.stages`` then
holds the FFT stage flags in bits 0 to 9 and the output rounding flag in bit
10.

Each pipeline counts the jobs of every head and slot from the cycle their
first beat is offered by ingest until the cycle their last beat is offered to
the cube writer. ``range_sched_busy[h][s]`` is registered and is set from the
clock edge that takes the first beat until the clock edge after the last beat
has been offered. The two pipelines' vectors are combined by OR.

Verification
~~~~~~~~~~~~

``make -f dv/fft/fft.mk test BUILD=build/fft`` runs the core at
``MAX_LOG2`` 10, 9 and 4 and both range pipelines from random initial state
with two seeds. Every output beat is compared bit-exactly with the reference
model, and its latency and markers are checked. The core outputs of
near-full-scale jobs with every stage scaled are compared with NumPy's FFT.
Before the first job each core receives one single-bit injection for group
17. Every delay line of eight entries or more must then report exactly one
corrected read, the shorter ones (flip-flops) none, and no line may report
an uncorrectable read. The range pipelines must report nothing, since no
injection reaches them.

.. list-table:: Measured results
   :header-rows: 1

   * - Quantity
     - Target
     - Measured
     - Make target
   * - Range FFT SQNR, 1,024-point tone at bin 137, 0.95 of full scale,
       window 32767
     - 66.0 dB
     - 92.9 dB
     - ``make -f dv/fft/fft.mk test``

The tone sits exactly on a bin, so the reference has almost no energy
outside it. A tone between bins spreads over all bins, and the 16-bit output
rounding then dominates the error. That case has not been measured.

Angle engine
------------

The angle engine (``sfr_angle``) turns each item it takes from detection into
exactly one message to point output. Items pass six stages in the order they
were accepted, so messages of every head leave in acceptance order. Each stage
holds its own item while the next one works on the previous item, and the
azimuth transforms of one cell run while the next cell is gathered and
calibrated.

.. list-table:: Stages
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - Gather
     - ``sfr_angle_gather``
     - Input queue, snapshot lookup, VC address, bursts, gather buffer,
       read-data routing
   * - Placement
     - ``sfr_angle_place``, ``sfr_angle_tables``, ``sfr_angle_grid``
     - Calibration and geometry tables, two channels per cycle through the
       calibration product, grid banks and their occupancy
   * - Azimuth
     - ``sfr_angle_azimuth``
     - Row feeder, azimuth FFT, row spectra, power sums, running peak
   * - Elevation
     - ``sfr_angle_elevation``, ``sfr_angle_elevation_peak``
     - Neighbour and column reads, elevation FFT or the size-1 and size-2
       transforms, then (in the second module) power, running peak,
       neighbour powers and the join with the item fields
   * - Interpolation
     - ``sfr_angle_interp``, ``sfr_angle_divider``
     - Two restoring dividers, SNR code, record packing
   * - Output
     - ``sfr_angle``
     - Output queue, frame-done report, busy vector

Items
~~~~~

``angle_sched_ready`` is registered. It is high while the input queue of 8
items holds at most 4, so up to 4 items can be on their way from a pop to
``detect_angle_valid``. With pops never in two consecutive cycles, this covers
a delay of up to 6 cycles from the pop to the cell. A cell that arrives while
the queue is full is an error that the checker reports.

Settings are read from ``sched_snap[head][slot]`` once, when the gather stage
takes the item, together with ``sched_slot_frame``. An item whose epoch
differs from ``sched_slot_epoch`` at that moment is stale and issues no reads.
An item that is cut while it issues its bursts (see `Gathers`_) is stale as
well. Stale items and frame-end markers carry no data, and placement reads
nothing for them. They still pass every stage in order, and each crosses the
azimuth and elevation cores as one 4-point dummy beat, which costs one cycle
per core.

Gathers
~~~~~~~

The byte address of a cell's first channel is
``cube_base[slot] + (tile(r) R_t N_c N_rx + ((r mod R_t) D' + d') N_tx N_rx) 4``
with both products registered twice. The gather covers every 32-byte beat
that holds one of the cell's ``N_tx N_rx`` channels, at most 25 beats, split
into bursts of at most 16 beats that end at the next 4 KB boundary. Each
burst is issued only if the item's epoch still matches.

An item whose epoch changes before its last burst is issued is cut. The gather
marks it stale and passes it on at once without data, and its slot is never
marked issued, so placement never finds the slot full, reads it or releases
it. The slot stays busy until the beats of the bursts already issued have
arrived, because the head's burst queue still routes them into it. The gather
frees the slot itself in the cycle after the last of them arrives, or in the
cycle after the item is passed on when none was issued. An item whose epoch
changes after its last burst was issued is not cut. Its slot fills and is read
as usual, and point output discards the message by its epoch. The gather's
bound checker asserts that a cut slot is never marked issued or full
(``a_cut_not_issued``), never read or released by placement
(``a_cut_not_read``, ``a_cut_not_released``), and freed in the cycle after its
beats are in (``a_cut_freed``).

The gather buffer has four slots of 32 beats, one per cell, and a cell is
issued only when a slot is free, so read data never waits. Even and odd beats
sit in separate RAMs, which lets placement read two channels that straddle a
beat boundary in one cycle. Read data of different heads may interleave. Each
head has a queue of the slots of its outstanding bursts, and ``rdat.head``
selects the queue. The fabric must return every requested beat, with ``last``
on the last beat of each burst, also for local error completions. Data with
``err`` set is used as it is, and the head's abort then makes the item's
message stale.

Calibration and placement
~~~~~~~~~~~~~~~~~~~~~~~~~

The calibration and geometry tables of each head and bank hold 192 entries,
split into even and odd channels (``4 x 2 x 96`` words per RAM). A table write
with an entry address of 192 or more, or a head beyond ``NUM_HEADS``, is
ignored. The tables cannot be read back.

Placement waits until the item's slot is complete and a grid bank is free,
then reads two channels per cycle. The product ``VC x C`` has two register
stages, followed by the rounding sum and the saturation to 20 bits. The grid
has two banks of ``16 x 64`` positions in four lane RAMs, one per column
modulo four, so that the feeder reads one row beat per cycle. When both
channels of a pair go to the same lane, the second is written one cycle
later, which costs one cycle per such pair. Channels are written in
increasing ``v``, so the higher ``v`` wins a shared position. An occupancy
bit per position is cleared when placement takes a bank, and positions
without a channel read as zero.

Azimuth
~~~~~~~

The feeder sends the occupied rows of a bank in increasing row order, one
beat per cycle, with no gap between rows or between cells. It takes the next
item only while it holds an output credit and, for an item with rows, a free
spectra bank. The core output of every row is written to the spectra RAM
(two banks of ``16 rows x 16 beats x 160 bits``) for the elevation input.
Each lane rounds the output to 16 bits and squares it in two stages, and the
row sums accumulate per bin. During the last row the final sums go to a small
RAM for the neighbour reads, and the peak is found by a compare over lane
pairs, then the beat, then the running maximum. Bins are compared by their
natural index, so the lowest bin wins a tie.

Elevation
~~~~~~~~~

For each item the elevation stage reads the two azimuth neighbours, then the
value at the azimuth peak of each occupied row, and releases the spectra bank.
Sizes of 4 to 16 points go through the elevation core. Sizes 1 and 2 are
computed in the stage (the identity, or one butterfly with ``el_scale[0]``
and a unit twiddle) and ride a dummy beat through the core, so the order is
kept. An item with no occupied row gets zero in both dimensions, which is
also what the algorithm gives for an empty grid. The column powers of the
last two items are held, so that the neighbour lookup of one item does not
race the next item.

Interpolation and records
~~~~~~~~~~~~~~~~~~~~~~~~~

Both dividers compute ``q`` with one quotient bit per registered stage. A
first compare sets ``q = 32`` when ``|num| 64 >= 32 |den|``, and five
restoring steps give the smaller quotients. The SNR code is computed beside
them. A marker message carries ``frame_end = 1``, the marker's ``excess``,
and a record with type 2, the head and the frame number. A stale point item
carries a point record built from zero data, which point output discards.

``angle_sat_valid`` pulses when the record of a point with data is built and
any flag of the cell is set. ``angle_sat.stages`` bit ``s`` is the OR of
azimuth stage ``s`` over all rows and elevation stage ``s``, and bit 10 is the
saturation of the 16-bit rounding of ``A`` or ``E``. Markers, items that
were stale when gathered and cut items report nothing.

Output, frame done and busy
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Messages wait in an output queue of 8. The feeder reserves a place for every
item it starts, so the stages behind it never stall. ``angle_output_valid``
and ``angle_output_msg`` come from the queue and hold while not taken.

``angle_sched_frame_done_valid`` pulses in the cycle after point output takes
a marker message, with the marker's tag, when the marker's epoch still
matches ``sched_slot_epoch``. Every gather of the marker's slot and epoch
has returned by then. The message of a cut item can be taken before its
reads return, so its slot is kept from draining by ``fabric_sched_busy``
rather than by ``angle_sched_busy``. A stale marker is answered by its
message but gives no frame-done pulse.

Each head and slot has an item count, raised when ``detect_angle_valid``
delivers an item and lowered when point output takes its message.
``angle_sched_busy[h][s]`` is the registered result of the count after each
clock edge. ``sched_head_purge`` needs no action in the engine.

Throughput
~~~~~~~~~~

At ``N_az = 64`` a cell with ``R`` occupied rows holds the azimuth core for
``16 R`` cycles, and placement needs ``N_tx N_rx / 2`` cycles plus one per
lane conflict. With 8 rows and 192 channels the azimuth core is the limit at
128 cycles per cell. The four gather slots let gathers run up to three cells
ahead of placement, so a read latency of up to about 3 x 128 cycles should be
hidden. That bound is derived from the design and has not been measured, since
the testbench returns gathers after 30 to 90 cycles.

Verification
~~~~~~~~~~~~

``make -f dv/angle/angle.mk test BUILD=build/angle`` runs the engine alone
from random initial state with assertions on, with the FFT core, the bound
checkers in ``dv/checkers/sfr_angle*_checker.sv`` and the FFT core checker.
``dv/angle/gen_angle_case.py`` writes the items, the tables and the cube
words, and takes every expected record and saturation mask from the
reference model (``angle_of_cell`` and the record packing). The testbench
emulates the scheduler pops, returns gathers after 30 to 90 cycles, and
compares every message, saturation report and frame-done pulse in order.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Case
   * - ``throughput``
     - 80 cells of 192 channels at ``N_az = 64`` and 8 rows over four heads,
       then one marker per head and slot. Output always ready
   * - ``reset``
     - Mixed case with a core reset after 20 messages, then the whole case
       again from the first cycle after reset
   * - ``mixed``
     - Four heads with 192, 15, 40 and 128 channels, ``N_az`` 64, 16, 32
       and 64, ``N_el`` 8, 2, 1 and 16, disabled, shared and outside
       geometry entries, one head whose channel pairs always share a grid
       lane, about 8% stale items, random backpressure on the requests, the
       pops and the output
   * - ``mixed_free``
     - The mixed case without backpressure
   * - ``abort``
     - The mixed case with the epoch of head 3, slot 1 advanced in
       mid-traffic. That slot's point records must be either the model's
       record or the record without data, its marker must give no
       frame-done pulse, and the checker requires every newly raised request
       to carry a current epoch
   * - ``abort_sweep``
     - 96 cells of the mixed case. The epoch of head 0, slot 0 advances once
       for each of 14 of its items: alternately when the item's first burst
       is accepted, and 2 to 14 cycles (in steps of 2) after the item is
       popped into an empty engine. An item whose beats were all requested
       must give the model's record and saturation report. Any other item
       must give the record without data and no report. The test fails
       unless at least one item was cut after some of its bursts and at
       least one issued no burst

.. list-table:: Measured results
   :header-rows: 1

   * - Quantity
     - Target
     - Measured
     - Make target
   * - Cycles per cell sustained at ``N_az = 64``, 8 rows, 192 channels
     - 200
     - 128
     - ``make -f dv/angle/angle.mk test``

The tests do not cover read data with ``err`` set, a full input queue, or
``NUM_HEADS`` below 4, and they measure throughput only with geometries
whose channel pairs never share a grid lane.

Cube writer
-----------

The cube writer (``sfr_cube_writer``) collects each head's range output in
that head's chirp buffer memory, puts it in natural order and writes one
segment per Doppler tile into the slot's cube buffer, as the interface
specification describes.

.. list-table:: Blocks
   :header-rows: 1

   * - Module
     - Work
   * - ``sfr_cube_head``
     - Chirp buffer slots of one head, their states, the admission room flag
       and the head's busy bits
   * - ``sfr_cube_segment``
     - Segment and burst generation of one head, oldest complete chirp first
   * - ``sfr_cube_reader``
     - Reads each burst's samples out of the chirp buffer, forms beats and
       records the lanes of each burst's first and last beats
   * - ``sfr_cube_wqueue``
     - Write data queue (RAM), request queue, retirement of stale requests

Chirp buffer slots
~~~~~~~~~~~~~~~~~~

Each head has eight RAMs, room for two of the largest chirps. Each RAM is
cut into four slots of ``RANGE_FFT_SIZE x RX_NUM / 16`` words, rounded up to
a power of two so that a slot starts at a fixed address bit and a wide chirp
runs on into the next slot for any ``RX_NUM``. A chirp that fits in one slot
(``N x N_rx <= RANGE_FFT_SIZE x RX_NUM / 2``) uses slot ``c mod 4``. A
larger chirp is wide and uses slots ``2 (c mod 2)`` and ``2 (c mod 2) + 1``.
Because ``N_c`` is a multiple of 4, the slot sequence runs on across frame
boundaries. A new frame after a dropped one restarts at slot 0, and the
dropped frame's buffers are stale and are freed first.

The head counts the slots reserved by chirps whose first channel-chirp has
been dispatched but has not yet reached the cube writer. It learns the chirp
boundaries from the dispatches themselves: a dispatch starts a new chirp when
its tag differs from the previous one or the previous chirp has had all its
``N_rx`` channel-chirps. The room flag is high when the open chirp of a live
frame has channel-chirps left, or when the slots held and reserved leave two
free. Slots are freed in chirp order because the generator always takes the
oldest complete buffer, so a count is enough to guarantee that the chirp's
own slot is free when its output arrives. A head can therefore hold three
small chirps or two wide ones, and a frame's first chirp is admitted like any
other.

Write queue and stale requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A burst is requested once all of its beats are in the 64-beat write data
queue. Requests wait in a 16-entry queue, oldest first over all heads. The
request at the head of the queue is offered to the fabric only while its
slot's epoch is live and the head is not purged. A request whose slot went
stale before it was offered is retired instead, once the data of every
earlier request has left. Retiring counts it off the slot's queued requests
for the drain, and its beats are then discarded from the front of the data
queue, up to 16 cycles in which the writer offers no request and no data. A
request that was already offered when the epoch changed is held until it is
accepted, as the fabric requires, and is counted as issued.

The data queue stores each beat's data alone. Every accepted request pushes
its length into a 16-entry flop FIFO, and the beat counter marks the last
beat of the burst at the front of that FIFO, so a double error in the queue
can never cut or stretch a burst. A request is offered only while this FIFO
has room. Point output's beat buffer does the same with a 16-entry FIFO of
burst lengths, which it counts as the packer writes the beats. There a beat
leaves only once its burst's length is in the FIFO, because a fabric may take
write data before the request. The beat buffer holds data alone. The FIFO
entry also keeps the first beat's lower half enable and the last beat's upper
half enable, and every other half of the burst is enabled, which the point
output checker asserts on the packer's writes.

Strobes are kept out of the cube writer's data queue in the same way. A
segment is contiguous in the cube, so inside a burst only the first and the
last beat can be partial, and every strobe is set or clear for a whole
sample. The reader records the sample lanes of a burst's first and last beats
in the request, and the request carries them through the request queue into
the length FIFO. At the front of that FIFO a beat's strobes are all set,
masked by the first lanes on beat 0 and by the last lanes on the last beat
(both on a burst of one beat).

The reader forms each beat from two neighbouring rows of eight samples when
the segment does not start on a row boundary. At a segment that starts or
ends in mid-beat, the first or last row it would read can lie outside the
chirp, in words that may never have been written. The reader skips the
chirp buffer read of any row that holds none of the segment's samples, so
such a word never raises a false ECC report. The lanes taken from a skipped
row are outside the strobes.

.. list-table:: RAM bits of the full build
   :header-rows: 1

   * - Storage
     - Bits
   * - Chirp buffers, 4 heads x 8 RAMs of 4,096 x 32
     - 4,194,304
   * - Write data queue, 64 x 256
     - 16,384

The request queue (16 entries), the length and lane FIFO (16 entries of 20
bits) and the response-order queues (32 entries of one bit per head) are
flip-flops.

Doppler engine
--------------

The Doppler engine (``sfr_doppler``) takes one tile at a time from the
scheduler, reads it from the cube, transforms every (range bin, RX) column
over the chirps and writes the virtual-channel data back into the same tile
region. On the way it sends one NCI row per range bin to detection. The
reads of the next tile, the transform of the current tile and the write-back
of the previous range bins all run at the same time. The engine is built from
the blocks below.

.. list-table:: Blocks
   :header-rows: 1

   * - Module
     - Work
   * - ``sfr_doppler``
     - Request port sharing, bin table, merges of the RAM reports
   * - ``sfr_doppler_ctx``
     - Job acceptance, tile contexts, busy vector
   * - ``sfr_doppler_setup``
     - Tile settings from the slot snapshot
   * - ``sfr_doppler_hold``
     - Hold time of every tile, reported in acceptance order
   * - ``sfr_doppler_reader``
     - Tile read bursts and the position of every read beat in the tile
   * - ``sfr_doppler_tilebuf``
     - Two tile buffers, written a beat at a time and read a column beat at a
       time
   * - ``sfr_doppler_feed``
     - Column sequencer, Doppler window table, window multiply, FFT core
   * - ``sfr_doppler_colout``
     - Output rounding, spectrum ring writes, band power accumulation over
       RX, saturation flags of the tile
   * - ``sfr_doppler_xbuf``
     - Spectrum ring holding the rounded ``X`` of the range bins in flight
   * - ``sfr_doppler_search``
     - Band power ring, band vectors, shift ring, NCI queue and output
   * - ``sfr_doppler_eval``
     - Empty-band metric of every shift, chosen shift, NCI power
   * - ``sfr_doppler_vcgen``
     - VC extraction in write-back order and packing into beats
   * - ``sfr_doppler_writer``
     - Beat queue, write bursts, entry of tiles into the park
   * - ``sfr_doppler_park``
     - Write-back park: beats and bursts of a head whose write room stays
       clear
   * - ``sfr_doppler_fence``
     - Write responses per head, fence queues, fences

Tiles and contexts
~~~~~~~~~~~~~~~~~~

A tile occupies one of four contexts from acceptance until it retires. The
contexts are allocated in ring order, and every block works through them in
that order. ``doppler_sched_ready`` is registered and is high when the next
context in the ring and the next of the two tile buffers are both free. At
acceptance the engine copies the settings it needs from
``sched_snap[head][slot]`` into the context, which takes six cycles, and it
never looks at the snapshot again. The tile base address is
``cube_base[slot] + tile x R_t x N_c x N_rx x 4`` as in the interface
specification.

A context retires in the cycle in which all of these hold:

* its reads are finished (every beat has returned, or the tile is abandoned
  and the reader has handed its missing beats to the head's read discard
  count, see `Reads and tile buffers`_),
* its columns have been fed or the tile was skipped,
* its last NCI cell has been taken or dropped,
* its VC extraction is done,
* every write burst of the tile has been issued (or the tile is abandoned, or
  has entered the write-back park), and every beat of it has left the beat
  queue, sent to the fabric, moved into the park or dropped.

A context never waits for a write response or a fence. When the last burst
of a tile that is not abandoned is issued, the tile's entry enters its head's
fence queue (see `Write responses and fences`_), which sends the fence later.
The ring, the tile buffers and the beat queue are therefore free of a tile
once its data has left, whatever its head's memory does with the responses.

``doppler_sched_room[h]`` is a registered room flag per head (see `Room
flags`_) that keeps every tile of a head within what the write-back park
(see `Write-back park`_) can hold. ``V[h]`` is the sum of the VC regions of
the head's tiles in the contexts, each counted as ``TILE_SIZE / 8`` beats (the
largest region) from its acceptance until its setup is done and as its
``vc_beats`` after that. The flag is high when, after the acceptances up to
the previous cycle, ``V[h] + TILE_SIZE / 8 <= PARK_BEATS`` and the park does
not belong to ``h``. It is high for every head after reset. The scheduler
admits a tile of ``h`` only while the flag is high, beside
``doppler_sched_ready``.

A head therefore holds at most three contexts with tiles of the largest
region, and all four with smaller ones, for example tiles of 512 feed cycles
whose regions are at most 256 beats. The flag refuses a fourth tile only when
three tiles of the head hold more than 4,096 beats of VC region together,
which needs regions above 1,365 beats and so tiles of at least 2,732 feed
cycles (a region is at most one eighth of its tile's samples). The fourth
tile also waits for a tile buffer, which the second of the three frees at the
end of its feed, at least 2,732 cycles after the first tile's feed. The flag
therefore delays no admission beyond the tile buffers while the first tile
retires within 2,732 cycles of its last column, which is the transform's,
extraction's and write-back's latency. That latency is not stated in this
document.

``doppler_sched_busy[head][slot]`` is set from the clock edge that accepts a
tile of the slot until the edge after the last context of that slot retires,
the last park descriptor of that slot leaves and the last fence queue entry
of that slot leaves. Read beats that the engine
still discards for a head are not in the vector, because the fabric's own
``fabric_sched_busy`` covers every outstanding transaction of the slot.

Reads and tile buffers
~~~~~~~~~~~~~~~~~~~~~~

One tile is read at a time, as consecutive 16-beat bursts in address order.
The next tile starts reading when all read data of the previous one has
returned. A tile buffer is reserved for the whole tile at acceptance, so
every read has room for its data. Read data is written at the rate it
arrives, up to one beat per cycle. The reader issues a tile's bursts as
fast as the fabric takes them, while ``fabric_doppler_rd_room`` of the tile's
head is set, and the fabric's per-head cap of 16 reads limits how many of them
are outstanding. The engine's port offers a read only while the head's room
bit is set, so a read that it offers is always taken.

The reader tells the tiles' read data apart by the head in ``rdat.head``.
Each head has a read discard count of 12 bits, zero after reset. When the
tile being read is abandoned, the reader stops issuing (a request already
offered stays offered until the fabric takes it) and, once no request is
offered, finishes the tile at once. The beats that the tile's issued bursts
still owe are added to the head's discard count in that cycle, and the next
tile starts reading in the cycle after. A beat of head ``h`` that arrives
while ``h``'s discard count is above zero is dropped and decrements the
count. Otherwise it belongs to the tile being read, whose head it must match
(the bound checker asserts this). Beats of one head return in request order,
so a head's owed beats always arrive ahead of the beats of a later tile of
that head. The beats that a tile owes are those of its requests that the
fabric has taken, granted or not, and never more than the tile's own 2,048
beats. The count is as wide as a tile's beat count and the head's later
tiles are stale, so it never wraps (the bound checker asserts this). A read
request that the fabric refuses after the head's response limit has fired
is completed locally with ``len + 1`` beats, which count as owed beats like
those of any other issued burst.

A tile that is not abandoned keeps the reader and its tile buffer until its
last beat has arrived. The feed takes tiles in ring order and a tile is fed
only when its reads are complete, so late read data of one head hold the
feed of every later tile. `Cost of a late head`_ bounds this wait.

Each tile buffer holds 32 RAMs, one per pair of chirp modulo 4 and column
modulo 8, where the column is ``r x N_rx + rx``. A chirp row is padded to
``R_t x 2^ceil(log2 N_rx)`` samples, which always fits because the tile
height is derived with the same rounding. A read beat covers at most two
chirp rows, so its eight samples land in eight different RAMs, and the four
chirps of one column beat come from the four chirp banks.

Column transform
~~~~~~~~~~~~~~~~

Columns are fed in the order range bin, then RX, one beat of four chirps per
cycle, with no idle cycle between columns, between range bins or between
tiles whose reads are complete. The reader reports a tile's reads complete in
the cycle its last beat arrives, and the feed takes the report in that same
cycle. A tile therefore follows the one before it directly when its last beat
arrives no later than the last feed cycle of that tile. The buffer write of
the last beat lands two cycles later, which is safe because that beat holds
only the last two chirp rows, and the feed reaches them no earlier than the
eighth cycle of the tile. The Doppler window table has one RAM per
lane so that single coefficients can be written. It is indexed by head,
bank and chirp, and the bank comes from ``bank_doppler_win`` of the tile. The
window product is rounded and saturated to 20 bits and fed to ``sfr_fft``
with ``MAX_LOG2`` equal to ``log2(DOPPLER_FFT_SIZE)``. Note that the core's
latency is that of its largest size, so small columns spend most of their
time in the core.

The output is rounded to 16 bits. The rounded spectrum goes into the
spectrum ring, and ``|X|^2`` is accumulated over the RX of the range bin in
an accumulator RAM indexed by output beat. The last RX writes the sum into
the band power ring instead.

Rings and admission of a range bin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A range bin holds space in three rings from the cycle its first column
enters the transform until the block that reads the space is done with it.
The feed starts a range bin only when all three have room and the bin table
has a free entry, because the transform itself cannot stop.

.. list-table:: Rings
   :header-rows: 1

   * - Ring
     - Size (full build)
     - Space per range bin
     - Released by
   * - Spectrum ring, 16 RAMs
     - ``TILE_SIZE`` samples
     - ``2^ceil(log2 N_rx) x N_c`` samples
     - VC extraction, after its last read of the bin
   * - Band power ring, 4 RAMs of 36 bits
     - ``DOPPLER_FFT_SIZE`` entries per RAM
     - ``N_c / 4`` entries per RAM
     - Shift search, after its last read of the bin
   * - Shift ring
     - ``2 x DOPPLER_FFT_SIZE`` entries of 4 bits
     - ``D'`` entries
     - VC extraction, after its last read of the bin
   * - Bin table
     - 64 entries
     - One entry
     - VC extraction

The spectrum ring has 16 banks. A sample of spectrum bin ``q`` and channel
``rx`` goes to bank ``h(q) + g(rx)`` modulo 16, where ``h(q)`` is the top four
bits of ``q``. Its word is the range bin's base plus
``rx x N_c / 16 + (q mod N_c / 16)``. The four lanes of a column beat hold
bins a quarter of the spectrum apart, so they always land in four different
banks. ``g(rx)`` is ``rx``, except in pair mode (below), where channels from
``16 / B`` upwards move up by eight banks.

Shift search and NCI
~~~~~~~~~~~~~~~~~~~~

For each ``d'`` the search reads the band powers of all ``B`` bands from the
band power ring, four per cycle, so a ``d'`` takes ``B / 4`` cycles, or one
cycle for ``B <= 4``. It then evaluates four candidate shifts per cycle over
the same number of cycles, each as a masked sum of the 16 band powers
through a pipelined adder tree. The smallest metric wins, and the lowest
shift wins a tie. The NCI is the sum of all band powers minus the winning
metric. This equals the sum over the transmitter bands because the
configuration check makes the transmitter bands distinct, so every band is
either empty or holds exactly one transmitter.

A vector is held for the whole of its evaluation. When a range bin has fewer
bands than the bin before it, which happens only between tiles, the first
``d'`` of the new bin waits until the last ``d'`` of the previous bin is
evaluated, so that its vector does not replace one still in use. This costs
at most three cycles per tile.

Cells enter a 32-entry queue. The search starts a ``d'`` only when the queue
and the cells already in the pipeline leave room for it, so it simply waits
while detection holds ``doppler_detect_ready`` low. A range bin's cells are
sent in ``d'`` order, and range bins in tile order. The shift of every cell is
also written to the shift ring for the write-back.

VC write-back
~~~~~~~~~~~~~

The extraction walks each range bin in the order ``d'``, TX and RX and reads
up to eight VC samples of one ``d'`` per cycle, one per bank. A step covers
whole transmitters of the cell, or one group of up to eight RX when
``N_rx`` is 4 or more. All bands of one ``d'`` have different ``h(q)``, so the
transmitters of a step never meet in one bank except in pair mode.

.. list-table:: Extraction steps
   :header-rows: 1

   * - ``N_rx``
     - ``B``
     - Transmitters per step
     - Worst steps per ``d'``
     - Transform cycles per ``d'`` (``N_rx x B / 4``)
   * - 1
     - 8, 16
     - 8
     - 1, 2
     - 2, 4
   * - 2
     - 4, 8
     - 4
     - 1, 2
     - 2, 4
   * - 2
     - 16
     - 2, pair mode
     - 8
     - 8
   * - 3
     - 4
     - 2
     - 2
     - 3
   * - 3
     - 8
     - 2, pair mode
     - 5
     - 6
   * - 3
     - 16
     - 1
     - 12
     - 12
   * - 4 to 8
     - any
     - 1
     - ``N_tx``
     - ``N_rx x B / 4``
   * - 9 to 16
     - any
     - 1, two RX groups
     - ``2 N_tx``
     - ``N_rx x B / 4``

In pair mode two transmitters whose bands are ``B / 2`` apart would meet in
one bank, so such a pair is split over two steps. Because at most two bands
share a class, a split step is always followed by a full one, and 12
transmitters take at most 8 steps. The split flags are computed once per tile
from the band table, and the rotation by ``s*`` does not change them. With
these steps the extraction of a range bin never takes longer than its
transform, so every legal configuration writes back at four samples per
cycle. A packer joins the samples into 32-byte beats in address order. The VC
region of every tile starts on a beat boundary, so only the last beat of a
tile can be partial, and it is written with the strobes of its whole samples.

The beats wait in a beat queue of 64 beats, a RAM behind the wrapper with a
four-beat prefetch queue in front of the writer. The extraction holds a
credit for every beat it can still push. The writer issues the region as
16-beat bursts from the tile start, the last one shorter, and issues a burst
only when all of its beats are in the beat queue. Bursts never cross 4 KB
because the tile start is 512-byte aligned. The queue holds four bursts
because the configurations whose extraction exactly matches the transform
(``N_rx = 2`` or 3 with ``B = 16``) lose every cycle in which the extraction
waits for a credit, and a queue of two bursts filled while the memory held
back write data.

The reader, the writer and the park share the request port. The port offers
a raised request only while the fabric's room bit of the request's head and
pool is set (``fabric_doppler_rd_room`` or ``fabric_doppler_wr_room``). It
serves the raised requests that have room in round robin, and the request
that it offers is held until the fabric takes it. A raised request that the
port does not offer in a cycle waits, and the reader or writer may withdraw
it (an abandoned tile) because the fabric has not seen it. The fabric keeps the room of an offered request, so the port never
offers a request of a head without room.

The writer works on one tile at a time in ring order. It is done with a tile
when every burst has been issued, when the tile is abandoned and no request
of it is offered, or when the tile has entered the park and all of its beats
have been pushed by the extraction and left the beat queue. It moves to the
next context in the cycle after. Write responses never reach the writer.

Write-back park
~~~~~~~~~~~~~~~

.. note::

   The write-back park and the room flag ``doppler_sched_room`` are not in
   the RTL of this release. Until they are built, the write-back of a slow
   head waits for its write room with the tile's beats in the beat queue, and
   the engine waits with it for every head, up to ``(b / 4) x RESP_LIMIT``
   cycles for a tile of ``b`` bursts. The room that the fabric reserves for a
   taken request is built, so a request of a head at its cap does not hold
   the engine's request port.

The park (``sfr_doppler_park``) takes the write-back of a head whose write
responses are slow, so that the engine never waits for them. It holds
``PARK_BEATS`` = ``3 x TILE_SIZE / 8`` beats (6,144 beats or 192 KB in the
full build, three VC regions of the largest tile) with their strobes in one
``sfr_ram_1r1w`` with SECDED, and four tile descriptors (tag, tile index,
address of the next burst, beats not yet requested, beats not yet in the
park). It belongs to at most one head at a time, from the cycle in which a
tile enters it until its last beat has been sent or dropped. After reset it
is empty and belongs to no head. A core reset drops its contents with the
rest of the core's work.

The writer counts the cycles in which the beat queue is full, the current
tile's next burst has all of its beats in the queue and the tile's head has
its write room bit clear. A full queue means that the extraction waits for a
credit, so the count runs only while a head's write-back holds up the
engine. The count is zero after reset and restarts at zero when a burst of
the tile is issued and when the writer moves to the next tile. A tile enters
the park in the cycle after the count reaches 32 (``PARK_WAIT``), if the
park is empty. While the park belongs to head ``h``, every later tile of
``h`` that the writer reaches enters the park in the cycle after the writer
reaches it, whatever the room, so that ``h``'s bursts leave in order. A tile
enters only while a descriptor is free. From then on the writer moves the
tile's beats that belong to no issued burst from the beat queue into the
park, one per cycle, as they reach the queue's front. Beats of bursts that
the writer issued before the entry are still sent from the beat queue.

A head whose count reaches 32 while the park belongs to another head does not
enter. Its count holds, its tile waits for its room as every tile did before
the park existed, and it enters in the cycle after the park has emptied if
its room bit is still clear. A head whose write-back keeps up with the
extraction never fills the queue and never enters, whatever its latency.

The park issues the bursts of its front descriptor as 16-beat bursts, the
last one shorter, each once all of its beats are in the park and the head's
write room bit is set. With a tile's last burst it pushes the tile's fence
queue entry, as the writer does. The beats of issued bursts, from the beat
queue or the park, are sent to the fabric in the order the bursts were
taken, and the park reads its beats ahead into a four-beat queue so that a
burst's beats follow one per cycle. A descriptor leaves when every beat of
its tile has been sent or dropped.

The park cannot overflow. Its head gets no new tile while it owns the park,
and the room flag kept the VC regions of the head's tiles in the contexts
within ``PARK_BEATS`` when they were admitted, so everything of the head that
can enter fits. Each descriptor holds its tile's VC region and no more, and
the bound checker asserts that no beat is written into a full park.

The park's RAM is reported in RAM group 4 with the tile buffers and the beat
queue. Its words belong to one head at a time, but the group's error report
carries no head, so an uncorrectable error in the park is raised on the
safety line like one in the rest of the group, and the write-back of the
park's head may be wrong.

Write responses and fences
~~~~~~~~~~~~~~~~~~~~~~~~~~

Write responses and fences are tracked per head in ``sfr_doppler_fence``,
outside the context ring. The AXI ID is the client and the head, so the
Doppler engine's write responses of one head return in the order the bursts
of that head were issued, whatever the other heads' responses do. The block
keeps, for each head ``h``:

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - After reset
     - Meaning
   * - ``issued[h]``
     - 6 bits, wrapping
     - 0
     - Write bursts of ``h`` taken by the fabric
   * - ``answered[h]``
     - 6 bits, wrapping
     - 0
     - Write responses of ``h`` delivered to the engine, error or not
   * - Fence queue
     - 16 entries of tag, tile index and ``last`` (22 bits)
     - Empty
     - Tiles of ``h`` whose bursts have all been issued and whose fence has
       not been sent, in issue order
   * - ``failed[h]``
     - 1 bit
     - 0
     - A response of ``h`` had ``err`` set

When the fabric takes the last burst of a tile that is not abandoned, from the
writer or the park, the tile's entry is pushed onto its head's queue with ``last`` equal to
``issued[h]`` after that burst. An abandoned tile pushes no entry, and its
bursts still count in ``issued[h]`` and ``answered[h]``, so the later
entries stay matched. The front entry of a queue is complete when the
response that brings ``answered[h]`` to its ``last`` value has been
delivered, that is when ``last - answered[h]`` (6 bits, as a signed
number) is zero or negative. The Doppler engine has at most 8 writes
outstanding (the fabric's limit for it and point output together), so the
difference stays between -2 and 8 and never wraps.

In every cycle at most one complete front entry leaves its queue, taken
from the heads in round robin. The entry sends a fence when its epoch equals
``sched_slot_epoch[head][slot]``, its head is not purged and ``failed[h]`` is
clear. ``doppler_sched_fence_valid`` then pulses in the next cycle with the
entry's tag and tile index. An entry that does not send a fence leaves its
queue the same way. The fence of a tile therefore follows its last response
by one cycle, or by two when another head's entry leaves first, because at
most one response reaches the engine per cycle. Fences of one head leave in
issue order, which is the order in which the scheduler dispatched the
head's tiles, so each slot's tiles are fenced in order.

An error response sets ``failed[h]``, and the tiles of ``h`` still in the
contexts or the park are abandoned within two cycles as if stale. ``failed[h]`` clears in
a cycle in which ``h``'s queue is empty and ``issued[h]`` equals
``answered[h]``. The fabric makes the head fatal for the same response, so
its slots are ABORTING long before the flag clears, and the head starts
again only after its drain, when the flag is clear.

A queue entry counts in ``doppler_sched_busy`` for its slot until it leaves.
An entry leaves when its responses have reached the engine, which for a
head whose response limit has fired are the fabric's answers, given within a
few cycles of the stop. The late AXI responses themselves keep only the
fabric's busy bit of the slot, so the head's slots stay ABORTING until they
have arrived, and only the head's own write slots wait meanwhile. A response
that never arrives keeps the head's drain forever. The drain-timeout event
reports it, the other heads run on, and only a core reset, applied together
with the reset of the AXI interconnect, clears the head.

A queue cannot fill. An entry whose tile is not complete has its last burst
outstanding, and the Doppler engine and point output together never have more
than 8 writes outstanding, so a head has at most 8 such entries. Complete
entries leave at one per cycle while at most one becomes complete per cycle,
so at most two complete entries are in all the queues together. A head
therefore holds at most 10 entries. The bound checker asserts that no entry
is pushed onto a full queue. Were it ever full, the push would be lost, so
that tile would never be fenced and its slot would stay TRANSFORMING, which
stalls only the tile's own head.

Stale tiles and errors
~~~~~~~~~~~~~~~~~~~~~~

A tile is abandoned when its epoch differs from
``sched_slot_epoch[head][slot]``, when ``sched_head_purge[head]`` is high, when
read data of the tile comes back with ``err`` set, or when ``failed[head]`` of
the fence block is set by a write response with ``err``. The engine treats
all four the same way, in the contexts and in the park.

.. list-table:: Abandoned tile
   :header-rows: 1

   * - Where the tile is
     - What the engine does
   * - Reading
     - Issues no further read, finishes the tile once no request is
       offered, and adds the beats still owed to the head's read discard
       count. The tile buffer is freed when the feed skips the tile
   * - Waiting for the transform
     - Skips the tile. No column is fed and no cell or VC data is made
   * - In the transform
     - Lets the columns already fed run through, drops its cells at the NCI
       queue output and extracts no further VC data
   * - Writing back
     - Issues no further write burst, still sends the beats of bursts
       already issued, and drops the beats that were never requested
   * - Any
     - Sends no saturation event and pushes no fence queue entry, then
       retires without waiting for any response. Its outstanding
       responses and read beats are absorbed per head as above, and the
       fabric's busy bit keeps its slot until they have arrived
   * - In the park
     - Issues no further burst, still sends the beats of bursts already
       issued, and drops its other beats and the beats that reach the beat
       queue later, one per cycle. The descriptor leaves when its last beat
       has been sent or dropped
   * - In the fence queue
     - The entry waits for its responses and leaves without a fence

A cell that is already offered to detection stays offered until it is
taken, so detection sees at most one cell of a tile after it went stale.
An abandoned tile costs at most the rest of its transform, about one tile of
engine time.

An offered request is never withdrawn. An offered request of a head whose
transactions are late can find no slot of the head free, because the late
transactions hold them. Once the head's response limit has fired, the memory
fabric refuses every request of the head and completes it locally, so the
request is taken without waiting for a slot and the reader or the writer
moves on. The refused request's completion is counted like any other
response (one write response, or ``len + 1`` read beats).

Cost of a late head
~~~~~~~~~~~~~~~~~~~

The engine is shared, and its reads, feed and write-back each work on the
tiles in ring order. A tile whose memory traffic waits therefore stops the
engine for every head until the wait ends, whoever owns the tile. This
section bounds that wait. ``L`` is the memory fabric's response limit
(``RESP_LIMIT``): when the oldest transaction of an AXI ID has not been
answered ``L`` cycles after the later of its grant and the completion of the
transaction before it, the limit fires, the head becomes fatal and the
fabric refuses its further requests. The head's purge reaches the engine
within 8 cycles of the limit firing.

.. list-table::
   :header-rows: 1

   * - The head's memory
     - What waits
     - Bound on the wait of the other heads' tiles
   * - Write responses late beyond ``L``
     - The writer, at the fabric, for the head's next write slot once the
       head has its cap of writes outstanding. The beat queue fills, the
       extraction and then the feed stop
     - ``L + 8`` cycles after the start of the oldest late burst's wait (its
       grant, or the completion of the head's burst before it), then the
       tile is abandoned, the writer's offered request is completed locally,
       its queued beats are dropped at one per cycle (at most 64), and the
       engine runs on. It happens once, because the head is then halted
   * - Read data late beyond ``L``
     - The reader and the tile's buffer until the beats arrive, and the
       feed of every later tile
     - ``L + 8`` cycles after the start of the oldest late read's wait, then
       the tile is abandoned, finished at once and skipped, and the reads of
       the next tile start. Once per fault, as above
   * - Write responses slower than the write-back, late or not
     - The writer, for at most ``PARK_WAIT`` cycles with the beat queue full,
       then the head's tiles wait in the park for its own responses, and its
       next tile waits for the park to empty
     - ``PARK_WAIT + 8`` = 40 cycles for a tile that enters the empty park,
       after which the beat queue drains into the park at one beat per
       cycle. Later tiles of the head enter without waiting. The head's turns
       idle while it gets no tile, and only its own frames are late
   * - Read data late but within ``L``
     - As for read data late beyond ``L``, for as long as the data take
     - While the limit does not fire, each transaction of the head completes
       within ``L`` cycles of the completion before it. A tile's ``m`` read
       bursts, 16 at a time, then hold the engine at most
       ``ceil(m / 16) x L`` cycles (``8 L`` for a full CI tile with
       ``m = 128``). The wait is not charged to the head, because waits are
       never counted in a hold time. This is not contained (see below)
   * - Responses that never arrive
     - Nothing in the engine after the stop, because the fabric answers the
       head's outstanding transactions with ``err`` set. Only the head's
       slots of the fabric and its drain wait
     - As for responses late beyond ``L``. The head stays DRAINING, the
       drain-timeout event is reported, and only a core reset with the
       interconnect reset clears it

After the abort no shared resource of the engine waits on the head: its
contexts retire, its tile buffers are freed, and its responses are counted
in its own fence queue and discard count. Once the limit has fired these
responses are the fabric's answers (read beats and write responses with
``err`` set, given within a few cycles of the stop), and the late AXI
responses never reach the engine. A write's answer can arrive before all of
its beats have left the beat queue. It completes the fence queue entry,
whose fence is suppressed because the head has failed, and the beats still
leave in order. A wait of ``L + 8``
cycles delays the other heads' work in the engine by that much, and a frame
by more when a job then misses its turn and waits for the next round (see
"Bounds" in the interface specification). The other heads' latency can only
stay within 5% of a frame of ``T`` cycles when ``L + 8 <= T / 20``, so the
response limit must be set close to the memory's worst normal latency for
the containment of use case 3 to hold. A head whose read data are slow but
each within ``L`` slows the engine for every head while its tiles are being
read, and nothing aborts it. Software must therefore set ``L`` to the
response time that the memory system guarantees. A head's write-back keeps
the engine's rate of 4 samples per cycle only while its responses return
within 128 cycles, because a 16-beat burst leaves every 32 cycles and the
head holds at most 4 writes. A head whose write-back falls behind fills the
beat queue, goes into the park ``PARK_WAIT`` cycles later and costs the
others at most ``PARK_WAIT + 8`` cycles per entry into the empty park. A
second slow head while the park is taken waits in the writer and holds the
engine up to ``ceil(n / 4) x L`` cycles for a tile of ``n`` bursts, so the
park contains one slow head at a time.

Saturation
~~~~~~~~~~

The FFT stage flags of every column and the output rounding flag are
collected per tile. At the end of the tile's last column the engine pulses
``doppler_sat_valid`` when any flag is set and the tile is not abandoned.
Bits 0 to 8 of ``stages`` are the transform stages and bit 10 is the output
rounding.

Timing at the ports
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - ``doppler_sched_ready``
     - Registered. Low from the cycle after an acceptance that takes the
       last free context or tile buffer
   * - Transform time of a tile
     - ``R_t x N_rx x N_c / 4`` cycles, 4,096 for a full tile
   * - First NCI cell of a range bin
     - About ``LATENCY`` of the core plus 20 cycles after its last column
       has entered the core
   * - Fence
     - One cycle after the tile's last write response, or two when another
       head's fence goes first
   * - Requests
     - Reads are 16 beats. Writes are 1 to 16 beats, all beats queued before
       the request is offered

Storage
~~~~~~~

.. list-table:: RAM bits of the full build
   :header-rows: 1

   * - Storage
     - Bits
   * - Tile buffers, 2 x 32 RAMs of 512 x 32
     - 1,048,576
   * - Spectrum ring, 16 RAMs of 1,024 x 32
     - 524,288
   * - Band power ring, 4 RAMs of 512 x 36
     - 73,728
   * - Accumulator, 4 RAMs of 128 x 36
     - 18,432
   * - Doppler window table, 4 RAMs of 1,024 x 16
     - 65,536
   * - Shift ring, 1,024 x 4
     - 4,096
   * - Beat queue, 64 x 266
     - 17,024

The NCI queue (32 cells), the beat queue's prefetch (4 beats), the bin
table (64 entries of 13 bits) and the fence queues (4 heads x 16 entries of
22 bits) are flip-flops.

Detection
---------

Detection (``sfr_detect``) keeps a window of NCI rows per head, tests one
cell per cycle with CA- or OS-CFAR along range and along Doppler, and queues
the detected cells of each head for the angle engine. Every setting comes from
the snapshot of the row's slot.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``sfr_detect_line``
     - Per head: frames held in the line buffer, tile reservations, room
       flag, the plan of the next row to test
   * - ``sfr_detect_seq``
     - Line buffer reads of a row, training-sum rows, hand-over FIFOs
   * - ``sfr_detect_rank``
     - Range order statistics, one list of 16 places per lane with a
       four-value merge per beat
   * - ``sfr_detect_cfar``
     - Doppler delay line, running sums, Doppler rank selection, threshold
       products, decision
   * - ``sfr_detect_push``
     - Point limit, excess count, frame-end markers, queue reservations
   * - ``sfr_detect_queue``
     - Per head: cell queue RAM with a registered, prefetched head

The rank and CFAR logic is split into child instances, so that place and
route can cut it along instances into blocks of a routable size.
``sfr_detect_rank`` holds one ``sfr_detect_rank_lane`` per lane, and
``sfr_detect_cfar`` holds ``sfr_detect_cfar_delay`` (row cursor, delay line
and stage 1), ``sfr_detect_cfar_order`` (Doppler order bits and the registered
rank) and ``sfr_detect_cfar_decide`` (differences, sums, statistics, products
and the compare), with no logic of its own.

Line buffer
~~~~~~~~~~~

The line buffer is four row banks, and each row bank is eight RAMs, one per
lane, of ``NUM_HEADS x 256`` cells of 36 bits (power and ``s*``). Row ``r``
of a frame is held in row bank ``r mod 4``. A word is eight cells of one row,
so one read of a row bank returns eight consecutive ``d'``, and the four row
banks can read four rows of the same word in one cycle. Each head owns 256
words of every row bank, used as four rings with their own write and free
pointers. A row starts on a word boundary and takes ``W = max(1, D'/8)``
words, so rows of ``D'`` of 2 or 4 leave lanes unused. Row ``r`` of a frame is
at word ``base[r mod 4] + (r / 4) x W`` of its row bank, where ``base`` holds
the four write pointers of the moment the frame's first cell arrived. A head
can hold two frames, the end of one and the start of the next, back to back
in its rings.

Cells are discarded when their epoch differs from the slot's or their head is
purged. The first cell of a frame (``range_bin`` and ``d'`` both zero) opens
the frame, and later cells must match its slot and epoch.

Room flag
~~~~~~~~~

``detect_sched_line_room[h]`` is registered from each row bank's words held
(write pointer minus free pointer), the words reserved by admitted tiles that
have not fully arrived, and the words of the next tile. The flag is high when
all four sums fit in the 256 words of a row bank. A dispatch of tile ``t``
reserves, in every row bank, the rows of ``[t R_t, (t+1) R_t)`` that fall in
it, and each arriving row releases one in its own row bank. While a frame is
partly admitted the next tile is taken to be the following tile of the same
slot, and after its last tile the first tile of either slot, whichever needs
more words. The flag is also high whenever nothing is held or reserved. A
dispatch is seen by the flag two cycles later.

The configuration check's bound ``(2 (G_r + T_r) + 1 + R_t) x D' <= 8,192``
is enough for this rule. While a row waits for its window, at most
``2 (G_r + T_r) + 1`` consecutive rows are held, and together with the next
tile they are at most ``1,024 / W`` consecutive rows. No row bank then holds
more than a quarter of them, rounded up, which is at most ``256 / W`` rows, so
one tile always fits beside them.

Rows and windows
~~~~~~~~~~~~~~~~

Rows of a head are tested in order. With ``H = G_r + T_r``, the range window
of row ``r`` is ``[lo(r), r-G-1]`` and ``[r+G+1, hi(r)]``, where

.. code-block:: text

   hi(r) = min(N-1, r + H + min(T, max(0, H - r)))
   lo(r) = max(0, r - H - min(T, max(0, r + H - (N-1))))

Row ``r`` is tested once row ``hi(r+1)`` has arrived, or the frame's last row
has, because the row also updates the training sums for ``r+1``. With range
OS the row needs only ``hi(r)``. After the row's reads are issued, the rows
below ``lo(r+1)`` are released. When range CFAR is off, ``G_r`` and ``T_r``
count as zero and each row is tested as it arrives.

Detection takes a head's next row only when the head's queue has room for
``D'`` cells beside the cells already queued and the rows already in the
datapath, and otherwise serves another head round robin. A head with a full
queue therefore never stalls another.

The queue's free count is registered from registered terms only: the cells
in the queue RAM, the cells reserved by picked rows and a cell on its way
into the queue. The reservation of a picked row is made one cycle after the
pick. The count can therefore lag by two cycles, which is safe because the
line buffer offers a head's next row no sooner than three cycles after it
handed over the last one, while its row plan settles.

Range sums
~~~~~~~~~~

The range training sum ``S_r(r, d')`` is kept as a row of sums per head
(one 8-lane word of 37-bit sums per line word, ``NUM_HEADS_MAX x 32`` words
in one RAM). For each word of row ``r`` a job reads the stored ``S_r(r)``,
hands it to the datapath and adds or subtracts the rows that enter or leave
the window on the way to ``r+1``:

.. list-table::
   :header-rows: 1

   * - Row read
     - Sign
     - When
   * - ``r - G``
     - add
     - ``r >= G``
   * - ``hi(r) + 1``
     - add
     - ``hi(r+1) > hi(r)``
   * - ``r + G + 1``
     - subtract
     - ``r + G + 1 <= hi(r)``
   * - ``lo(r)``
     - subtract
     - ``lo(r+1) > lo(r)``

Row 0 instead sums rows ``G+1`` to ``G+2T`` before these steps, and the last
row writes nothing back. A job is never started on a sum word whose update is
still in flight. A row therefore costs at most five line reads per word, and
the first row of a frame ``2 T_r + 2`` per word.

Range order statistic
~~~~~~~~~~~~~~~~~~~~~

With ``range_os`` set, a row keeps no sums. For each word of row ``r`` a job
reads all ``2 T_r`` training rows, from ``lo(r)`` up to ``r-G-1`` and then
from ``r+G+1``, or from ``r+G+1`` when ``r <= G``. The job reads in beats. A
beat takes up to four consecutive rows of one side, which always lie in four
different row banks, so the four row banks read them in the same cycle. A beat
that would run into the guard cells stops there, and the next beat starts at
``r+G+1``. Each lane holds an ascending list of 16 places, empty at the start
of the job. When a beat returns, each lane merges its up to four values into
the list in one cycle. Every new value is compared with the 16 places and with
the other new values, each list entry moves up by the number of new values
below it, and each new value lands after the entries not above it and the new
values below it. A list entry goes ahead of an equal new value, and equal new
values keep their row bank order, so every place has exactly one source and
equal values simply sit next to each other. In the cycle after the last
beat, place ``k-1`` of each lane is selected from the finished list and goes
into the range FIFO where the CA sum would go, and the job writes nothing
back. A CA sum is registered for that cycle too, so every result reaches the
range FIFO one cycle after its last read returns.

A word therefore costs ``ceil(a/4) + ceil((2 T_r - a)/4)`` beats, where ``a``
is the number of training rows below the row, which is four beats at
``T_r = 8`` away from the edges and at most five. A feed read can share no
cycle with a beat, so a row of ``W`` words costs at most ``5 W`` beats and
its ``ceil((D' + 2 H_d) / 8) + 1`` feed reads. For ``D' >= 8`` that is fewer
cycles than the ``D' + 2 H_d`` the row spends in the datapath, and the merge
takes one cycle per beat, so range OS keeps up with one cell under test per
cycle. The detection testbench's ``rate`` run measures this at 16 training
cells and ``D' = 64``, with one NCI cell arriving per cycle.

Keeping every column's training values sorted in a RAM instead would cost
``2 T_r x 32`` bits per column, 512 Kbit for 16 cells per column at four
heads, which is why the training rows are read again for each row.

Doppler sums
~~~~~~~~~~~~

The CUT row is read a second time as a feed of ``D' + 2 H_d`` cells
(``H_d = G_d + T_d``) starting at ``d' = -H_d`` modulo ``D'``. Feed words and
range jobs are issued in the order the datapath needs them. The cells pass
through a 48-cell delay line that is cleared behind each row's first cell.
The cell under test is at position ``H_d``, and the lead and lag sums are
running sums of the differences between the cells entering and leaving each
side, so no adder tree is built. The first ``2 H_d`` cells of a row only
fill the line.

Doppler rank selection
~~~~~~~~~~~~~~~~~~~~~~

Doppler OS works on the same delay line. The lead training cells are its
first ``T_d`` places, and a 16-cell copy of the lag side is shifted in from
the tap ``2 G_d + T_d + 1``, so both sides sit at fixed places whatever the
guard. One order bit is kept for every pair of the 32 places: lead pairs and
lag pairs (120 bits each) and lead against lag (256 bits). A bit is set when
the newer cell of the pair is not above the older one. On each advance only
the two entering cells are compared, 61 compares of 32 bits, and the other
bits move diagonally with the cells.

In the cycle after the cell under test enters, the line has not moved again,
so the rank of each training place is counted from the order bits with a
tree of adders (at most 31 bits). Because ties go to the newer cell, the order
is strict and exactly one place has rank ``k-1``. Its value is selected by an
AND-OR of the 32 places and registered in stage 2. The largest window is the
CA maximum, 16 cells per side.

Decision
~~~~~~~~

The datapath has seven stages after the delay line: taps, differences and
Doppler rank, running sums, statistics, two stages for each product
``alpha x S`` and the compare. The statistic stage takes each dimension's CA
sum or its ranked cell ``X_k``. With CA a dimension detects when
``nci << (9 + t) > alpha x S`` and its noise is ``S >> (t + 1)``. With OS it
detects when ``nci << 8 > alpha x X_k`` and its noise is ``X_k``. For
``cfar_dims`` both, the cell is detected when both dimensions detect, and
the noise is the larger estimate. The value 3 of ``cfar_dims``, which the
check refuses, also selects both.

Cell queues
~~~~~~~~~~~

Each head has a queue RAM of 512 cells. A frame's first ``point_limit``
detections are queued in detection order. Later detections are counted and
each pulses ``point_excess``. After the frame's last cell has passed, a
frame-end marker carrying the tag and the excess count is queued as soon as
the queue has a free entry, and the head's next frame is not tested before
that. The 13-bit count holds at 8,191, because a frame can have up to
``N x D'`` detections. Point output adds the ring drops to it with the same
saturation, so ``points_dropped`` and ``truncated`` are right for any count,
while ``POINT_EXCESS`` counts every pulse.

The queue head is prefetched into a four-entry flop FIFO and then into a
register. ``detect_sched_cell_valid[h]`` and ``detect_sched_cell[h]`` come
straight from that register. A pop shows the cell on ``detect_angle_cell``
in the next cycle, and the head register reloads in the same cycle, so a head
can be popped every second cycle.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Behaviour
   * - ``doppler_detect_ready``
     - High from the first cycle after reset. Detection never backpressures
       the Doppler engine, because admission keeps the line buffer from
       overflowing
   * - ``detect_sched_line_room[h]``
     - Registered. Reflects a dispatch two cycles later
   * - ``detect_sched_cell_valid[h]``, ``detect_sched_cell[h]``
     - Registered head of the queue. Valid a few cycles after the push
   * - ``detect_angle_valid``, ``detect_angle_cell``
     - One cycle after ``sched_detect_pop_valid``, no ready
   * - ``detect_sched_busy[h][s]``
     - Driven from flops only. Set while the slot has a cell in the input
       register, a frame in the line buffer, a reserved tile, a row in the
       datapath, a queued cell or marker, or the cell in the angle output
       register
   * - ``detect_ctrl_evt[h]``
     - Only ``point_excess`` is driven

Purge and stale frames
~~~~~~~~~~~~~~~~~~~~~~

While ``sched_head_purge[h]`` is high, the head's frames, reservations,
queue and pending marker are cleared and its arriving cells are dropped.
Rows of the head already in the datapath run to the end and are discarded
at the queue. A frame whose epoch becomes stale without a purge is dropped
once none of its rows is in the datapath, and its cells and marker are
discarded at the queue.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Storage
     - Bits
   * - Line buffer, 32 RAMs of ``NUM_HEADS x 256 x 36``
     - ``NUM_HEADS x 294,912``
   * - Training-sum rows, ``NUM_HEADS x 32`` words of 296
     - ``NUM_HEADS x 9,472``
   * - Cell queues, ``NUM_HEADS`` RAMs of 512 x 107
     - ``NUM_HEADS x 54,784``

The RAMs are sized from ``NUM_HEADS``. The full build (four heads) holds
1,179,648 bits of line buffer and 1,436,672 bits of detection RAM in all, and
the reduced build (two heads) half of each. The architecture's line buffer
budget of 4 x 240 Kbit corresponds to 30-bit cells. A cell here is the 32-bit
``nci`` and its 4-bit ``s*``, so the line buffers exceed that budget by a
fifth. These figures are computed from the parameters, not measured.

The feed FIFO (12 words of 288 bits), the range FIFO (4 words of 296 bits)
and its 296-bit input register, the row FIFO, the 48-cell delay line, the range OS lists (8 lanes of 16
33-bit places), the 16-cell lag copy and the 496 order bits are flip-flops.

Limits
~~~~~~

* A row costs ``D' + 2 H_d`` cycles in the datapath, and for ``D'`` of 2 or 4
  the row's reads can take longer. The rate is one cell under test per
  cycle only inside a row. Because the Doppler engine needs at least two
  cycles per cell (``N_rx x B >= 8``) and ``D' >= 2 H_d + 1``, detection
  still keeps up with it.
* The first row of a frame with range CFAR on reads ``2 T_r + 2`` rows per
  word before its first cell can be tested.
* The room rule assumes that a head's frames reach the Doppler engine in the
  order of their slots' frame starts.
* Range OS holds its training window to 16 cells, eight per side.

APB bridge
----------

The bridge (``sfr_apb_bridge`` in ``sfr_ctrl``) turns each APB access into one
register request of the core domain. Its APB side runs on ``pclk`` and is reset
by ``presetn`` through the reset synchronizer ``u_apb_reset_sync``, and its
core side runs on ``clk`` with the core reset. ``presetn`` goes nowhere else.

The APB side flips the request toggle and loads the payload (address, data,
strobes, write) in the same cycle, then waits for the acknowledge toggle to
match and answers from the core's response. The core side sees the toggle
through four stages, captures the payload, runs the register access and
loads its response in the cycle in which it flips the acknowledge toggle.
Neither bundle has a reset, so that a reset of the sending side cannot change
it while the receiving side samples it. Every other flop of the bridge is
reset by its own domain's reset, and ``make elab`` checks that of both
domains.

.. list-table:: Bridge synchronizers
   :header-rows: 1

   * - Instance
     - Clock
     - Stages
     - Carries
   * - ``u_core_alive_to_apb``
     - ``pclk``
     - 2
     - ``core_alive_c_q``, low in core reset and high from the first cycle
       after it
   * - ``u_core_ready_to_apb``
     - ``pclk``
     - 4
     - ``core_ready_c_q``, high once the core side has taken its toggle
       reference
   * - ``u_ack_to_apb``
     - ``pclk``
     - 3
     - Acknowledge toggle
   * - ``u_apb_ready_to_core``
     - ``clk``
     - 2
     - ``apb_ready_p_q``, low in APB reset and high from the first cycle
       after it
   * - ``u_req_to_core``
     - ``clk``
     - 4
     - Request toggle

A reset clears a toggle together with the level beside it, and the toggle's
extra stages make the level arrive first or in the same cycle. The core side
checks ``apb_ready_c`` before the request toggle, and APB_WAIT checks the
core's level before the acknowledge toggle and answers PSLVERR when the core
has gone into reset. The acknowledge toggle has one extra stage rather than
two, because each stage adds a ``pclk`` cycle to every access. In APB_SETTLE it refuses an access only
after six cycles in which the core is still seen in reset, because the
release of a core reset reaches ``pclk`` a few cycles late.

An access starts on ``PSEL`` alone. The APB side leaves reset two ``pclk``
edges after ``presetn`` rises, so an access whose setup phase was on the bus in
the release cycle is found in its access phase and is carried out from there.

After an APB reset the core side follows the request toggle, without serving
it, until it sees the APB side leave reset. A request that the core captured
just before it saw the reset ends three ``clk`` cycles later, well before the
APB side can send the next one, because ``presetn`` is held for at least four
cycles of both clocks and its release takes two more ``pclk`` cycles.
The same reasoning needs ``clk`` to be no slower than ``pclk``. With a
slower ``clk``, the acknowledge toggle that the core side follows while it
sees the APB side in reset can reach the APB side after it has left reset and
issued its next access, which would then be answered with the old response.

Commits and head starts
-----------------------

Each head's registers, commit and error domain sit in ``sfr_ctrl_head``. The
pending registers and the commit's swap bits form the pending set, and the
check (``sfr_ctrl_check``) runs on it in every cycle with the head's window,
ring and job bucket registers as they are. The pending registers are locked
while ``COMMIT`` is set, so the check has settled four cycles after the
commit. From then on the commit is armed, and the decision of each cycle is
registered together with the set it names (``take_q``, ``refuse_q`` and
``cfg_next_q``). An accepted frame start in RUN applies the registered
decision. The slot snapshot takes ``cfg_next_q``, which holds the active set
unless a take is registered. A take also loads it into the active set, and a
refusal keeps the active set. A head in IDLE or HALTED refuses an armed
commit in the first cycle in which it fails the check.

The enable of a head without an active set (``active_valid_q`` low, as after
core reset) takes an armed, passing pending set in the cycle of the enable
(``enable_take``). The pending set is loaded into the active set with its
swapped banks, ``COMMIT`` and the swap bits clear, and the head enters RUN in
the next cycle. A head in RUN therefore always has an active set, and the
reset value of the active set is never used by a frame. The enable of a head
that has an active set leaves its commit to the next frame start.

The bound checker ``sfr_ctrl_head_checker`` asserts that a head in RUN has an
active set in every cycle (``a_run_has_set``), that an accepted enable of a
head without one takes the set and leaves no commit pending
(``a_enable_takes_set``), and that a stopped head keeps a commit that has not
failed its check until a frame start or such an enable takes it
(``a_stopped_keeps_commit``).

Scheduler
---------

The scheduler (``sfr_sched``) holds the frame slots of every head in
``sfr_sched_head``, dispatches range work through the work-conserving round
robin of ``sfr_sched_range``, and runs one reserved round robin
``sfr_sched_dwrr`` for each of the Doppler and angle engines. The job buckets
sit in ``sfr_sched_bucket`` and the engine-time counters in
``sfr_sched_stats``.

Range dispatch
~~~~~~~~~~~~~~

``sfr_sched_range`` keeps one input lock per head. A dispatch sets the head's
lock, and ingest's input-done pulse for the head (or the head's drain) clears
it. A locked head is not offered to the range round robin. The dispatch takes
pipeline 0 when its ingest egress is ready and pipeline 1 otherwise. Input-done
is pulsed with the last beat leaving ingest's egress, and the egress (7
stages) and the range pipeline (``LATENCY + 5`` cycles) have the same latency
on both sides and for every job size. A head's next job therefore enters a
pipeline after the last beat of its previous job, and its output follows the
previous output in the same order, whichever pipelines the two jobs took. The
scheduler does not use the pipelines' done pulses.

The bound checker ``sfr_top_range_checker`` asserts that a head's input
enters one pipeline at a time and one job after the other, and that a head's
jobs leave the pipelines in the order in which they entered (tag, chirp and
receive channel of every job's first beat, checked against a queue of 32 per
head).

Turn timer and debt
~~~~~~~~~~~~~~~~~~~

Each reserved round robin keeps the turn position, a signed 25-bit turn
timer, a signed 25-bit budget, a flag that the turn counts every cycle
(``worked_q``), a flag that the turn has dispatched (``dispatched_q``), a
flag that the turn is shared (``shared_q``), an 11-bit grace count and a
signed 24-bit debt per head. The quanta ``max(w, 1) x base`` are computed in
a three-stage pipeline from the weight registers, so a weight reaches the
start rule three cycles after it is written. The start rule is evaluated in
the last cycle of the previous turn: the timer takes the next head's
quantum, and the budget and the next debt are selected by a compare of the
debt (with the ending turn's overdraw when the same head restarts) against
the quantum, all formed from registers. The timer, budget, debt, grace count
and ``shared_q`` are loaded at the clock edge that starts the turn.
``shared_q`` is set when a head other than the next turn's own is a member
in that last cycle.

Round membership comes from control as ``ctrl_sched_member``. Control keeps a
member flag per head, set by an accepted enable and cleared by a write of 0
to the head's ``HEAD_ENABLE`` bit outside HALTED, and drives the membership
as the flag or any state but IDLE. The dispatch enable is separate and is the
head's RUN state without a purge. A turn whose head loses membership ends in
that cycle through the same path as a pass. While no head is a member the
next head is head 0, so the position rests there. A head's debt counts as
zero from its first cycle out of RUN: the dispatch enable selects the whole
quantum as budget for the next turn's start values after the debt terms are
formed, zeroes the next debt, and gates the debt seen by the bound checker.
When a turn with ``shared_q`` clear hands over to another head, the turn
head's next debt is its report alone.

The timer decrements on ``count_ready || worked_q``, where ``worked_q`` is set
by the turn's first counted cycle and cleared at the turn end. The Doppler
instance takes ``count_ready`` from ``doppler_sched_ready``. The angle
instance takes it from the angle queue of charges: high while the queue is
empty or its front entry belongs to the turn head (``decide_head``). Both are
formed from registers, and the turn end is decoded from the registered timer
and the counted flag alone, so the grant path (decision, engine ready, run,
admitted job, budget and fit) does not feed it.

The grant needs the timer less two to be at least zero and, while
``shared_q`` is set, a positive budget and the job to fit unless
``dispatched_q`` is set or the grace count is not zero. With ``shared_q``
clear the budget only follows the timer and takes no charge. The grace count is loaded with 1,024 at the turn start and falls by one
in every counted cycle down to zero. The fit compares the job cost against
the timer less two, and the timer against the charge floor, which is a
register compare. The job cost arrives late through the turn head's select,
so it passes one comparator before the grant, and the budget takes the
registered budget less the charge: less the cost and two for a shared
Doppler turn (``SHARED_CHARGE_DISPATCH`` with ``shared_q``), less the floor
``CHARGE_MIN`` for a cost below it (2 for the Doppler instance, 32 for the
angle instance), and less the cost otherwise. The select is decoded from
``shared_q`` and a compare of the cost against the floor that runs beside the
subtractors, so the cost still passes one subtractor before the budget. The
same select drives ``decide_charge``, the charge that the scheduler queues
with the dispatch. In a counted cycle without a grant, a budget equal to the
timer is decremented with it. A grant leaves at least two cycles in the
turn, so no grant falls in a turn's last cycle. The overdraw at a turn end is
therefore the registered budget. The range round robin uses the
work-conserving variant of the same module, with its run enable as
membership.

The estimates of each slot are computed in ``sfr_sched_head`` from the
snapshot when the slot takes its frame, with each product registered twice.
The angle estimate of a slot is replaced by the hold time of the slot's first
reported cell with data.

Hold reports are registered in the scheduler before they change a debt or a
counter. The scheduler pushes the charge and head of every dispatch into a
queue of its engine in the decision cycle, and pops the front entry in the
cycle in which a report is registered. The registered report's engine time
(the hold time, at least 32 cycles for an angle item) less the popped charge
is the debt correction, and the same engine time goes to the counters. The
Doppler queue has five entries, one more than the engine's four contexts,
because a context is free again in the cycle its tile retires while its
report is registered two cycles later. The angle queue has 32 entries, more
than the items that can be between a pop and the azimuth feeder: at most four
pops in flight to the input queue of 8, the gather stage's 8 descriptors, and
placement with its queue of 4. The bound checker asserts that neither queue
is pushed when full or popped when empty. A debt is held at zero while its
head is not enabled for dispatch.

The round robin's own checker, ``sfr_sched_dwrr_checker``, recomputes the
start rule from the interface specification: a turn's timer is loaded with
the quantum whatever the debt, its budget and every head's debt as the debt
table gives them, including the debt cleared after a turn that was not
shared. It asserts that the timer falls by one in exactly the counted cycles,
that a member's turn lasts exactly its quantum in counted cycles, that a head
outside the round is passed in one cycle, that the counted cycles follow the
first ``count_ready`` cycle, and that a grant needs a positive budget, two
cycles left, a ready engine, a running member and an admitted job, and in a
shared turn a positive budget and a fit once the grace count is spent. It
asserts that the charge of a grant follows the membership at the turn
start, that a turn that is not shared takes no charge, and that the budget
never exceeds the timer. It also asserts that a member's next turn starts within the other
members' largest quanta and one cycle per other head that was not a member
meanwhile, that a member in RUN with a job ready dispatches in the first
cycle of a turn loaded with budget in which the engine is ready, and the
wall-clock form of the bound with the longest uncounted stretch of a turn
seen so far (see "Formal proofs" in the test plan).

Job buckets
~~~~~~~~~~~

Each head has one level register of 30 bits, signed, in sixteenths of a byte.
The byte costs of a tile and of a cell are computed per slot from the slot's
snapshot when the slot is filled, with each product registered twice, and are
ready long before the slot's first tile is admitted. The bucket flags that
gate ``doppler_ready`` and ``angle_ready`` compare the registered level with
the cost of the head's current candidate, so a flag seen in a decision cycle
reflects every debit made at least one cycle before. The two dispatch classes
of one head may both debit in the same cycle, which is why the level is
signed.

The enable, rate and depth of each bucket are registered in
``sfr_sched_bucket``, together with the depth less the rate for the
saturation compare, so the settings from the control unit reach no adder in
the cycle they arrive. A change of these settings applies one cycle after
the control unit presents it.

Memory fabric
-------------

The fabric (``sfr_fabric``) takes requests from the four clients through
``sfr_fabric_port``, which checks the firewall in its three-stage pipeline,
arbitrates reads by round robin and writes by beat credits in
``sfr_fabric_wr_arb``, and returns responses by ID. Its parts are placed in
these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``sfr_fabric``
     - Request ports, read arbiter, AR and AW registers, outstanding counts,
       outstanding work per slot, stopped heads, error events
   * - ``sfr_fabric_cap``
     - Outstanding count and cap of one pool per head
   * - ``sfr_fabric_room``
     - Held count of one pool per head from the port's take, room bits of
       the pool's clients
   * - ``sfr_fabric_credit``
     - Stream buckets and write credit regulators, the rate cap
   * - ``sfr_fabric_wr_arb``
     - Write arbiter with the cube writer's beat credit
   * - ``sfr_fabric_wdata``
     - Write data order, per-client write queues with drops, W register
   * - ``sfr_fabric_resp``
     - The two response directions and the bus-error events per head
   * - ``sfr_fabric_resp_dir``
     - One direction: R or B capture, per-ID order, answer engine for
       stopped heads, local completions, delivery to the clients
   * - ``sfr_fabric_order``
     - Slot order, count and answered count of the outstanding transactions
       of each ID, and the ID's response timer

Local completions
~~~~~~~~~~~~~~~~~

Each direction has a 16-entry queue of refused requests (client, head, slot
and length). Each ID has a count of its entries in the queue. A request whose
ID count is not zero is refused at the port, so an ID never has an AXI
transaction behind a local completion. The front entry waits until every
outstanding AXI transaction of its ID has completed or been answered by the
answer engine, and then fills the response cycles that carry no AXI response
or answer. Each client keeps its granted writes in a
queue of its own with a drop bit per write, and only the issued writes enter
the common write data order. A refused write's beats are therefore taken from
its client and dropped without holding another client's write data, and its
response waits until its last beat has been taken. ``fabric_sched_busy`` covers the queued
entries as outstanding work of their slots.

Per-head caps
~~~~~~~~~~~~~

``sfr_fabric_cap`` keeps one count per head of the transactions of its pool:
all passing reads for ``u_rd_cap``, the passing writes of the Doppler engine
and point output for ``u_shared_cap`` and the passing writes of the cube
writer for ``u_cube_cap``. A grant of the pool adds one to its head and a
retired AXI transaction of the pool subtracts one, in the same edge as the
port-wide counts. The module registers one room bit per head,
``count_next < CAP``, so the arbiters read a flop and no adder lies on the
path to a grant. A passing request whose head has no room is hidden from its
arbiter (its valid is masked), and a refused request never is. The bound
checker ``sfr_fabric_checker`` asserts that no count exceeds its cap, that
each room bit matches its count and that each count equals the outstanding
counts of its head's IDs. The task ``caps`` of ``formal/fabric`` proves the
same by k-induction at depth 2 with two heads, beside the firewall.

Room is reserved when a port takes a request, not at the grant, so that no
request ever reaches the third stage without room. ``sfr_fabric_room`` keeps,
for each pool and head, the count ``held[h]`` of the head's requests of the
pool that a port has taken and that have not ended. A take at a port adds
one. A refused request's grant subtracts one, and so does a retired AXI
transaction, in the same edge as the cap count. The pool of a request is known
at the take from its client and its write bit, which the port registers
unchanged. A request of a head that the build lacks is never counted and
always has room, because the firewall refuses it.

Each client ``c`` of a pool gets a registered room bit per head,
``room[c][h]``, and a port takes a request only while the bit of its client
and head is set. In every cycle, with ``n`` the held count after the cycle's
takes and ends, and ``W`` the clients of the pool whose request of ``h`` is
offered with its room bit set and not taken in the cycle, the bits for the
next cycle are:

.. list-table::
   :header-rows: 1

   * - Client
     - ``room[c][h]`` in the next cycle
   * - In ``W``
     - Set
   * - Not in ``W``, with ``f = CAP - n - |W|`` free units
     - Set when ``f >= 2``. When ``f = 1``, set for the pool's second client
       if it offers a request of ``h`` in the cycle with its bit clear, and
       for the Doppler engine otherwise. Clear when ``f <= 0``

The rule has no state of its own, so the room does not depend on the cycle's
number. The Doppler engine's raised requests that the port does not offer
are not visible to the fabric, so the second client, whose waiting request
is, takes the last unit first. The read
pool's clients are the Doppler and angle engines, the shared-write pool's the
Doppler engine and point output, and the cube-write pool's the cube writer
alone, which gets room whenever ``f >= 1``. Because the bits of the clients in
``W`` are kept and at most ``f`` new units are handed out, ``n + |W|`` never
exceeds the cap. A request offered while its bit is clear (the cube writer,
the angle engine and point output do that) is not in ``W`` and is taken once
its bit is set and the port has room.

After reset every held count is zero and every room bit is set. While a head is stopped by
its response limit its room bits are forced high, so that its requests are
taken and refused at once, and its held counts may then exceed the cap by
the requests in the ports.

The Doppler engine reads ``fabric_doppler_rd_room`` and
``fabric_doppler_wr_room``. The bound checker asserts that ``n + |W|`` never exceeds the cap, that no held
count exceeds its cap, that each held count equals the cap count plus the
head's requests of the pool in the ports' three stages, that the grant's cap
mask never hides a passing request, and that the Doppler engine offers a
request only with its room bit set.

Because a head holds at most 16 reads and at most 6 writes of one ID, the
per-ID order queues of ``sfr_fabric_order`` are 16 entries deep for reads
and 8 for writes.

Outstanding work per slot
~~~~~~~~~~~~~~~~~~~~~~~~~

``sfr_fabric`` keeps an 8-bit count of the outstanding transactions of each
head and slot. A transaction leaves the count when it completes to its client,
at the time that the interface specification gives for
``fabric_sched_busy`` ("Outstanding work per slot"). A take enters the count
one edge late, from a register of each port's take with its head and slot, so
that no adder lies on the path from a client's request. Each busy bit is
registered from the count after the edge ORed with the takes of the cycle,
and is therefore set from the cycle after the take. The Doppler engine's
request reaches the fabric late in the cycle, through its write-back context
and request arbiter, and only the head and slot compare of the take and that
OR follow it into the busy bits. The bound checker keeps its own count of the
takes at the client ports and of the completions, and asserts that each busy
bit is set exactly while that count is not zero.

Response timers and stopped heads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each used ID of ``sfr_fabric_order`` keeps, beside its count and its queue of
slots (and lengths, for reads), a down-counter of 20 bits, 8 for reads and 12
for writes. The counter is loaded from the registered ``ctrl_sup.resp_limit``
on a push while the count is zero and on a pop that leaves the count above
zero. It counts down while the count is not zero and holds at zero. The fire
bit is registered when the counter is one, the count is not zero, the front
entry has not been answered and no pop of the ID happens in that cycle. A counter needs no search: the entry at the
front of an ID is the only one whose response can come next.

``sfr_fabric_resp`` ORs the fire bits of each head's IDs in both directions
into a registered ``resp_late`` bit. ``sfr_fabric`` registers it once more
into ``fabric_ctrl_evt[h].resp_late`` and sets the head's stopped bit from it.
The stopped bit is cleared in the cycle after every ID of the head has a count
of zero and neither direction's answer engine is busy with the head. A stopped
head's request at a port's third stage is treated like a firewall failure
without the event (``port_issue_s3`` low). Control takes ``resp_late`` as a
fatal event beside ``bus_error`` and ``firewall`` and sets ``STATUS`` bit 15
for it.

Each ID also counts its answered entries, the entries at the front of its
queue that the fabric has already answered to the client. An R beat or B
response of an ID with answered entries belongs to the first of them, so it
is dropped after the capture register and its pop decrements both counts.
Otherwise a response of a stopped head is delivered with ``err`` set, and the
bus-error event is masked for it. For reads the ID also counts the beats of
its front burst that have been delivered.

The answer engine of each direction (in ``sfr_fabric_resp_dir``) works on one
entry at a time. When it is idle it picks the lowest ID of a stopped head
whose count exceeds its answered count, increments that answered count,
registers the ID and, for a read, the entry's length and its first beat not
yet delivered. It never claims the ID whose response is in the capture
register in that cycle, because that response may complete or extend the
entry. From the next cycle it emits one beat (or one write response) with
``err`` set in every cycle in which the direction's capture register holds no
response to deliver, and it returns to idle after the entry's last beat. A
beat of the claimed entry that arrives later finds the entry answered and is
dropped. The local completion queue may emit only while the answer engine
is idle, and its front entry's ID counts as drained when its count equals its
answered count, so a refused request of a stopped head waits for the answers
and never for the late responses.

Stream buckets
~~~~~~~~~~~~~~

The stream buckets are kept in ``sfr_fabric_bucket``, one signed level of 30
bits per head in sixteenths of a byte. ``fabric_cube_stream_open[h]`` is the
inverted sign bit of the level register. The cube writer takes a head's burst
from its segment generator into the reader only while the head's open bit is
set, and reports each burst it takes on ``cube_fabric_stream_take[h]`` with
its length on ``cube_fabric_stream_len[h]``, which the bucket debits at the
next clock edge. Bursts already in the shared write queue are never held.

The write credit regulators are a second ``sfr_fabric_bucket``
(``u_credit.u_credit_bucket``), always enabled, with a depth of 64 KB that it
also holds after reset (``RESET_BYTES``). It is debited by the same
``cube_fabric_stream_take`` pulses as the stream bucket, and
``fabric_cube_stream_open[h]`` is the AND of the two open bits, so the cube
writer's shared queue holds only bursts within their heads' rates. The cap
is chosen by a count of the ``head_enable`` bits of ``ctrl_sup`` (heads in
RUN) and the rate, ``min(rate, cap)`` while the head's stream bucket is
enabled and the cap otherwise, is registered before it reaches the level's
adder.

Write share signals
~~~~~~~~~~~~~~~~~~~

The cube writer's share of write beats is defined over the cycles in which
it waits, that is while its request is at the write arbiter or a burst
granted to it still has write data queued. That state is not visible at the
ports. A testbench can measure the share from the signals below, named from
the ``sfr_top`` instance. In every cycle with ``cube_waiting`` high, add
``cube_beats`` to the cube writer's count when ``grant_cube`` is high, and add
``port_arb_len[arb_grant_client] + 1`` to the other clients' count when
``grant_other`` is high. Grants with ``arb_grant_pass`` low are local
completions and carry no AXI beats.

``sfr_fabric_wdata`` counts the cube writer's issued bursts whose beats are
still queued (``cube_queued_q``). Only the Doppler engine's and point
output's writes enter the count of the other clients' slots
(``others_count_q``).

The arbiter keeps its credit for the whole wait. The bound checker
``sfr_fabric_wr_arb_checker`` asserts that another client is granted during a
wait only when the credit covers it, that the credit holds while nothing is
granted and is clear after a cycle without a wait, and that over every wait
the other clients' charges (four per beat plus four per burst) never exceed
the cube writer's granted beats. It also asserts that the cube writer is
never granted through the other clients' round robin.

.. list-table:: Write arbiter signals
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``u_fabric.u_wr_arb.cube_waiting``
     - The cube writer waits: ``cube_request`` or ``cube_data_queued``
   * - ``u_fabric.u_wr_arb.cube_request``
     - The cube writer's write request waits at the arbiter and will be
       issued as an AXI burst
   * - ``u_fabric.u_wr_arb.cube_data_queued``
     - A write granted to the cube writer has beats that the fabric has not
       yet taken
   * - ``u_fabric.u_wr_arb.grant_cube``
     - The cube writer's burst is granted in this cycle
   * - ``u_fabric.u_wr_arb.cube_beats``
     - Beats of the cube writer's waiting burst (``len + 1``)
   * - ``u_fabric.u_wr_arb.grant_other``
     - A burst of the Doppler engine or point output is granted in this
       cycle
   * - ``u_fabric.u_wr_arb.arb_grant_client``
     - Client of the grant (``sfr_client_e``)
   * - ``u_fabric.u_wr_arb.port_arb_len``
     - AXI ``len`` of each client's waiting burst
   * - ``u_fabric.u_wr_arb.arb_grant_pass``
     - The grant issues an AXI burst (low for a local completion)

Cube writer bursts of a stale slot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The write queue compares the epoch of its front request with
``sched_slot_epoch``. A stale front request is not offered to the fabric. It
is popped with its beats at one beat per cycle and leaves the slot's queued
count as if it had been issued and answered.

The segment generators see a chirp buffer's stale flag one cycle late,
through a register in ``sfr_cube_head``, so that no path runs from
``sched_slot_epoch`` or ``sched_head_purge`` to ``cube_fabric_stream_take``
within one cycle. A generator can therefore hand one more burst of a buffer
to the reader in the cycle after the buffer's slot went stale or its head was
purged. That burst is debited from the head's own stream bucket, reported on
``cube_fabric_stream_take`` like any other, and retired by the write queue
without being issued. The buffer is released only when the generator has
left it and every burst taken from it has been read out, so the late burst
never reads a buffer that a new chirp has taken.

RAM wrapper
-----------

Every RAM is an ``sfr_ram_1r1w``, which holds the SECDED logic around a
plain array (``sfr_ram_array``). The array is the part that a layout flow
replaces with a macro. The wrapper keeps its ports and its read latency of
``READ_LATENCY`` cycles (at least 2).

Code
~~~~

A word of ``WIDTH`` bits is split into ``n = ceil(WIDTH / 64)`` code words.
Each takes ``k = ceil(WIDTH / n)`` data bits from bit 0 upwards, and the last
one takes what remains. Each code word is an extended Hamming code: ``r``
check bits with ``2^r >= k + r + 1`` and one overall parity bit. Data bits take the code positions that are not powers of
two, in order from position 3, and check bit ``i`` covers every position
with bit ``i`` set. The stored word is the data, then the check bits of each
code word in order. A 64-bit code word stores 72 bits, a 32-bit code word
39 bits.

.. list-table:: Decode of one code word
   :header-rows: 1

   * - Syndrome
     - Overall parity
     - Result
   * - 0
     - Even
     - No error
   * - Any
     - Odd
     - Single error, the bit at the syndrome's position (the parity bit
       itself for syndrome 0) is flipped back. A syndrome past the last
       position is uncorrectable
   * - Not 0
     - Even
     - Uncorrectable, data returned as stored

Pipeline
~~~~~~~~

The write data is encoded in the write cycle, so the encoder's XOR trees sit
in front of the array's data pins. The array's own read register is stage 0.
The syndrome, the correction and the flags are computed from stage 0 and
registered at stage 1, so the wrapper keeps its ``READ_LATENCY`` and its
ports.
For a 64-bit code word a syndrome bit is an XOR of about 36 bits and the
overall parity one of 72 bits (seven levels of two-input XOR), followed by a
7-bit compare and one XOR per data bit. This depth is an estimate. It has not
been timed, because the synthesis stub replaces the whole wrapper, encoder
and decoder included. ``ecc_corrected`` and ``ecc_uncorrected`` are one-cycle
pulses in the cycle ``rd_data`` is valid, and only for a read that was
requested, because stage 0 holds its word between reads.

Reports and injection
~~~~~~~~~~~~~~~~~~~~~

The wrapper's ``ecc_inject`` port (``sfr_ecc_flip_t``) flips the word
written in the same cycle (``write_one``, ``write_two``) or the word read in
the same cycle (``read_one``, ``read_two``). A read flip is registered with
the read request and XORed onto the array's output in front of the decoder,
so it is never stored. A one-bit flip inverts data bit 0. A two-bit flip
inverts the first two check bits, or with ``data_pair`` the two highest
data bits of the first code word.
``ecc_corrected`` and ``ecc_uncorrected`` report the read. Every RAM has an
``sfr_ram_ecc_tap`` next to it, connected to the same write and read
requests. The tap holds the group, the owner and the injection state, so a
new RAM needs only a tap with its parameters and two connections to its
unit's ports.

.. list-table:: Tap parameters and inputs
   :header-rows: 1

   * - Name
     - Meaning
   * - ``RAM_INDEX``
     - RAM group of the interface specification's table (``ECC_RAM_*`` in
       ``sfr_pkg``)
   * - ``OWNER_HEAD``
     - Head that owns every word, or -1 for shared state
   * - ``HEAD_STRIDE``
     - Words per head for a RAM that keeps head ``h`` at ``h x HEAD_STRIDE``,
       0 otherwise
   * - ``DEPTH``, ``READ_LATENCY``
     - As the wrapper's
   * - ``rd_written``
     - High with ``rd_en`` when the unit uses the word read, which it must
       have written. A read with it low is not reported

Control broadcasts ``ctrl_ram_ecc`` (``sfr_ecc_ctl_t``) for one cycle per
write of ``ECC_INJECT``, with ``request`` set. A tap whose group and head
match arms itself and drops any earlier arm, the others keep their state,
and a request with neither flip bit disarms every tap. An armed tap drives ``ecc_inject`` on the next write, or with ``read_side`` on
the next read with ``rd_written`` high, and then disarms. For a RAM by
address the write or read must fall in the selected head's range, which the
tap compares in the request cycle. The tap follows each read address and its
``rd_written`` bit through the wrapper's latency and turns the flags into an
``sfr_ecc_evt_t``.

.. list-table:: Report event (``sfr_ecc_evt_t``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``corrected``, ``uncorrected``
     - Number of copies that read a corrected or an uncorrectable word in
       this cycle (8 bits each, saturating)
   * - ``fatal_head``
     - One bit per head that owns a word read as uncorrectable
   * - ``fatal_shared``
     - An uncorrectable word of shared state was read
   * - ``first_uncorrected``, ``shared``, ``head``, ``ram``, ``addr``
     - The lowest reporting copy's word, for ``ECC_FIRST``

Every unit merges the events of one group into one report port with
``sfr_ram_ecc_merge``. A merge stage adds the counts of up to eight inputs,
ORs their fatal bits and keeps the lowest input that reports, and it ends in
a register. Wider groups are merged in a tree of such stages, and narrower
ones are delayed, so that every port is exactly ``ECC_MERGE_STAGES`` (3)
registers behind the wrapper's flags. Two copies that fail in the same cycle
therefore arrive at control in the same cycle, in every group. No report
path starts at a RAM macro's read data, because the wrapper's flags and the
tap's address pipeline are registers. The report paths have not been timed.

The SECDED status block of control (``sfr_ctrl_ecc``) registers the ports
of ``sfr_top`` and merges them again in two stages, so an uncorrectable read
reaches the error domain 6 cycles after the wrapper's flag. The merged event sets the status bits, adds the counts to
the saturating ``ECC_COUNT`` fields, fills ``ECC_FIRST`` when the capture is
armed, sends each bit of ``fatal_head`` into that head's error domain as a
fatal event and ``fatal_shared`` to ``SAFETY_STATUS`` bit 12.

.. list-table:: Report ports of ``sfr_top`` in order, and the copies merged
   :header-rows: 1

   * - Port
     - Unit
     - Copies, lowest first
   * - 0
     - Ingest
     - Per head: channel-chirp buffer, metadata queue (owner the head)
   * - 1
     - Ingest
     - Per head: window table of each lane (owner the head)
   * - 2
     - Cube writer
     - Per head: chirp buffer bank of each sample (owner the head)
   * - 3
     - Cube writer
     - Segment queue
   * - 4
     - Doppler engine
     - Tile buffers by buffer, bank and lane, then the write-back beat queue
   * - 5
     - Doppler engine
     - Transpose buffer banks
   * - 6
     - Doppler engine
     - Column accumulator of each lane
   * - 7
     - Doppler engine
     - Window table of each lane (by address, 2 x 128 words per head)
   * - 8
     - Doppler engine
     - Band-power ring of each lane, then the shift ring
   * - 9
     - Detection
     - Line buffer bank of each lane (by address, 1,024 words per head)
   * - 10
     - Detection
     - Training sums (by address, 32 words per head)
   * - 11
     - Detection
     - Cell queue of each head (owner the head)
   * - 12
     - Angle engine
     - Gather buffer, even and odd beats
   * - 13
     - Angle engine
     - Calibration even and odd, geometry even and odd (by address, 192
       words per head)
   * - 14
     - Angle engine
     - Azimuth spectrum, final row sums, grid lane of each column modulo four
   * - 15
     - Point output
     - Record staging (by address)
   * - 16
     - Point output
     - Beat buffer
   * - 17
     - Range
     - Delay lines of both pipelines' FFTs, by pipeline and stage
   * - 18
     - Doppler engine
     - Delay lines of the column FFT, by stage
   * - 19
     - Angle engine
     - Delay lines of the azimuth, then the elevation FFT, by stage

Ports 17 to 19 all carry group 17. A delay line built of flip-flops (fewer
than eight entries) has no RAM and reports nothing.

Some units read words that they have not written, or whose data they then
discard, and drive ``rd_written`` for that reason:

* An FFT delay line writes and reads every cycle from reset, so its reads are
  reported only once the write pointer has passed the read pointer for the
  first time.
* Detection reads every lane of a line-buffer word, and a row shorter than a
  word (fewer than eight Doppler cells) writes only its lower lanes. A lane is
  reported only when the row's length covers it.
* Detection's training-sum read at the start of a row job is used only when
  the job does not rebuild its sums, so the read is reported only then.
* The angle engine reads an even and an odd gather beat for every pair of
  channels, and one of them can lie past the gathered beats. A beat is
  reported only when a channel of the pair takes it. For the same reason the
  odd calibration and geometry tables are not reported for the last pair of
  an odd number of channels.
* The angle engine's grid lanes are read for every cell of a beat, and only
  the cells that the current item occupies were written, so a lane is
  reported only when its occupied bit is set.

Every other tap ties ``rd_written`` high.

Note that a read of a word that was never written returns whatever the
array holds, and may report an error. Arrays are not cleared at reset, so a
tap's ``rd_written`` must be low for every read of a word that was never
written. A word keeps its code word across a reset, so a table loaded before
a core reset is still valid after it. The bound checker
``sfr_ram_ecc_tap_checker`` keeps a written bit per word from the start of
the simulation and asserts this in every top-level test and in the unit testbenches of
the FFT, detection and the angle engine. The ingest testbench leaves it out,
because most of its cases never load the range window table, which ingest
reads for every beat.

Verification
~~~~~~~~~~~~

``make -f dv/ram/ram.mk test BUILD=build/ram`` (``unit_ram``) runs the
wrapper at widths of 8, 32, 64, 107, 128 and 289 bits. The testbench computes
each stored word with its own position-based Hamming code and compares it
with the array through a back-door read, then reads every word back and
checks data and flags:

* random words with no error, a single error, a double error in the check
  bits and a double error in the two highest data bits of the first code
  word injected on the port, four
  passes, the last two with random read-side flips on the clean words
* a fifth pass with no flip, which finds every read-side flip gone
* every stored bit, data and check, flipped through the back door alone, which
  must be corrected
* random pairs of flipped bits, uncorrectable with the word returned as stored
  when both are in one code word, corrected otherwise
* no flag in the cycles without a read

The same testbench runs four taps with their RAMs and merges: two copies of a
group by address (16 words per head), one of shared state and one owned by
head 2. It checks that a request arms only the copies of its group and head,
fires on the first write to the selected head's range and then disarms, that
a read with ``rd_written`` low is not reported, that two copies failing in
one cycle give one event with both counted and the lower copy's address and
head, that a shared uncorrectable read sets ``fatal_shared`` only, and that a
two-level merge of 20 inputs adds every count and keeps the lowest input.
It also checks that requests for two groups both stay armed and that a
request with no flip bit disarms both, that a read-side request fires on the first reported read of the
selected head's range only and leaves the stored word clean, and that a
two-bit read-side flip in shared state is reported once.

The bound checker ``sfr_ram_checker`` runs in every top-level test. It keeps
the injection state of every word and asserts that a written word reports
exactly the error that was injected into it (or by a read-side flip on a
clean word), that flags come only with a read,
that the two flags are never high together, and that every read and write
address is below the RAM's depth, which need not be a power of two. It is not bound in the unit
testbench, whose back-door flips break its rule on purpose.

Synthesis
---------

``make synth`` maps the full build to the ASAP7 standard cells of the
OpenROAD flow and times it with OpenSTA against the 2.35 ns core clock.
``make synth-reduced`` does the same for the reduced build. Both are run by
hand before layout and are not part of CI. A target exits with an error if a
run misses timing or cannot finish, and it prints the reason in its table.
Use ``JOBS=2`` on a shared machine.

Method
~~~~~~

The run measures the committed ``HEAD``. It unpacks ``git archive HEAD rtl``
into ``build/synth/<build>/src`` so that edits in your work tree are not
picked up, and it records the commit in ``commit.txt`` beside it.

The design is synthesized by hierarchy, because a flat full-size top does
not finish synthesis in 30 minutes. Every run elaborates the whole
``sfr_top`` with ``read_slang`` at the build's parameters, so each unit sees
exactly the parameters that the top passes it. A unit run then keeps one
unit instance (``u_range`` becomes module ``sfr_range``) and flattens
everything below it. The run of ``sfr_top`` keeps the top's own logic and
turns the units into black boxes. Each unit netlist is buffered as the
layout flow buffers it before placement, with OpenROAD's ``buffer_ports`` and
then ``repair_design -pre_placement``, and then timed alone. The repair
leaves a net driven by a port alone, so the port buffers are what give each
unit's reset its tree. The top is timed by
linking its netlist with the ten buffered unit netlists in one OpenSTA
session, so every path that crosses a unit boundary is timed in full.

.. list-table:: Synthesis and timing settings
   :header-rows: 1

   * - Item
     - Setting
   * - Cells
     - ASAP7 RVT NLDM libraries of the slow corner (SS, 0.63 V, 100 C) that
       the platform's ``config.mk`` names, with its ``dont_use`` list
   * - Generic synthesis
     - ``synth -booth -noabc`` with the flow's Kogge-Stone carry map
   * - Mapping
     - ``dfflibmap``, then ``abc`` with the mapper's default delay script at
       2,350 ps less its SAT sweep ``&fraig -x``
   * - Clocks
     - ``clk`` 2,350 ps, ``pclk`` 10,000 ps, asynchronous to each other. Every
       path between them, which exists only in the APB bridge, has a maximum
       delay of one period of the receiving clock without clock latency, and
       no hold check
   * - Ports
     - Separate minimum and maximum input and output delays per class of
       port, listed below, ``BUFx2`` drive, 3.898 fF load
   * - Resets
     - ``rst_n`` and ``presetn`` take the delays of a unit port (``presetn``
       on ``pclk``), and recovery and removal are checked at every
       flip-flop, in synthesis, in the linked top and in layout. The only
       false paths end at the flip-flops of the reset synchronizers
       (``sfr_reset_sync``), whose release is asynchronous by design
   * - Buffering
     - ``buffer_ports``, then ``repair_design -pre_placement`` on each unit
       netlist, with the platform's ``dont_use`` list, its LEF files and a
       LEF abstract per RAM macro
   * - Wires
     - No wire load and no placement, with ideal clocks

The SAT sweep is left out because ``sfr_detect`` does not finish synthesis
with it within 40 minutes. ``sfr_detect_cfar`` alone does not finish the
sweep in 5 minutes, but it does in seconds without either the Kogge-Stone
carry map or its two Booth threshold multipliers (16 x 37 bits). Without
the sweep the whole of ``sfr_detect`` maps in under a minute. The layout flow maps with its own
script, which does not run this step.

.. list-table:: Port delays (``syn/constraints.sdc``)
   :header-rows: 1

   * - Ports
     - Input max / min (ps)
     - Output max / min (ps)
     - Reason
   * - ``s_axis_*``, ``m_axi_*``, ``irq_*``
     - 705 / 50
     - 705 / 0
     - The link receivers and the interconnect register their side. 30 % of
       the period covers their clock-to-output and a route across the SoC.
       The minimum is a flip-flop with no wire and a receiver with no hold
       time
   * - APB on ``pclk``
     - 3,000 / 100
     - 3,000 / 0
     - The host's APB bridge registers its outputs and samples its inputs,
       with the same 30 % share of the 10 ns period
   * - Unit ports, when a unit is timed alone
     - 705 / 50
     - 705 / 0
     - Each side of a unit boundary may use 30 % of the period. The run of
       the top times these paths in full

RAM macros
~~~~~~~~~~

Every ``sfr_ram_1r1w`` is synthesized from its own RTL. The script maps the
wrapper's array, with the first read register merged into its read port, to
a black-box macro named by depth and width (``sfr_ram_512x32``), and it fails
if any wrapper is left without one. The wrapper's second read stage, and any
logic that is placed before it, stay in the netlist as flip-flops and gates,
so the macro's output register is the first stage of the read latency of
two. ``syn/gen_ram_lib.py`` writes a Liberty cell for each macro at run time
with the figures of the platform's fakeram7 macros:

.. list-table:: Macro timing (``syn/gen_ram_lib.py``)
   :header-rows: 1

   * - Pins
     - Figure
   * - ``clk`` to ``rd_out``
     - 218 ps, output slew 9 ps at 5 fF to 227 ps at 500 fF
   * - ``we_in``, ``waddr_in``, ``wd_in``, ``ce_in``, ``raddr_in``
     - Setup 50 ps and hold 50 ps to ``clk``, 5 fF each
   * - ``clk``
     - 25 fF

Because the macros are black boxes to the mapper, it sees a net into many
macro pins as one light load and leaves it unbuffered. The buffering step
sees the macro pins and builds the buffer trees. Without it the read address
of the Doppler tile buffer, one net into 64 macros, missed the clock by
187 ps although its logic takes only 435 ps. For this step the generator
also writes a LEF abstract per macro (``rams.lef``), which carries the pin
names and nothing that timing depends on.

Arrays that are not behind the RAM wrapper become flip-flops. Each run lists
them in ``memories.txt``. Note that the layout flow refuses a memory over
4,096 bits, so every array in that list above this size must move behind the
wrapper or be written as registers before ``make pnr`` can take the unit.
The twiddle ROMs of the last stages of the 1,024-point and 512-point FFTs
(256 x 36 bits per lane) are listed there too.

Outputs
~~~~~~~

Each run writes ``build/synth/<build>/summary.txt``, a table of cells, area,
worst and total negative slack, peak memory and the worst path of every unit
and of the top. The top's cell count is the sum of the unit netlists and its
own logic.

.. list-table:: Files in ``build/synth/<build>/<unit>``
   :header-rows: 1

   * - File
     - Contents
   * - ``stat.txt``
     - Cell counts and area
   * - ``timing.txt``
     - Worst negative slack and total negative slack in ps
   * - ``worst_paths.txt``
     - The 40 worst endpoints, one line each
   * - ``failing_paths.txt``, ``failing_groups.txt``
     - Every failing endpoint, and the same folded over bit indices with
       the count of endpoints in each group
   * - ``paths.txt``
     - The 20 worst paths in full
   * - ``ram_paths.txt``
     - Paths from a macro's read data into a macro's inputs within one cycle
   * - ``drv.txt``
     - Slew, capacitance and fanout violations
   * - ``memories.txt``
     - Arrays mapped to flip-flops
   * - ``macros.txt``, ``rams.lib``, ``rams.lef``
     - The macros of the run, their Liberty cells and their abstracts
   * - ``netlist.v``, ``netlist_buffered.v``
     - The unit netlist as mapped, and after buffering
   * - ``yosys.time``, ``buffer.time``, ``sta.time``
     - Run time and peak memory of each step

To time the netlists of the last run again without synthesis, run
``python3 syn/run_synth.py --config full --sta-only``.

Results
~~~~~~~

The implementation guide lists the figures of every run, in its section
Synthesis, with the commit that each run measured. Cells are those of synthesis, and instances include the buffers.
Area excludes the RAM macros and the buffers. The slack of a unit timed alone
includes the 705 ps port budgets, so a path from an input port to an output
port has 940 ps for its logic.

The buffering step matters most on nets into many macros and on wide select
lines. On the RTL of commit ``8233eff`` the tile buffer's read address of
``sfr_doppler``, one net into 64 macros, missed the clock by 187 ps before
buffering. Buffering builds such trees and costs other paths up to about
250 ps where they pass through high-fanout nets. The worst path of
``sfr_detect`` at commit ``f083cba`` is such a net: one bit of the line read
tag in ``sfr_detect_seq`` selects the range value of all eight lanes.

No path runs from a macro's read data to a macro's input within one cycle in
any unit or in the top, because every wrapper has a read latency of two. The
stricter rule, from a wrapper's read data through arithmetic into another
RAM, is checked on the RTL by ``make pipeline``.

Pipeline rules
~~~~~~~~~~~~~~

``make pipeline`` runs ``syn/check_pipeline.py`` inside Yosys on the whole
``sfr_top`` at its default parameters. It elaborates with ``read_slang``,
which flattens the design, runs ``proc``, turns every array outside the RAM
wrapper into flip-flops, and then checks three rules on the word-level
netlist:

* Every ``$mul`` reads registers or constants on both operands, and its
  product passes two registers before any other cell reads it (the product
  register and one more).
* No path starting at a RAM wrapper's ``rd_data`` reaches an input of a RAM
  array (write data, write address, read address or enables) through an
  arithmetic cell (add, subtract, multiply, negate, compare) without a
  register in between. The walk follows every bit of every cell, so a cell
  counts as on the path when any of its inputs is.
* No array outside the RAM wrapper is larger than 4,096 bits, because the
  layout flow refuses a larger flip-flop memory.

The target exits with an error when a rule is broken or when the netlist has
no multiply or RAM to check, and it writes the violations to
``build/pipeline/report.txt``. It takes about ten minutes and is not part of
CI.

Three places meet the rules only through an extra register. The angle
gather registers its tile offset operand in the cycle before the product.
Ingest holds five early beats, so that its interference threshold product
has a second register. The detection sequencer registers the training-sum
write and keeps the job's word busy one cycle longer, so that no line RAM
read data passes through the adder into the sum RAM in one cycle. The
twiddle tables are folded, so the last 1,024-point and 512-point FFT stages
hold no full table of 9,216 bits per lane.
