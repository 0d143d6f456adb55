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
       to the range pipelines, Doppler and angle engines, admission, deadline
       monitors, engine-time counters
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
     - Read and write arbiters, AXI IDs, outstanding limits, firewall,
       token buckets, outstanding counts per slot, error attribution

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
the job has no sample position at or above ``N``. Each lane of each
multiplier reads its own constant table, indexed by ``{k1 + 2 k2, beat bits
below the span}``. The tables are generated by ``rtl/fft/gen_twiddle.py`` with
the rounding of the interface specification.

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
     - ``sfr_angle_place``
     - Calibration and geometry tables, two channels per cycle through the
       calibration product, grid banks
   * - Azimuth
     - ``sfr_angle_azimuth``
     - Row feeder, azimuth FFT, row spectra, power sums, running peak
   * - Elevation
     - ``sfr_angle_elevation``
     - Neighbour and column reads, elevation FFT or the size-1 and size-2
       transforms, power, running peak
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
differs from ``sched_slot_epoch`` at that moment is stale. Stale items and
frame-end markers issue no reads and carry no data. They still pass every
stage in order, and each crosses the azimuth and elevation cores as one
4-point dummy beat, which costs one cycle per core.

Gathers
~~~~~~~

The byte address of a cell's first channel is
``cube_base[slot] + (tile(r) R_t N_c N_rx + ((r mod R_t) D' + d') N_tx N_rx) 4``
with both products registered twice. The gather covers every 32-byte beat
that holds one of the cell's ``N_tx N_rx`` channels, at most 25 beats, split
into bursts of at most 16 beats that end at the next 4 KB boundary. Each
burst is issued only if the item's epoch still matches, so an item that turns
stale stops issuing but still waits for the bursts already issued.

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
saturation of the 16-bit rounding of ``A`` or ``E``. Markers and items that
were stale when gathered report nothing.

Output, frame done and busy
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Messages wait in an output queue of 8. The feeder reserves a place for every
item it starts, so the stages behind it never stall. ``angle_output_valid``
and ``angle_output_msg`` come from the queue and hold while not taken.

``angle_sched_frame_done_valid`` pulses in the cycle after point output takes
a marker message, with the marker's tag, when the marker's epoch still
matches ``sched_slot_epoch``. Every gather of the head accepted before the
marker has returned by then. A stale marker is answered by its message but
gives no frame-done pulse.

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
       mid-traffic. That slot's messages are checked for order and tag only,
       its marker must give no frame-done pulse, and the checker requires
       every newly raised request to carry a current epoch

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
