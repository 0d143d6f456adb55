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
