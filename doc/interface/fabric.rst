Four internal clients share the AXI master: the cube writer, the Doppler
engine, the angle engine and point output. The fabric checks every request
against its head's window, arbitrates, and returns each response to the client
that asked for it. This section describes the traffic that you see on the AXI
port and how it relates to the heads.

Transactions
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Client
     - ID bits 3:2
     - Reads
     - Writes
     - Burst lengths
   * - Cube writer
     - 0
     - no
     - chirp segments
     - 1 to 16 beats
   * - Doppler engine
     - 1
     - tile reads
     - VC write-back
     - 1 to 16 beats
   * - Angle engine
     - 2
     - cell gathers
     - no
     - 1 to 16 beats
   * - Point output
     - 3
     - no
     - ring records
     - 1 to 16 beats

ID bits 1:0 carry the head. Every burst is INCR with ``AxSIZE`` = 5,
``AxCACHE`` = 4'b0011 and ``AxPROT`` = 3'b000, starts on a 32-byte boundary,
and stays inside one 4 KB page. Partial beats (cube segments, VC region ends,
single ring records) are written with byte strobes.

The AW, AR and W outputs are driven from registers. A burst's address and its
write data are independent: W beats can be presented before the matching AW
has been accepted, and AW can run ahead of W. W beats always follow AW order
and are never interleaved between bursts, and ``WLAST`` marks the last beat of
each burst. BREADY and RREADY are high whenever the core is out of reset.

Outstanding limits
~~~~~~~~~~~~~~~~~~

A transaction is outstanding from the cycle its request is granted until the
last R beat (reads) or the B response (writes) is received.

.. list-table::
   :header-rows: 1

   * - Limit
     - Value
   * - Reads outstanding
     - 32
   * - Writes outstanding
     - 32
   * - Writes outstanding of the Doppler engine and point output together
     - 8

The memory may return R beats of different IDs interleaved and in any order
across IDs. Responses of one ID must return in request order, as AXI requires.

Arbitration
~~~~~~~~~~~

Reads and writes have separate arbiters, and each grants at most one burst per
cycle.

The read arbiter is a round robin over the clients with a read waiting (the
Doppler and angle engines).

The write arbiter counts beats. While the cube writer has a request waiting,
it earns one credit per beat granted to it, up to 68 credits, and another
client may be granted only when the credits cover four credits per beat of
its burst plus four for the burst itself. The grant spends those credits.
When the cube writer has nothing waiting, the credits are cleared and the
other clients are granted freely. The cube writer therefore receives at least
four fifths of the write beats granted while it waits (81.6 % with 4-beat cube
segments against 16-beat Doppler bursts, measured by
``make -f dv/fabric/fabric.mk test``). Between the Doppler engine and point
output the write arbiter is a round robin. Every client makes progress: the
cube writer is never held back by credits, and the others are granted as soon
as the cube writer has earned enough credit or has nothing waiting.

Each client holds its requests in order, so a client's later request waits
behind its earlier one even when the two belong to different heads.

Firewall
~~~~~~~~

Every request is checked before it can be granted. A request passes when all
of the following hold for its head ``h``:

* ``h`` is a head of the build.
* The address is 32-byte aligned.
* The whole burst lies inside the window:
  ``window_base[h] <= addr`` and ``addr + 32 (len + 1) <= window_base[h] + window_size[h]``.
* The burst does not cross a 4 KB boundary.

A head with a window size of zero therefore passes nothing. A refused request
never reaches the AXI port. Its client receives a local error completion
instead, and ``fabric_ctrl_evt[h].firewall`` pulses once, which makes the head
fatal. The token-bucket settings are stored but not applied in this version,
so the fabric never holds a request back for a bucket.

Local error completions
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Request
     - Completion
   * - Read of ``len + 1`` beats
     - ``len + 1`` beats with ``err`` = 1 and zero data, ``last`` on the final
       beat
   * - Write of ``len + 1`` beats
     - The fabric takes all the request's beats from the client in its turn
       among the granted writes, discards them, and returns one write response
       with ``err`` = 1

A local completion is delivered only after every earlier transaction of the
same client and head has completed. While a local read completion is pending
no new read is granted, and while a local write completion is pending no new
write is granted, so that the AXI responses already in flight drain and the
completion cannot be overtaken. Only one local completion per direction is
pending at a time.

Bus errors
~~~~~~~~~~

SLVERR and DECERR responses are attributed to the head in ID bits 1:0.
``fabric_ctrl_evt[h].bus_error`` pulses for every R beat and every B response
with ``xRESP[1]`` set, and the data or response is still delivered to the
client with ``err`` = 1. An error response of one head never changes the
responses of another head. An OKAY or EXOKAY response is treated as success.

Outstanding work per slot
~~~~~~~~~~~~~~~~~~~~~~~~~

``fabric_sched_busy[h][s]`` is set from the cycle after the fabric accepts a
request of head ``h`` and slot ``s`` until the cycle in which the last read
beat or the write response of that request is presented to the client,
including local error completions. The scheduler uses it to decide when a
slot is drained.

Point ring writes
~~~~~~~~~~~~~~~~~

Point output stages up to 32 messages per head and writes the accepted
records of one head as one burst of consecutive ring entries, two entries per
beat. A burst ends at 16 beats, at a 4 KB boundary, at the end of the ring,
after a summary record, or as soon as the head has no further staged record,
so a burst can be a single beat holding one record. A beat that holds only
one record is written with the strobes of its half. The ring size is taken
from ``size_log2`` limited to the range 6 to 16.

``RING_WR_PTR`` advances by a burst's entries when its write response
returns, bursts of one head in order. An error response advances it as well,
because the entries are already allocated, and the head becomes fatal through
its bus error. Such a burst's summary is reported to the scheduler but does not
count as a frame done.

Ordering
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Two requests of one client and head
     - Completed in request order, reads and writes each in their own order
   * - Requests of one client for different heads
     - Granted in request order, completed in any order
   * - Requests of different clients for one head
     - Independent, completed in any order
   * - A read and a write to the same address
     - Not ordered by the fabric. The clients issue a read of written data
       only after the write response (cube data) or the tile's fence (VC
       data)
   * - Two writes to overlapping bytes of different clients
     - Not ordered by the fabric. The memory layout never places them on the
       same bytes within a phase
   * - A refused request and an earlier request of the same client and head
     - The earlier request completes first
   * - A refused request and a later request of the same client and head
     - The local completion is delivered first
   * - A bus error and later requests of the same head
     - Later requests are still issued and complete normally. The head is
       stopped by the error domain, not by the fabric
   * - Cube writer and another client both waiting to write
     - The cube writer is granted unless the other client has enough credit
   * - Doppler and angle engine both waiting to read
     - Round robin
