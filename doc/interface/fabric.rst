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
   * - Reads outstanding of one head
     - 16
   * - Writes outstanding of the Doppler engine and point output together,
       of one head
     - 4
   * - Writes outstanding of the cube writer, of one head
     - 6

The per-head caps are described in `Per-head caps`_.

The memory may return R beats of different IDs interleaved and in any order
across IDs. Responses of one ID must return in request order, as AXI requires.

Arbitration
~~~~~~~~~~~

Reads and writes have separate arbiters, and each grants at most one burst per
cycle.

The read arbiter is a round robin over the clients with a read waiting (the
Doppler and angle engines).

The write arbiter counts beats. It reserves four fifths of the write beats
for the cube writer, whose bursts are all within their heads' write credit
rates.

Each head has a write credit regulator in the fabric. It keeps a signed level
in sixteenths of a byte like the token buckets (see `Token buckets`_), with
these settings:

.. list-table::
   :header-rows: 1

   * - Setting
     - Stream bucket enabled
     - Stream bucket disabled
   * - Rate (sixteenths of a byte per cycle)
     - ``min(rate, cap)``, with ``rate`` from ``STREAM_BUCKET[h]``
     - ``cap``
   * - Depth
     - 65,536 bytes
     - 65,536 bytes
   * - Level after reset
     - 65,536 bytes
     - 65,536 bytes

The cap divides 400 (25 bytes per cycle) among the heads in RUN and is
rounded down: 400, 200, 133 and 100 with one, two, three and four heads in
RUN, and 400 with none. A new rate applies from the second cycle after the
head states or the stream bucket settings change. The caps of the heads in
RUN add up to at most 25 bytes per cycle, within four fifths of the 32-byte
write channel (25.6 bytes per cycle).

The regulator acts where the stream bucket acts. The cube writer takes a
burst of head ``h`` from the head's segment generator into its shared write
queue only in a cycle in which the levels of ``h``'s regulator and of its
stream bucket, as registered at the start of the cycle, are both zero or
above. Taking the burst debits both by 32 bytes per beat, so the regulator's
level can drop to at most 512 bytes below zero. A burst that the regulator
holds waits in its head's chirp buffer, and the other heads' bursts are taken
meanwhile. A burst in the shared queue is never held back by a regulator.

Over any ``W`` cycles the bytes taken from a head are at most
``rate x W / 16`` plus 64 KB plus 512 bytes, with the regulator's rate. The
smallest cap, 100 with four heads in RUN, is 6.25 bytes per cycle, above the
peak input of one head (16 RX at 40 Msps, 6.03 bytes per cycle), so four
heads within that input (25.0 bytes per cycle) fit in four fifths of the
write channel. A head that writes faster than its rate, for example a
flooding head without a stream bucket, is held to that rate once it has
spent the depth (see `Flooding head`_).

The cube writer waits while it has a request at the arbiter or a granted
burst whose write data has not all been taken. A granted burst counts because
its data can sit behind other clients' write data, and the cube writer's next
request follows only once its write queue has drained. While the cube writer
waits it earns one credit per beat granted to it, up to 68 credits, and
another client may be granted only when the credits cover four credits per
beat of its burst plus four for the burst itself. The grant spends those
credits. When the cube writer stops waiting, the credits are cleared and the
other clients are granted freely. The cube writer therefore receives at least
four fifths of the write beats granted while it waits.

Between the Doppler engine and point output the write arbiter is a round
robin. Their writes together hold at most 8 of the 32 write slots until their
responses return, so the cube writer keeps the other 24. Every client makes
progress: the cube writer's requests are never held back by credits, its
granted data leaves in grant order, and the others are granted as soon as the
cube writer has earned enough credit or stops waiting.

Each client holds its requests in order, so a client's later request waits
behind its earlier one even when the two belong to different heads.

Flooding head
~~~~~~~~~~~~~

A head floods when its input exceeds its write credit rate for longer than
the regulator's depth lasts, for example a head that streams one beat per
cycle (16 bytes per cycle) with its stream bucket disabled. The cases below
follow such a head ``f`` while the other heads run normal frames.

* While the depth lasts (the onset), ``f``'s bursts enter the shared queue as
  fast as the write channel takes them. Its regulator passes 64 KB beyond its
  rate, which at 16 bytes per cycle and a rate of 6.25 takes about 6,700
  cycles. The cube writer waits nearly all of that time, so the Doppler
  engine and point output receive at least one fifth of the write beats
  granted meanwhile, as they would with four heads at the peak input.
* After the onset ``f``'s bursts enter at its regulator's rate. The rest wait
  in ``f``'s chirp buffer, its range jobs wait for chirp slots, and its
  ingest buffer overflows and drops frames with cause 5. ``f`` stays in RUN
  and its drops are counted in ``DROP_COUNT[5]``.
* Another head's burst waits at the entry to the shared queue for at most
  one burst of each other head, because the cube writer takes bursts from the
  heads in round robin. In the shared queue it waits behind at most 16
  requests and 64 beats, all granted at the cube writer's share, and never
  for one of the other clients' 8 write slots.
* The Doppler engine's and point output's writes of every head keep their 8
  slots and at least one fifth of the write beats while the cube writer
  waits, and all the beats while it does not.

A head that is not flooding but whose input exceeds 6.25 bytes per cycle is
outside the specification's 40 Msps per receive channel. Its regulator holds
none of its bursts while its cap is above its input, for example a
lone head at 1 RX and 800 Msps (7.5 bytes per cycle) or at 2 RX and 600 Msps
(11.3 bytes per cycle) under a cap of 400. With four heads in RUN the same
head is treated as flooding once it has passed 64 KB beyond 6.25 bytes per
cycle, and it can drop frames with cause 5.

Peak write rate
~~~~~~~~~~~~~~~

Four heads at 16 RX and 40 Msps deliver 4 x 16 x 40 Msps x 4 bytes =
10.24 GB/s. At the 425 MHz core clock that is 24.1 bytes per cycle, or 0.753
of the write channel's beats. With a memory that takes an AW and a W beat in
every cycle, the write channel carries it as follows.

* Each head's input is 6.03 bytes per cycle, below its write credit rate of
  6.25. A chirp of a head is at most 64 KB (``N = 1,024``), which is the
  regulator's depth, and the regulator refills 68 KB in the chirp's
  duration, so the regulator holds no segment while the cube writer writes
  each chirp before the next one is complete. The depth is one chirp so
  that a head that starts to flood passes at most 64 KB beyond its rate.
* While the cube writer waits it receives at least four fifths of the beats
  granted, 25.6 bytes per cycle, which is 6 % above the input.
* When the cube writer stops waiting its write queue is empty, so it is not
  behind. Until it waits again the other clients can be
  granted at most their 8 slots (128 beats), and the cube writer's next data
  leaves behind them, at most 128 cycles later. The input of those cycles
  (3.1 KB for four heads) waits in the heads' chirp and ingest buffers.
* The cube writer keeps at least 24 of the 32 write slots, one burst per
  slot. At 16 RX a segment is ``R_t x 64`` bytes, 128 bytes at the smallest
  tile height (``N_c = 512``). 24 slots of 128 bytes carry 24.1 bytes per cycle
  only while a write's response returns within 127 cycles of its grant. Each
  doubling of the segment size doubles that limit.

``top_peak_rate`` runs this load with response latencies of 10 to 80 cycles.
It requires the cube writer's share of the beats granted while it waits to
be at least four fifths, every head's ingest buffer (4,096 samples, 1,024
beats) to stay below its size at its highest fill, which it prints with the
margin left, and the other clients' writes to wait no longer than the bound
below.

Wait of the other clients' writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write request of the Doppler engine or point output can be granted in a
cycle in which it has passed its checks, one of the 8 slots is free, its head
holds fewer than 4 of them, fewer than 32 writes are outstanding, and the AW
path and the write order have room. When the 8 slots are taken, or its head
holds 4, it waits for a response, which depends on the memory alone. Counted
in the cycles in which it can be granted, and with a memory that takes a W
beat in every cycle, the request is granted within:

.. list-table::
   :header-rows: 1

   * - Cycles spent on
     - At most
   * - One burst of each other round robin member granted ahead of it
     - 2
   * - Cube writer grants while the credits do not cover the request
       or one of the two members ahead (68 credits each, at least one per
       grant)
     - 204
   * - Cycles in which nothing is granted because the cube writer waits only
       for its queued data, one W beat each: the data queued at the
       start (fewer than 32 writes, 496 beats), the cube writer's beats of the
       row above (3 x 83) and the members' bursts (2 x 16)
     - 777
   * - Total
     - 983

Each refused request granted meanwhile adds one cycle, and each cycle in
which the memory holds WREADY low adds one to the third row. In beats, the
request waits for at most 3 x 83 + 2 x 16 = 281 beats granted after it
arrives. Since each grant of another client follows at most 83 beats of the
cube writer, the other clients together keep at least 16 of every 99 beats
while they have 16-beat writes ready.

Per-head caps
~~~~~~~~~~~~~

The fabric counts the AXI transactions that each head has outstanding in
three pools, and a request that passes its checks is granted only while its
head holds fewer than the cap of its pool, in addition to the limits of the
whole port:

.. list-table::
   :header-rows: 1

   * - Pool
     - Transactions
     - Cap per head
   * - Reads
     - Doppler tile reads and angle gathers
     - 16
   * - Shared writes
     - Writes of the Doppler engine and point output (the 8 shared slots)
     - 4
   * - Cube writes
     - Writes of the cube writer
     - 6

A transaction is counted against the cap from the cycle in which the fabric
takes its request from the client until its last R beat or its B response is
received, as for the outstanding limits above. A request that the fabric
refuses (see `Local error completions`_) is counted from the same cycle until
its grant as a local completion, and takes no slot. The fabric takes a request
from a client only while the request's head has room under the cap of the
request's pool, so a request that the fabric has taken never waits for its
head's cap.

The fabric tells the Doppler engine in every cycle which heads have room in
the read pool and in the shared-write pool. The engine offers a request only
for a head with room, and while the head of its tile read or of its
write-back has none, it offers its other requests, so a head at its cap never
holds the engine's port. A request that the engine offers with room is taken
as soon as the port's pipeline can take it, whatever the other clients do,
because the fabric keeps the room of a request that has been offered with
room until the request is taken. When a head has exactly one unit left in a
pool that nobody's offered request holds, the unit goes to the pool's other
client (the angle engine or point output) while that client is offering a
request of the head, and to the Doppler engine otherwise.

The cube writer, the angle engine and point output do not look at the room.
A request of theirs whose head has no room waits at their port, and their
later requests wait behind it, whatever their heads. The cube writer's queue
is served oldest first, so a burst at its head's cap holds the cube writer's
later bursts of every head.

The caps of the reads and the shared writes are half of their pools, so that
one head whose responses are late holds at most half of the pool and the
other heads keep the other half. The cube writes are capped at a quarter of
the 24 write slots that the cube writer keeps, so that every head keeps its
own 6 whatever the others hold.

The caps set the latency at which a healthy head keeps its rate:

* The Doppler engine writes back one tile at a time at up to four samples
  (16 bytes) per cycle, one 16-beat burst every 32 cycles. A head's 4 shared
  write slots carry that rate only while each write's response returns within
  128 cycles of its grant. Between 128 and 256 cycles the write-back runs
  at ``4 x 512 / latency`` bytes per cycle, and the Doppler engine
  runs at that pace for every head. The Doppler rate of four samples per
  cycle and the use case 2 bound are therefore given for write responses
  within 128 cycles of their grant.
* A head's 16 reads carry 256 beats in flight, a Doppler tile read at one
  beat per cycle while the data return within 256 cycles of the grant. The
  angle engine's gathers of one cell take at most 25 beats.
* A head's 6 cube writes carry 6 x 128 bytes at the smallest segment, the
  peak input of 16 RX at 40 Msps (6.03 bytes per cycle) while each response
  returns within 127 cycles of its grant, which is the same condition as for
  the cube writer's 24 slots in `Peak write rate`_. Four heads at the peak
  input are then lossless. Larger segments raise the latency in proportion.

The caps contain one head with late responses. When two or more heads hold
their caps at once, the remaining heads keep only what is left of each pool.

Response limit
~~~~~~~~~~~~~~

Every AXI transaction of the fabric must be answered within a programmable
time. ``RESP_LIMIT`` holds the limit in cycles. It resets to 4,096 cycles (9.6
us at 425 MHz), and a value of zero turns the limit off. A memory system that
can take longer than the reset value to answer a healthy transaction must have
the limit raised before traffic starts, or its heads are stopped. The limit is
counted per AXI ID, because the responses of one ID return in request order:
only the oldest outstanding transaction of an ID can be answered next.

For each ID the fabric keeps one timer. The timer is loaded with
``RESP_LIMIT`` when a transaction of the ID is granted while the ID has no
transaction outstanding, and again when a transaction of the ID completes (its
last R beat or its B response is received) while another transaction of the ID
is outstanding. While the ID has a transaction outstanding the timer counts
down by one per cycle and holds at zero. The limit fires for the ID in the
cycle in which the timer steps from one to zero without a completion of the ID
in that cycle, unless the fabric has already answered the ID's oldest
transaction (see below), so a stopped head does not fire again for the
transactions that it has answered. A completion in that cycle is on time, and
a timer loaded with zero never fires. The oldest transaction of an ID
therefore has ``RESP_LIMIT`` cycles from the later of its own grant and the
completion of the transaction before it. A transaction with ``k`` transactions
of its ID ahead of it can wait at most ``(k + 1) x RESP_LIMIT`` cycles from
its grant without firing the limit. ``fabric_ctrl_evt[h].resp_late`` pulses
for the head ``h`` in ID bits 1:0 between ``RESP_LIMIT`` and ``RESP_LIMIT +
4`` cycles after the grant or completion that loaded the timer. A new value of
``RESP_LIMIT`` applies from the next load of each timer.

When the limit fires for an ID of head ``h``:

* The head's error domain treats the event as a fatal error with its own
  cause (see `Errors`_). A head in RUN is aborted, drains and halts, and
  ``STATUS`` bits 10 and 15, ``SAFETY_STATUS`` bit ``h`` and the interrupts
  are set where enabled. In any other state the event is only reported.
* Head ``h`` is stopped from the second cycle after the limit fires until
  none of its transactions is outstanding on AXI and the fabric has finished
  answering them, as below.

While a head is stopped:

* The fabric answers every outstanding AXI transaction of the head towards
  its client at once, without waiting for the memory: a read with its beats
  that have not yet been delivered, each with ``err`` = 1, zero data and
  ``last`` on the final beat, and a write with one response with ``err`` = 1.
  The answers of one ID are given in request order, one beat or response per
  cycle, in cycles in which no AXI response of their direction is delivered
  to a client. They come before any local completion of that direction. A
  write's answer can come before all of its beats have been taken from its
  client, and the beats are still taken and written.
* Every response of the head that arrives from AXI is still received
  (``RREADY`` and ``BREADY`` stay high) and counted as a completion. If the
  fabric has already answered its transaction it is discarded and reaches no
  client. Otherwise it is delivered with ``err`` = 1. Either way it raises no
  bus-error event, whatever its ``xRESP``.
* Every request of the head is refused like a firewall violation, without a
  firewall event, and completed locally (see `Local error completions`_). A
  request of the head that waits at its cap is therefore taken from its
  client's port at most four cycles after the limit fires.

An answered transaction keeps its slot, its pool's count and its place in its
ID until its AXI response arrives, because an AXI master cannot abandon a
transaction. ``fabric_sched_busy`` stays set for its slot over the same time
(see `Outstanding work per slot`_), so the head's drain ends only when every
late response has arrived, while no client waits for one. The head's work is
stale by then (its epoch changed at the abort), and no new frame of the head
can start before its drain has ended.

A response that never arrives keeps the head in DRAINING. The drain timeout
is reported after 2^20 cycles, the head keeps at most its caps of slots, and
the other heads run on with the rest. Neither the soft reset nor
``HEAD_ENABLE`` takes a head out of DRAINING. Only a core reset, together
with the reset of the AXI interconnect, clears the head and its slots.

A head whose responses are late costs another head at most the following:

* Slots: up to 16 reads, 4 shared writes and 6 cube writes, from the late
  transactions' grants until their responses arrive.
* Before the limit fires, a request of the late head that waits at its cap
  of the cube writer's or point output's pool holds that client's port, and
  the client's requests of other heads behind it, until one of the head's
  transactions of that pool completes or the limit fires. That is at most
  ``RESP_LIMIT + 4`` cycles after the last completion of the head's oldest
  waiting ID, once per fault. The Doppler engine never waits at a cap (see
  `Per-head caps`_). A client that waits for the late data itself
  (a Doppler tile read or an angle gather) waits at most ``RESP_LIMIT + 4``
  cycles after the load of that ID's timer, and a Doppler write-back waits
  as described in `Slow heads`_.
* After the limit fires, the head's outstanding transactions are answered
  within the cycles of their beats (at most 16 x 16 read beats and 10 write
  responses) that carry no AXI response of their direction. Each request of
  the head that reaches the arbiter after that is refused and costs as a
  refused request (see `Local error completions`_). The abort purges the head
  within eight cycles of the limit firing, and no client offers a request of
  a purged head after that.

Slow heads
^^^^^^^^^^

.. note::

   The write-back park and the room flag ``doppler_sched_room`` are not in
   the RTL of this release. Until they are built, the write-back of a slow
   head waits for its write room with the tile's beats in the beat queue, and
   the engine waits with it for every head, up to ``(b / 4) x RESP_LIMIT``
   cycles for a tile of ``b`` bursts. The room that the fabric reserves for a
   taken request is built, so a request of a head at its cap does not hold
   the engine's request port.

A head whose responses are slow but each arrive within ``RESP_LIMIT`` never
fires the limit, and it stays in RUN. Its requests never hold the Doppler
engine's port, because the engine offers only requests of heads with room.
What such a head costs the other heads beyond that depends on the client.

.. list-table::
   :header-rows: 1

   * - Client
     - What waits for the slow head
     - Cost to the other heads
   * - Doppler engine, write-back
     - The head's own tiles. Once its write-back has held up the engine for
       32 cycles waiting for room, the rest of the tile and every later tile
       of the head go into the engine's write-back park, which issues them at
       the head's pace. The head gets no new tile until the park is empty,
       so its Doppler turns idle meanwhile
     - At most 40 cycles of the engine each time a tile of the head enters
       the empty park. The park's bursts take the write slots, grants and W
       beats that the tiles would have taken without the park
   * - Doppler engine, tile reads
     - The reader and the tile's buffer until the last beat of the tile has
       arrived, and the feed of every later tile
     - Up to ``(r / 16) x RESP_LIMIT`` cycles for a tile of ``r`` read
       bursts. Not contained
   * - Angle engine, gather data
     - The gather of the head's cell, and the later cells behind it in the
       engine
     - Up to ``RESP_LIMIT`` cycles per gather. Not contained
   * - Cube writer, angle engine and point output
     - The client's port, for a request of the head beyond its cap
     - Up to ``RESP_LIMIT`` cycles per request of the head beyond its cap.
       Not contained

A request of the cube writer, the angle engine or point output that waits at
its port for its head's room holds that port, and the client's later
requests of other heads wait behind it. Stopping a head whose requests wait
there too often is not a remedy, because a head's ring writes also wait for
the shared units that its own slow write-back holds, which costs no other
head anything when the head runs alone.

The containment of use case 3 therefore holds for a slow Doppler write-back,
and for the other clients and for tile reads only for responses that are
late beyond ``RESP_LIMIT``. Set ``RESP_LIMIT`` to the response time that your memory
system guarantees to a healthy transaction, counted from its grant and
including the time that its address and write data wait behind other
transactions. The park contains one slow head at a time. A second head whose
write-back waits for room while the park holds another head's tiles waits in
the writer, as every head did before the park, up to
``(b / 4) x RESP_LIMIT`` cycles for a tile of ``b`` bursts.

Firewall
~~~~~~~~

Every request is checked before it can be granted. A request passes when all
of the following hold for its head ``h``:

* ``h`` is a head of the build.
* The address is 32-byte aligned.
* The whole burst lies inside the window:
  ``window_base[h] <= addr`` and ``addr + 32 (len + 1) <= window_base[h] + window_size[h]``.
* The burst does not cross a 4 KB boundary.

A head with a window size of zero therefore passes nothing. A request that
fails the check is refused. It never reaches the AXI port,
``fabric_ctrl_evt[h].firewall`` pulses once for it, which makes the head
fatal, and its client receives a local error completion instead. A request
whose client and head already have a local completion waiting is refused as
well, without a firewall event, so that no AXI transaction of that ID is
issued behind a local completion and the ID's responses stay in order. Such
requests belong to a head that is already fatal.

Local error completions
~~~~~~~~~~~~~~~~~~~~~~~

Reads and writes each have a local completion queue of 16 entries. A refused
request is granted like any other request of its direction, takes the place
of one grant, is not counted as outstanding on AXI and is placed in the
queue. A refused request is granted only while its queue has a free entry. A
request that passes never waits for the queue.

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

The queue is served in order. Its front entry is delivered once every
transaction of the same client and head that was granted before it has
completed or, for a stopped head, has been answered by the fabric (see
`Response limit`_). Its read beats, or its write response after its last beat has been
taken, are delivered one per cycle in cycles in which no AXI response of that
direction is delivered to a client. A local completion therefore never delays
an AXI response, and it takes as many cycles without an AXI response of its
direction as it has beats (one for a write), however long the AXI responses of
other IDs keep that channel busy.

Other heads are delayed by a refused request only as follows:

* It takes one grant cycle of its direction's arbiter.
* A refused write's beats are taken from its client at one per cycle in grant
  order, so the write data of later writes waits at most ``len + 1 <= 16``
  cycles behind it.
* When the queue is full, a refused request waits at its client's port until
  the front entry is delivered, and the client's later requests of other heads
  wait behind it. The front entry is delivered once the AXI responses of its
  ID have returned, followed by at most 16 cycles without an AXI response of
  its direction.

A head's refused requests end when its abort stops its clients. The abort
moves the head's slots to ABORTING and raises its purge within four cycles of
the firewall event, and no client issues a request of a purged head or of a
stale slot after that (the cube writer drops such queued bursts, see below).
The refused requests of one violation are therefore those already offered at
the fabric's ports and in the clients' output registers by then. A violating
head delays a transaction of another head by at most 17 cycles for each of
its refused requests granted ahead of it in the same client, and by the time
given for a full queue only when 16 refused requests are waiting. A refused
write's beats are dropped on its client's own path, so they never hold the
write data of another client.

Bus errors
~~~~~~~~~~

An R beat or B response with ``xRESP`` of SLVERR (2'b10) or DECERR (2'b11) is
a bus error. It is attributed to the head in ID bits 1:0,
``fabric_ctrl_evt[h].bus_error`` pulses for it, and the data or response is
still delivered to the client with ``err`` = 1. The two codes are treated
alike everywhere. An OKAY or EXOKAY response is treated as success. An error
response of one head never changes the responses of another head.

.. list-table::
   :header-rows: 1

   * - Client
     - On ``err`` (bus error, local completion or late response)
   * - Cube writer
     - Counts the response as returned and issues the slot's remaining queued
       bursts only while the slot's epoch is unchanged
   * - Doppler engine
     - Abandons the tile (no further reads or write bursts, no fence) and
       retires it. A write error also abandons the head's other tiles in the
       engine and suppresses the fences of its tiles still waiting for
       responses. The head's remaining responses are still taken and counted
   * - Angle engine
     - Uses the data as it is. The head's abort makes the item stale, so its
       message is discarded
   * - Point output
     - Advances ``RING_WR_PTR`` over the burst's entries, and reports a
       summary in the burst without counting a frame done

In every case the head becomes fatal through the fabric's event: its slots go
ABORTING, it drains, and it halts with ``SAFETY_STATUS`` bit ``h``, ``STATUS``
bit 10 and the interrupts where enabled. The fatal error is reported once per
abort, whatever the number of error responses.

Writes of an aborted slot
~~~~~~~~~~~~~~~~~~~~~~~~~

The cube writer keeps up to 16 bursts queued for the fabric. A queued burst
whose slot's epoch differs from the slot's current epoch when it reaches the
front of the queue is never issued. Its beats are removed from the queue at
one per cycle and it leaves the slot's queued count in the same way as an
issued burst with its response, so the slot's busy bit clears and the drain
can end. From the cycle after an epoch change no burst of the old epoch is
granted.

Token buckets
~~~~~~~~~~~~~

Each head has two regulators, a stream bucket and a job bucket. Each keeps a
signed level in sixteenths of a byte. In every cycle the level becomes
``min(16 x depth, level + rate - 16 x debit)``, where ``rate`` is the
register's rate field (sixteenths of a byte per cycle, that is bytes per 16
cycles) and ``debit`` the bytes charged in that cycle. While a bucket's enable
bit is clear its level is set to ``16 x depth`` in every cycle and it holds
nothing back. This is the state after reset. The level is kept through the
head's states and refills while the head is idle.

Stream bucket
^^^^^^^^^^^^^

The stream bucket meters only the head's own cube-writer segments. The cube
writer takes a burst of head ``h`` from the head's segment generator into its
shared write queue only in a cycle in which the level of ``h``'s stream
bucket, as registered at the start of the cycle, is zero or above. Taking the
burst debits 32 bytes for each of its beats, partial beats included. The level
can so drop to at most 512 bytes below zero. A burst in the shared queue is never held back
by a bucket, and the other heads' bursts are taken while one head's bucket is
below zero.

Over any ``W`` cycles the bytes taken from a head are at most
``rate x W / 16`` plus the depth plus 512 bytes. While the head always has a
burst ready and the shared write queue takes it at once, they are also at
least ``rate x W / 16`` minus 512 bytes. A
rate of zero with the bucket enabled stops the head's segments once the level
is below zero.

The rate of an enabled stream bucket, limited to the cap, is also the rate of
the head's write credit regulator, which holds the head's bursts at the same
point (see `Arbitration`_).

A starved head sees its own pipeline fill up. Its chirp buffers stay full, its
range jobs are not admitted, its ingest buffer overflows and ingest drops the
rest of the frame with cause 5, counted in ``DROP_COUNT[5]``. Frames that are
late but complete are reported as deadline misses. The other heads are not
affected, because the held bursts stay in the head's own chirp buffer, the
range round robin passes a head without an admitted job, and the shared write
queue holds only bursts already taken.

Job bucket
^^^^^^^^^^

The job bucket pays for the memory traffic of a head's Doppler tiles and
angle items. The scheduler admits a job only in a cycle in which the level of
its head's job bucket, as registered at the start of the cycle, is at least
16 times the job's byte cost, and it debits the cost in the dispatch's
decision cycle. A Doppler and an angle dispatch of the same head in one cycle
are checked against the same level and both debited, so the level can drop
below zero by at most the smaller of the two costs. An admitted job's requests are
never held back by a bucket. Stale items are admitted without the bucket
condition and are not debited.

.. list-table::
   :header-rows: 1

   * - Job
     - Byte cost
   * - Doppler tile
     - ``32 x (R_t N_c N_rx / 8 + ceil(R_t D' N_tx N_rx / 8))``: the tile reads
       and the beats of its VC write-back
   * - Angle cell
     - ``32 x ceil((4 N_tx N_rx + 28) / 32) + 16``: the largest gather a cell
       of the frame can need and its record
   * - Frame-end marker
     - 16, the summary record

The costs are taken from the slot's snapshot. For the CI scene (``N = 256``,
``N_c = 64``, 16 RX, ``B = 4``, 3 TX) a tile costs 114,688 bytes and a cell
240 bytes, although a CI cell's gather needs only six beats.

When the bucket is enabled at the check of a commit, the configuration check
refuses the set unless ``JOB_DEPTH`` is at least the largest of the three
costs computed from the pending set, so every job can be admitted once the
level is full. A bucket enabled or a depth lowered after the check can hold
the head's jobs until the depth is raised again. This only affects that
head.

A starved head's tiles and cells wait. Its frames finish late, each late frame
is reported as a deadline miss, and its slots stay busy, so its later frames
find no free slot and are dropped at frame start with cause 6. The other heads
are not affected, because a head without an admitted job idles its own
reserved turn, which keeps its length in counted cycles, so the other heads'
turns keep their length and their place, and no shared engine ever waits
inside a job for a bucket.

Outstanding work per slot
~~~~~~~~~~~~~~~~~~~~~~~~~

``fabric_sched_busy[h][s]`` is set from the cycle after the fabric accepts a
request of head ``h`` and slot ``s`` until the cycle in which the last read
beat or the write response of that request is presented to the client,
including local error completions. A transaction that the fabric has
answered for a stopped head keeps the bit set until its AXI response has been
received. The scheduler uses it to decide when a slot is drained.

The Doppler engine frees a tile's context when its write-back beats have left,
before their responses return. The tile's fence waits in its head's fence
queue in the engine until the last response of the tile has returned, and
that entry keeps ``doppler_sched_busy[h][s]`` set, so a slot is not drained
while a fence of it is pending. A tile's fence is sent only after every write
response of the tile, in the order the head's tiles were dispatched, and a
gather is admitted only from a fenced tile. A tile in the engine's write-back
park keeps the bit set until its last beat has been sent, after which its
fence queue entry keeps it. The write responses of one head never hold a
context, a tile buffer or the fences of another head.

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
   * - A request of a head that holds its cap of a pool
     - Not offered by the Doppler engine, which offers its other requests
       meanwhile. A request of another client waits at its port until one of
       the head's counted requests of that pool completes or is refused, or
       the head is stopped
   * - A request of a stopped head (its response limit has fired)
     - Refused and completed locally, after the fabric's answers to the
       head's earlier transactions of the same ID
   * - An AXI response of a stopped head
     - Counted. Discarded if the fabric has answered its transaction,
       otherwise delivered with ``err`` = 1. No bus-error event
   * - A response received in the cycle in which its ID's timer reaches zero
     - On time. The limit does not fire for it
   * - The fabric's answers and an AXI response of the same direction in one
       cycle
     - The AXI response is delivered first, the answer in a later cycle
   * - A refused request and later requests of other heads in the same
       client
     - The later requests are granted after it, each delayed by at most one
       grant cycle, and by at most 16 write data cycles for a refused write
   * - A cube writer request and another client both waiting to write
     - The cube writer is granted unless the other client has enough credit
   * - Another client's write request while the cube writer's granted data
       is still queued and the cube writer has no request at the arbiter
     - The other client is granted only when the credits cover it
   * - Doppler engine and point output both waiting to write
     - Round robin, with the credit rule above while the cube writer waits
   * - Doppler and angle engine both waiting to read
     - Round robin
