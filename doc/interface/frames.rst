Each head owns two frame slots, one for each of its cube buffers. A slot holds
the frame's state, epoch, frame number, settings snapshot and two sticky flags
(saturation and deadline). Slot ``s`` of a frame uses cube buffer
``cube_base[s]``. Every piece of work of a frame carries the tag (head, slot,
epoch), and a result whose epoch differs from the slot's current epoch is
discarded wherever it surfaces.

Slot states
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Left when
   * - FREE
     - The slot and its cube buffer are unused
     - An accepted frame start (to FILLING)
   * - FILLING
     - Channel-chirps of the frame are transformed and written to the cube
     - The cube writer reports the frame's last write response (to WRITTEN)
   * - WRITTEN
     - Every range sample of the frame has its write response
     - The frame's first Doppler tile is dispatched (to TRANSFORMING)
   * - TRANSFORMING
     - Doppler tiles are dispatched in order and fenced in order
     - The last tile is fenced (to GATHERING)
   * - GATHERING
     - Detected cells are gathered from fenced tiles
     - The frame-end marker has been reported back by the angle engine and no
       unit holds work of the slot (to FREE)
   * - ABORTING
     - The frame was dropped or its head aborted, and its work drains
     - No unit holds work of the slot (to FREE)

A slot enters ABORTING from any state other than FREE. Its epoch advances by one
(modulo 16) every time it enters ABORTING and never otherwise, and it is not
reset by a head abort or a head start. "No unit holds work of the slot" means
that in one cycle the busy bits of ingest, the range pipelines, the cube
writer, the Doppler engine, detection, the angle engine, point output and the
memory fabric for that slot are all clear. The point ring is not on this path:
a summary dropped on a full ring never keeps a slot.

Admission of a frame
~~~~~~~~~~~~~~~~~~~~

A frame start takes the lower-numbered free slot of its head. The frame is
refused (and dropped with cause 6) when no slot is free, and also while the
head is draining after an abort. In the cycle of an accepted frame start the
slot snapshots the committed settings of the head and takes the head's frame
counter as its frame number. Its saturation and deadline flags are cleared.
The frame counter counts every frame start of the head, accepted or not, and
restarts from zero when the head is started.

A frame start accepted in the same cycle as a head abort is aborted with the
head. A frame start that arrives one cycle after another sees the first one's
slot as taken.

Dispatch order
~~~~~~~~~~~~~~

Range work is one channel-chirp per dispatch. A head has at most one
channel-chirp entering a range pipeline at a time. Its next channel-chirp may
follow into the same pipeline at once, and goes to the other pipeline only
after every earlier output of the head has left the pipelines. Channel-chirps
are tagged with the head's older FILLING slot until that slot has received all
``N_c x N_rx`` of its channel-chirps, and with the newer one after that.

Doppler tiles of a slot are dispatched in order 0 to ``N / R_t - 1``, each
exactly once. A head's newer frame gets no tile while its older frame still
has tiles to dispatch (older frame FILLING, WRITTEN, or TRANSFORMING with tiles
left). A tile is admitted only when the Doppler engine is ready and the head's
detection line buffer has room.

Detected cells of a head are taken in queue order. A cell is admitted only
when the tile holding it (range bin ``>> log2 R_t``) is fenced, the head's
record staging has room and the angle engine is ready. A frame-end marker is
admitted only when its slot is GATHERING, that is when every tile of the frame
is fenced. An item whose epoch is stale is admitted without the fence
condition, and its result is discarded downstream.

Two dispatches of the same class (range, Doppler, angle) are at least two
cycles apart, so a pop never takes the same head twice in a row, and every
registered ready or room flag has seen a dispatch before the next decision.
No work of a draining head is dispatched.

Shares
~~~~~~

The Doppler and angle engines each have one weighted round robin over the
heads, with every share reserved. The round visits the heads in order 0 to 3.
Every enabled, running head that is not draining gets one turn per round, and
the turn lasts exactly the head's quantum, ``max(weight, 1) x base``, in engine
time. A head that is disabled, stopped or draining has no turn, and the round
passes it in one cycle.

Engine time is counted by a timer that is loaded with the quantum when the
turn starts. A dispatched job is charged its cost plus two cycles (the
decision cycle and the cycle in which the dispatch is on the output). Every
cycle in which the engine is ready and the head dispatches nothing is charged
one, whether the head has no admitted job or its job does not fit. Cycles in
which the engine is not ready are not charged. The turn ends in the cycle in
which the timer reaches zero, and the next head's turn starts in the cycle
after.

A job is dispatched in a turn only if its charge fits in the time left.
Otherwise the head idles to the end of its turn, and its unused time is never
carried into a later turn or lent to another head. A job that keeps the engine
busy longer than its charge delays the later turns by the excess but never
changes their length. A flooding head therefore never takes more than its
quantum per round, and the turns of the other heads start at the same cycles
whatever its load, up to the overruns of its jobs.

When exactly one head is enabled, it dispatches whenever it has an admitted
job and the engine is ready. A job that does not fit is dispatched anyway, and
a new turn of the same head starts in the next cycle without charging it.

.. list-table::
   :header-rows: 1

   * - Engine
     - Job cost in cycles
     - Base quantum
   * - Range pipelines
     - ``N / 4`` (input beats)
     - 256
   * - Doppler engine
     - ``R_t x N_c x N_rx / 4``
     - 4098
   * - Angle engine
     - 200 per cell, 16 per frame-end marker
     - 202

The Doppler and angle base quanta are the largest job cost plus the two
dispatch cycles, so a turn of weight ``w`` holds exactly ``w`` full tiles or
``w`` cells. Note that a smaller job leaves the rest of its turn idle when the
next job does not fit.

The range round robin uses the range weights but is work-conserving. A head
without an admitted channel-chirp is passed at once with its deficit cleared.
Otherwise its deficit grows by its quantum when its turn starts, each dispatch
subtracts the job's cost, and the turn ends when the next job costs more than
the deficit (the rest is kept for its next turn). It guarantees each head its
minimum share and is not held to a share target.

Deadlines
~~~~~~~~~

Each slot has a deadline monitor. It starts at the frame-end pulse of the frame
(cycle ``F``) and stops at the frame's summary report from point output (cycle
``S``, summary written or dropped). The frame is late when ``S - F`` exceeds
the snapshot's ``deadline``. The late flag is then set in cycle
``F + deadline + 1``, the head's deadline-miss event pulses once, and the
frame continues. Point output reads the flag when it builds the summary.
Aborted frames are not monitored.

Engine-time counters
~~~~~~~~~~~~~~~~~~~~

Each head has five 32-bit counters, cleared when the head is started. They
count job costs (in the units of the table above) at dispatch, not measured
engine cycles.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - ``range_time``
     - Range job costs of the head
   * - ``doppler_time``
     - Doppler tile costs of the head
   * - ``doppler_backlog_time``
     - Doppler tile costs dispatched while every enabled head had a tile
       waiting
   * - ``angle_time``
     - Angle item costs of the head
   * - ``angle_backlog_time``
     - Angle item costs dispatched while every enabled head had a queued item

A head's share of an engine is its backlog-gated count divided by the sum over
the heads.

Abort and drain
~~~~~~~~~~~~~~~

A head abort (soft reset or fatal error) moves every slot of the head that is
not FREE to ABORTING and advances its epoch. The head then drains: its purge
signal is held, no frame start is accepted, queued work of the head is dropped
and work already in an engine finishes and is discarded. The drain waits for
the busy bits of every unit, not only for outstanding memory transactions, so
a tile held inside the Doppler engine with nothing outstanding still keeps its
slot. When both slots are FREE, the drain ends and the drain-done event pulses.
If a drain has not ended after 2^20 cycles, the drain-timeout event pulses
once and the drain continues.

A frame drop from ingest moves only the head's open FILLING slot to ABORTING.
The head does not drain and its other slot continues.

Rules from the ownership model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slot protocol was model-checked with one head, two slots, frames of two
tiles with one chirp segment per tile, a one-bit epoch, and messages for frame
start, frame end and drop, range jobs, segment writes and responses, tile
dispatch, reads, NCI rows, write-back, fences, cell pops, gathers, frame done
and head abort at any point (``make model``). The model checks that no region
is written twice in a frame, no stale write lands in a slot that is not
ABORTING, tiles are read only after their write responses and gathered only
after their fences, NCI rows reach detection in frame order, every message
is expected by the state that receives it, and from every state every slot can
return to FREE and a frame can complete. It does not model the deadline
monitor, point output or the ring, more than one head, or token buckets. It
settled these rules:

* The drain waits for every busy bit, because the epoch wraps. With a drain
  that waits only for outstanding transactions, a job held across an abort
  outlives its slot and matches the slot's epoch again after enough aborts.
* A unit that counts per slot (such as the cube writer's write responses)
  restarts the count when the slot's epoch changes, not when the next tagged
  item arrives, because the epoch may have wrapped to the same value.
* A frame-end marker is popped only when its slot is GATHERING.
* Range dispatches are tagged with the slot that the channel-chirp belongs to,
  found by counting channel-chirps per slot.
* A head's newer frame gets no Doppler tile while its older frame has tiles
  left.

Cases from the model
~~~~~~~~~~~~~~~~~~~~

Each case below is a counterexample that the model found when one of the rules
above was left out. Every case is a top-level test stimulus.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - Tile held across an abort
     - Soft reset of a head after a Doppler tile's reads have returned and
       before its write-back, then repeated frame drops of that slot until its
       epoch has wrapped (16), then a good frame
     - The slot stays ABORTING until the tile is retired, the tile writes
       nothing after the drain, and the good frame matches the model
   * - Range job across an abort
     - Soft reset while a channel-chirp of the head is inside a range
       pipeline, then frames as above
     - No stale segment is written into the reused slot
   * - Response count across an abort
     - Soft reset after part of a frame's segment responses have returned,
       then 16 frame drops of the slot, then a good frame in the same slot
     - The good frame becomes WRITTEN only after all its own responses
   * - Marker before the last fence
     - A frame whose last tile has no detections, with a slow write-back of
       that tile
     - The marker waits for the last fence, and the summary follows all
       gathers
   * - Second frame during the first frame's last writes
     - A frame start in the other slot while the first frame's last
       channel-chirps are still being written, with different ``N_rx`` in the
       two frames
     - Every channel-chirp is tagged with its own frame's slot
   * - Both slots written
     - Two back-to-back frames of one head, the second becoming WRITTEN while
       the first still has tiles left
     - All tiles of the first frame are dispatched before any of the second

Ordering
~~~~~~~~

When several events meet on one slot in the same cycle, they take effect in
this order:

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - Head abort and any other event of the slot
     - The abort wins: the slot goes ABORTING with its epoch advanced once, and
       the other event is ignored (a fence, frame done or written report of
       the old epoch is stale from the next cycle on)
   * - Head abort and an accepted frame start on a FREE slot
     - The new frame is aborted: the slot goes ABORTING and its epoch advances
   * - Frame drop and a frame start of the same head
     - The drop applies to the open frame's slot and the start takes the
       other, free slot
   * - Release conditions met and a head abort
     - The slot goes ABORTING and is released in a later cycle
   * - Doppler dispatch and a fence of the same slot
     - Both are counted
   * - Summary report and the deadline cycle ``F + deadline + 1``
     - The frame is late
   * - A range dispatch that finds the head's buffer emptied by a drop
     - Ingest sends nothing and pulses its input-done for the head
   * - Reports with a stale epoch, or for a slot in another state
     - Ignored
