Errors are contained at the smallest scope that covers them: a record, a
frame or a head. An error of one head never changes the records, slots or
shares of another head. The table gives each error as the scheduler handles
it. The register section gives the counter and interrupt register fields.

.. list-table::
   :header-rows: 1

   * - Event
     - Scope
     - Action
     - Counted and reported
   * - Marker out of place, wrong chirp length or count, link error flag,
       stream silent past ``stall_timeout``, ingest buffer overflow
     - Frame
     - Ingest drops the rest of the frame. Its slot goes ABORTING with a new
       epoch and returns to FREE once no unit holds its work. The head's
       other slot continues
     - Drop counter of the first cause, head interrupt where enabled. No
       summary is written
   * - No free slot at frame start
     - Frame
     - The frame is dropped whole and takes no slot
     - Drop cause 6, head interrupt where enabled. The frame start takes a
       frame number (see `Admission of a frame`_)
   * - Frame start of a head that is not in RUN, a draining head included
     - Frame
     - The frame is discarded uncounted and takes no slot
     - Not counted, no event
   * - Invalid configuration at commit
     - Head
     - The commit is refused and the frame runs with the active set. A head
       in IDLE or HALTED, or a draining head once it reaches either, refuses
       it without a frame (see `Configuration sets`_)
     - Configuration error status
   * - SLVERR or DECERR on any transaction of the head (cube writes, tile
       reads, VC write-back, gathers, ring writes), firewall violation,
       uncorrectable ECC in the head's data or tables
     - Head, fatal
     - Control aborts the head: both slots go ABORTING, the head drains, and
       the head halts until software starts it again. The fabric completes a
       refused request locally without holding other heads' requests
     - Error status, head interrupt, drain-done event. ECC adds ``STATUS``
       bit 14 and the ECC registers
   * - Response limit: read data or a write response of the head not
       received within ``RESP_LIMIT`` cycles
     - Head, fatal
     - As a bus error. The fabric also stops the head: it answers the head's
       outstanding transactions to their clients at once with ``err`` set,
       refuses its further requests, and discards the late responses when
       they arrive. The drain ends only when every late response has arrived
     - Error status, head interrupt, drain-done event. ``STATUS`` bit 15
       gives the cause
   * - Head soft reset
     - Head
     - As a fatal error, but the head returns to idle with its registers kept
     - Drain-done event
   * - Drain longer than 2^20 cycles
     - Head
     - The drain continues. A drain that waits for a response that never
       arrives ends only with a core reset, together with the reset of the
       AXI interconnect
     - Drain-timeout event, once per drain
   * - Ring full, or more detections than ``point_limit``
     - Record
     - The record is dropped and the frame continues
     - Drop counters, summary flags
   * - Stream bucket below zero
     - Head
     - The head's cube-writer bursts wait. Its range jobs are not admitted
       once its chirp buffers are full, and its ingest buffer overflows
     - Drop cause 5 for each frame dropped, deadline misses of late frames
   * - Job bucket below a job's cost
     - Head
     - The head's tiles and cells wait and its reserved turns idle. Its frames
       finish late and its later frames find no free slot
     - Deadline misses, drop cause 6
   * - Uncorrectable ECC in shared state
     - Safety
     - No head is stopped. The word is used as read
     - ``SAFETY_STATUS`` bit 12, ``ECC_STATUS``, ``ECC_FIRST``,
       ``ECC_COUNT``, ``irq_safety`` where enabled
   * - Corrected ECC in any RAM
     - Report
     - The corrected word is used
     - ``SAFETY_STATUS`` bit 13, ``ECC_STATUS``, ``ECC_FIRST``,
       ``ECC_COUNT``, ``irq_safety`` where enabled
   * - Deadline miss
     - Report
     - The slot's late flag is set and the frame continues
     - Deadline-miss event once per frame, summary flag
   * - FFT saturation in any stage of a frame's jobs
     - Report
     - The slot's saturation flag is set and the frame continues
     - Saturation events, summary flag

During a drain the scheduler holds ``sched_head_purge`` for the head. Units
then drop the head's queued work that has not started, admit none of its new
work, and let work already in an engine finish. Such work carries the old
epoch and its results are discarded. The drain ends in the first cycle in
which both slots of the head are FREE, and never before every unit's busy bit
and the fabric's outstanding bit of both slots have been clear. A drain
therefore lasts at most one job per engine plus the memory's response time,
unless a unit holds work without end or a response never arrives, which the
drain timeout reports. The other heads keep running meanwhile, and the
draining head holds at most its caps of the fabric's slots (see the memory
traffic section).
