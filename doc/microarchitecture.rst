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
