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
refused (and dropped with cause 6) when no slot is free. Frame starts of a
head that is not in RUN, a draining head included, are discarded uncounted
(see `Stream ready`_). In the cycle of an accepted frame start the
slot snapshots the committed settings of the head and takes the head's frame
counter as its frame number. Its saturation and deadline flags are cleared.
The frame counter counts every frame start of the head in RUN, accepted or
not, and restarts from zero when the head is started.

A frame start accepted in the same cycle as a head abort is aborted with the
head. A frame start that arrives one cycle after another sees the first one's
slot as taken.

Dispatch order
~~~~~~~~~~~~~~

Range work is one channel-chirp per dispatch. A head has at most one
channel-chirp entering a range pipeline at a time: its next channel-chirp is
dispatched only after ingest has sent the last beat of the previous one. A
dispatch goes to a pipeline whose ingest egress can take a job, pipeline 0
when both can, whatever pipeline the head's earlier channel-chirps took. The
path from ingest through either pipeline to the cube writer has the same
fixed latency for every job size, so a head's channel-chirps reach the cube
writer in dispatch order, one after the other, and never from both pipelines
in the same cycle. Channel-chirps
are tagged with the head's older FILLING slot until that slot has received all
``N_c x N_rx`` of its channel-chirps, and with the newer one after that.

Doppler tiles of a slot are dispatched in order 0 to ``N / R_t - 1``, each
exactly once. A head's newer frame gets no tile while its older frame still
has tiles to dispatch (older frame FILLING, WRITTEN, or TRANSFORMING with tiles
left). A tile is admitted only when the Doppler engine is ready, the engine
has room for the head (``doppler_sched_room``: the head's tiles in the engine
leave room for one more tile in the engine's write-back park, and the head
does not own the park), the head's detection
line buffer has room and the head's job bucket covers the tile (see `Token
buckets`_).

The room flag ``doppler_sched_room`` belongs to the write-back park, which is
not in the RTL of this release (memory fabric, Slow heads), so the scheduler
admits a tile without it.

Detected cells of a head are taken in queue order. A cell is admitted only
when the tile holding it (range bin ``>> log2 R_t``) is fenced, the head's
record staging has room, the head's job bucket covers the cell and the angle
engine is ready. A frame-end marker is
admitted only when its slot is GATHERING, that is when every tile of the frame
is fenced, and, as a cell, when the head's record staging has room and the
head's job bucket covers it. An item whose epoch is stale is admitted without the fence and
bucket conditions, and its result is discarded downstream.

Two dispatches of the same class (range, Doppler, angle) are at least two
cycles apart, so a pop never takes the same head twice in a row, and every
registered ready or room flag has seen a dispatch before the next decision.
No work of a draining head is dispatched.

Shares
~~~~~~

The Doppler and angle engines each have one weighted round robin over the
heads, with every share reserved. The round visits the heads in order 0 to 3.
Membership follows what software wrote to ``HEAD_ENABLE``, not the head
state. Each head has a member flag that is set when a write of 1 to its
``HEAD_ENABLE`` bit takes it from IDLE to RUN, and cleared by a write of 0 to
that bit in any state but HALTED. A refused enable leaves the flag as it was.
A head is a member of both rounds while its flag is set or while it is not in
IDLE, and gets one turn per round. Only a head in RUN that is not draining
dispatches in its turn, so the turns of a draining, halted or idle member run
idle for their whole load, as the turns of a working head without an admitted
job do. A head that is not a member has no turn, and the round passes it in
one cycle. When exactly one head is a member, the end of its turn is followed
at once by its own next turn, so the round passes no other head. While no
head is a member, the round rests at head 0, so heads that join an empty
round in the same cycle always start with the lowest member's turn, whatever
the cycle of the join.

A fault, a frame drop, an abort or a soft reset of one head therefore never
takes it out of the round, and a head that software soft-resets and starts
again keeps its place, so the other heads' turns do not move. Only software
changes the members or their quanta, by writing ``HEAD_ENABLE`` or a weight.
A halted head keeps its share reserved, and after the soft reset it stays a
member in IDLE until a write of 0 to its bit. A write of 0 (or 1) to its
``HEAD_ENABLE`` bit while it is HALTED has no effect, so the head stays
HALTED and a member, and ``HEAD_ENABLE`` reads 0 for it as before. A write
of 0 while the head is DRAINING clears its flag, so the head leaves the round
when the drain ends in IDLE, and it does not change where the drain ends.
Because ``HEAD_ENABLE`` reads 1 only for heads in RUN, a read-modify-write of
the register clears the flag of a member that is in IDLE after a soft reset.
To keep such a head's turns, write 1 to its bit together with the others,
which also starts it again.

A turn that is running when its head leaves the round is cut short: it ends
in that cycle, and the next turn starts in the cycle after. A head leaves the
round only in IDLE, so it has not dispatched since it left RUN and its debt
is already zero. The cut turn's budget remainder or overdraw is dropped, and
jobs that the head dispatched before it left RUN are not charged (see `Engine
time charged as used`_). A cut turn is the only turn that lasts fewer counted
cycles than its head's quantum.

Each head has a quantum ``Q_h = max(w_h, 1) x base`` in engine cycles, where
``w_h`` is its weight for the engine and the base is ``TILE_SIZE / 4 + 2``
for the Doppler engine (4,098 at the default ``TILE_SIZE``) and 202 for the
angle engine. The quantum is computed from the
``WEIGHT`` register as it was three cycles before the turn starts, so a weight
written while the head runs applies from its next turn start.

Estimates
^^^^^^^^^

Every job is charged an estimate ``e`` of its hold time when it is
dispatched. The estimates are fixed per frame slot when the slot takes its
frame, from the snapshot, so a whole job takes exactly its estimate and a
correction is the exception.

.. list-table::
   :header-rows: 1

   * - Job
     - Estimate ``e`` in cycles
   * - Range channel-chirp
     - ``N / 4`` (input beats). Range jobs take exactly this, and their round
       robin is described below
   * - Doppler tile
     - ``F = R_t x N_rx x N_c / 4``, the feed time of a whole tile. The VC
       extraction of a range bin never takes longer than its transform (see
       "VC write-back" in the microarchitecture document), so a whole tile's
       hold time is ``F``, or ``F + 1`` when the extraction's last step falls
       after the feed's
   * - Angle cell
     - Set to ``max(ceil(N_tx x N_rx / 2), N_az / 4)`` when the slot takes its
       frame, and to the hold time of the slot's first reported cell with
       data from the cycle after that report on
   * - Frame-end marker
     - 16

Every cell with data of one frame has the same hold time, because its two
counts below depend only on the frame's settings and geometry bank, so the
angle estimate is exact from the slot's first report on. The initial angle
estimate is never above that hold time, so the cells dispatched before the
first report can only overrun. At most 32 angle items are between their
dispatch and their report.

Turns
^^^^^

A turn has a timer ``T`` that sets its length and a budget ``B`` that limits
its dispatches. Each head carries a signed debt ``D_h`` in engine cycles: the
engine time that its jobs were charged or held beyond the budgets of its
turns. The head pays the debt from the budgets of its later turns, and the
debt never changes the length of a turn.

When head ``h``'s turn starts, its timer is loaded with the current quantum
``Q_h``, and its budget and the head's debt are loaded as follows.

.. list-table::
   :header-rows: 1

   * - Debt before the start
     - Budget ``B``
     - Debt after the start
   * - ``D_h <= 0``
     - ``Q_h``
     - 0
   * - ``0 < D_h < Q_h``
     - ``Q_h - D_h``
     - 0
   * - ``D_h >= Q_h``
     - 0
     - ``D_h - Q_h``

A debt of a whole quantum or more therefore takes away the dispatches of the
turn, never the turn itself. A negative debt is forgiven, because the engine
time it stands for was reserved for the head and lay idle. The rule uses the
debt as it stands in the last cycle before the turn starts, after the ending
turn's overdraw has been added (or the debt cleared, see below). A report
that changes ``D_h`` at the same clock edge is added after the rule. The debt
of a head that is not in RUN, or is draining, is held at zero, so its turns
are loaded with ``B = T = Q_h``.

The timer decreases by one in every counted cycle of the turn, and the turn
ends in the cycle in which it reaches zero. The next turn starts in the cycle
after. A member's turn therefore lasts exactly ``Q_h`` counted cycles,
whatever the head's debt, load or state. Which cycles are counted depends on
the engine.

.. list-table::
   :header-rows: 1

   * - Engine
     - A cycle of the turn is counted when
   * - Doppler engine
     - ``doppler_sched_ready`` is high, or an earlier cycle of the turn was
       counted
   * - Angle engine
     - no angle item is between its dispatch and its hold report, or the
       oldest such item belongs to the turn's head, or an earlier cycle of
       the turn was counted

Either turn counts every cycle from its first counted cycle on. The cycles
that it does not count lie at its start, and their number depends only on
the jobs that earlier turns left in the engine, never on what the head does
in its own turn. A Doppler turn starts to count when the engine is first
ready (see `Engine ready`_). An angle turn starts to count when the engine
has reported every item that earlier turns dispatched to it, so the time in
which the engine works off another head's items is never counted in the
turn. The angle engine reports its items in acceptance order, and the oldest
item that it has not reported is the one that it is gathering or placing.
The oldest item is taken from the scheduler's queue of charges (see `Engine
time charged as used`_) as it stands after the previous clock edge.

Decisions are made in every cycle in which no dispatch of the same engine
class is on the scheduler's output, so two dispatches are at least two cycles
apart. A job of the head is dispatched in a decision cycle in which all of
these hold:

* the engine is ready (``doppler_sched_ready`` or ``angle_sched_ready``
  high),
* the head is in RUN and not draining, and the job is admitted,
* at least two cycles are left in the turn (``T >= 2``), with ``T`` as it
  stands in the decision cycle,
* in a shared turn (see below), the budget is above zero (``B > 0``), and
  the job fits in the cycles left in the turn (``e + 2 <= T`` and
  ``k <= T`` for a job of estimate ``e`` charged ``k``) unless the head has
  already dispatched in this turn or fewer than ``G = 1,024`` counted cycles
  of the turn have passed before this cycle (``T > Q_h - 1,024``).

In a shared turn the budget then decreases by the job's charge. Otherwise
nothing is dispatched. Time left in a turn is never lent to another head,
because lending it would let one head's load change another head's latency.

The charge depends on whether the turn is shared. A turn is shared when a
head other than the turn's own is a member in the last cycle before the turn
starts, the cycle in which the start rule is applied. A member that joins or
leaves during the turn does not change the turn's charges. A turn that is not
shared belongs to the only member, whose dispatches move no other head's
turns, so its budget neither limits nor takes its dispatches, and the head
dispatches whenever the engine is ready. Its jobs are still queued with the
charge that the table gives, which the reports correct.

.. list-table::
   :header-rows: 1

   * - Engine
     - Charge of a dispatch
   * - Angle engine
     - ``max(e, 32)``, not taken from the budget in a turn that is not shared
   * - Doppler engine, shared turn
     - ``e + 2``
   * - Doppler engine, turn that is not shared
     - ``max(e, 2)``, not taken from the budget

The angle charge is the estimate alone because a backlogged engine works a
job for ``e`` cycles, and the decision and output cycles of its dispatch
overlap the work on the jobs ahead of it. It is never less than 32 cycles,
because every item takes one of the engine's four gather slots while its
gather reads are outstanding, and with gathers of about 128 cycles the
engine cannot take items faster than one per 32 cycles whatever their hold
time. The engine time of an angle item is counted with the same floor (see
`Engine time charged as used`_), so a head of short cells gets its share of
the engine's items in that time, and its turn holds at most ``Q_h / 32 + 1``
items.

A Doppler tile in a shared turn is charged the two cycles as well, because
the Doppler base is the largest tile's estimate plus two. A full tile then
spends a whole weight-1 quantum, and a turn of weight ``w`` with full tiles
takes exactly ``w`` of them and ends with ``B = 0``. The two cycles are at
most 0.4% of the smallest Doppler tile (512 cycles), so they change the
Doppler shares by less than that. A head that is the only member keeps both
tile buffers fed, whatever the size of its tiles (see `Worked cases`_).

When a turn that was not shared ends and another head is then a member, the
head's debt is set to zero. A lone member's debt holds only the corrections
of its jobs, which no other head was waiting for, and carried into a shared
round it would hold back the head's first dispatches. Its jobs still in the
engine keep the charge they were dispatched with, so their reports correct
the new debt by one or two cycles at most, or by the angle items' overrun of
their first estimate.

The fit test keeps the two cycles for every engine, so a job admitted late
in a turn still ends inside the turn when the engine is idle. It applies only
to a turn's first dispatch after the turn's first ``G`` counted cycles. A job
admitted within ``G`` counted cycles of the turn's first counted cycle is
dispatched in that turn even if it does not fit, and its overdraw goes to the
head's debt. ``G`` covers the waits that one head's traffic can add to
another head's admission (a write that waits up to 983 cycles under a
flooding head, see "Flooding head"), so such a wait delays a job by the wait
itself and not by a whole round. A job admitted later, in a turn in which its
head has not dispatched, is dispatched only if it fits, and otherwise waits
for the head's next turn. A head that has already dispatched in the turn may
overdraw its budget with its last job of the turn. This keeps the share of a
head whose jobs are comparable to its quantum (an angle item of up to 256
cycles against a quantum of 202), and it lets a job whose estimate is larger
than the quantum be dispatched at all. Because a dispatch needs ``T >= 2``,
its output cycle lies inside the turn, so the last cycle of a turn never
dispatches and the first cycle of every turn is a decision cycle.

The budget never exceeds the timer. In a counted cycle without a dispatch in
which ``B = T``, the budget decreases by one with the timer. When the turn
ends with a negative budget, the overdraw (the budget's magnitude) is added
to ``D_h``. A positive remainder is dropped. Only the last dispatch of a
turn, made with less budget than its charge, overdraws, and it overdraws by
less than its charge. A job whose estimate is larger than the quantum is paid
by turns without dispatches.

The work that a head's jobs leave in an engine after its turn ends is at
most its overdraw, plus the work that the engine still held from earlier
turns at the turn's first counted cycle, plus the memory time of the head's
last jobs, plus the two cycles of a dispatch into an idle engine. For the
Doppler engine that memory time is the column reads of the head's last tile,
because a tile's feed starts only when its reads have returned. A full tile
read in address order takes about 2,000 cycles, so a tile admitted with
exactly its charge left in a turn of an idle engine ends its feed that long
after the turn. The read time is not charged. The jobs of the turns that
follow wait behind this work, in the cycles that their turns do not count or
inside the engine. For the angle engine it is the gather reads of the head's
items that were dispatched but not yet worked when the turn ended.

For example, take a head of Doppler weight 1 (``Q_h = 4,098``) with full
tiles (``e = 4,096``) whose job bucket covers its next tile only in the
100th counted cycle of its turn. The tile is within ``G``, so it is
dispatched with ``T = B = 3,998`` and leaves ``B = -100``. The turn still
ends 4,098 counted cycles after its first, and the next turn is loaded with
``B = 4,000`` once the tile's report (``-2``) is in. Were the tile covered
only in the 1,100th counted cycle, ``T = 2,998`` would be past ``G`` and too
short for it, so the head would dispatch nothing in this turn and the tile
would go in the first counted cycle of the head's next turn, if the bucket
still covers it then.

A debt smaller than one charge is carried from turn to turn. With full
tiles a turn of weight ``w`` then still takes ``w`` tiles, its last one
overdraws by the same amount again, and the debt falls only by the reports'
one or two cycles per tile, or to zero at the first turn in which the head
has no tile to dispatch. Meanwhile the engine finishes each of the head's
turns up to that debt later than without it, so the next turns' jobs run up
to the debt plus one tile read later in wall-clock cycles, while every turn
still starts after the same number of counted cycles. An overdraw is less
than one charge (at most 4,097 cycles for the Doppler engine and 255 for the
angle engine), because only a turn's last dispatch overdraws and a dispatch
needs a budget above zero.

Worked cases
^^^^^^^^^^^^

The Doppler cases below use full tiles of ``e = 4,096`` cycles unless they
say otherwise, and a Doppler engine with two tile buffers.

Two members of Doppler weights 2 and 1 (quanta 8,196 and 4,098), both with
tiles always admitted, are charged 4,098 per tile. Their turns take exactly
two tiles and one tile and end with ``B = 0``, so neither overdraws, and
every round gives the heads their tiles in the ratio 2 to 1. A turn whose
last tile went into the second buffer leaves the engine busy for up to one
tile into the next turn, which counts from the next free buffer on.

A head of Doppler weight 2 in a shared round whose first tile of a frame is
admitted 100 counted cycles into its turn has ``T = B = 8,096`` then. The
tile is within ``G`` and leaves ``B = 3,998``. The second tile needs no fit
test and leaves ``B = -100``, so the turn ends after its 8,196 counted cycles
with a debt of 100. The two tiles' reports (``-2`` each) bring it to 96, so
the next turn is loaded with ``T = 8,196`` and ``B = 8,100``, takes two tiles
in its first counted cycles and ends with a debt of 96, and each later turn
of the frame with a debt four cycles smaller. Admitted 4,097 counted cycles
in, the first tile meets ``T = B = 4,099`` and fits, the second leaves
``B = -4,097``, and the later turns are loaded with ``B = 4,103``, 4,107 and
so on and take two tiles each. Admitted 4,099 or more counted cycles in, the
tile is past ``G`` and does not fit, so it waits for the next turn. In every
case each of the head's turns lasts 8,196 counted cycles and takes at most
two tiles, as when its first tile is admitted in the turn's first counted
cycle, so the other heads' turns start after the same number of counted
cycles. In wall-clock cycles the engine runs up to the debt behind, as
described under `Turns`_, until the head's first turn without a tile.

A head of Doppler weight 1 in a shared round whose tiles are 3,072 cycles
(12 RX and 64 chirps, charge 3,074) loads its first turn with
``T = B = 4,098``. Its first tile leaves ``B = 1,024``. When a second tile is
admitted before the turn ends, it needs no fit test and leaves
``B = -2,050``. Its next turns are loaded with budgets of about 2,048, 3,072
and 4,096 (each tile's report adds two cycles back), which take one, one or
two, and two tiles. Over many turns the charges equal the budgets, so the
head gets 4,098 / 3,074 tiles per turn on average, 4,096 engine cycles per
turn. When no second tile comes in time, each turn takes one tile and drops
the remainder. Every turn lasts 4,098 counted cycles either way.

A lone member of Doppler weight 1 (``Q = 4,098``) with tiles always admitted
dispatches a tile whenever the engine is ready, in whatever cycle of its
turns that falls, because its turns take nothing from their budget. Both tile
buffers therefore stay full, the reads of each tile overlap the feed ahead of
it, and the feeds follow each other at once, for full tiles of 4,096 cycles
and for tiles of 3,072 cycles alike. Its turns still last 4,098 counted cycles
each, so a head that joins waits at most the rest of the running turn.

A lone member of Doppler weight 1 that is joined by a second head finishes
its running turn as a lone turn. When that turn ends, its debt is set to
zero. Its next turn is shared, is loaded with ``B = 4,098`` and takes one
tile charged 4,098. The joining head's first turn counts from the cycle in which a tile
buffer is free, at most one tile feed and the reads of the lone head's last
tile after it starts.

The use case 2 heads hold the angle engine for 24, 8, 12 and 4 cycles per
cell at weights 4, 2, 1 and 1. Every cell is charged and counted 32 cycles,
so with every head backlogged a round takes about 25, 13, 6 and 6 cells of
the four heads, one per 32 counted cycles, which is about the rate at which
the engine gathers them. Each turn counts only from the cycle in which the
engine has reported the items of the turns before it, so a head whose turn
follows a head of long items loses none of its counted cycles to them, and
each head's engine time is in the ratio of the weights.

The turns of a halted head, a draining head and an idle member dispatch
nothing, so the charge does not apply to them. Each lasts its cycles that are
not counted and then its quantum, and the head's debt is zero.

A head that is soft-reset enters IDLE as a member, so its running turn is not
cut and runs to its quantum. Its later turns run idle until software starts
it again, and the other heads' turns stay where they were. A turn is cut only
when software writes 0 to the head's ``HEAD_ENABLE`` bit and the head is, or
then becomes, IDLE.

Engine time charged as used
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every Doppler tile and every angle item that enters its engine, stale or not,
is reported back to the scheduler exactly once with its head, its slot and its
hold time ``H``. The engine time of a Doppler tile is ``H``, and that of an
angle item is ``max(H, 32)``, the floor of its charge. A report in cycle
``c`` changes the head's debt by the engine time less ``k`` at the clock edge
that ends cycle ``c + 1``, where ``k`` is the charge that the job was
dispatched with. The scheduler keeps the charges of the jobs in each engine,
with their heads, in dispatch order, because both engines report in the
order in which they accepted the jobs. The debt saturates at ``2^23 - 1`` and at
``-(2^23 - 1)``. A report that arrives during the head's own turn changes
``D_h`` and not the running budget, so it applies at the head's next turn
start.

Correcting by the charge, and not by the estimate, keeps a full tile in a
shared turn from adding to the debt. Its report changes the debt by ``-2`` or
``-1``, which the next turn start forgives. Corrected by the estimate, a
tile held one cycle longer than its estimate would add one cycle to the debt
that the head's turns never pay back, since the charge already covers it,
and the budgets of the head's turns would fall by one cycle per tile.

A job holds its engine for as many cycles as the busier of the engine's two
serial stages works on it. Each stage counts the cycles in which it does work
of the job. Cycles in which a stage waits (for read data, for room in a ring
or a queue, for the fabric) are not counted, because their length depends on
the other heads' traffic, so the hold time of a job depends only on its own
settings and work.

.. list-table::
   :header-rows: 1

   * - Engine
     - Hold time ``H`` of a job
     - Reported
   * - Doppler engine
     - ``max(F, X)``. ``F`` counts the cycles in which a column beat of the
       tile is read into the transform. ``X`` counts the cycles in which the VC
       extraction issues a step of the tile (up to eight VC samples of one
       ``d'``). An abandoned or skipped tile counts only the work done
     - One cycle after both stages are done with the tile, in the order the
       tiles were accepted
   * - Angle engine
     - ``max(P, A)``. ``P`` counts the cycles in which placement writes the
       item into the grid: one per pair of channels and one more for each pair
       whose two channels are placed in the same grid lane (column modulo 4),
       that is ``ceil(N_tx x N_rx / 2) + C`` with ``C`` such pairs of the
       geometry bank, and zero for a frame-end marker or a stale item. ``A``
       is the number of beats the item feeds into the azimuth core,
       ``R x N_az / 4`` for an item with ``R`` occupied rows, and one dummy
       beat for a marker, a stale item or an empty grid
     - One cycle after the item enters the azimuth feeder, which then feeds
       its beats back to back

For example, a whole tile with ``N_rx = 1``, ``N_c = 128``, ``B = 8`` and
``N_tx = 7`` (``R_t = 128``) has ``F = 4096`` and at most ``X = 4096``
extraction steps, so in a shared turn it is charged 4,098 at dispatch and its
report changes the debt by ``-2`` or ``-1``. A tile whose reads are held back
by the memory holds the engine no longer in this count, because waits are
not counted. A cell with 8 occupied rows at ``N_az = 64``, 192 channels and
no lane conflicts has ``H = max(96, 128) = 128``. Its slot's estimate starts
at 96, so the cells dispatched before the first report add 32 each to the
debt, and later cells are charged 128. A cell of 4 RX and 1 TX at
``N_az = 16`` has ``H = 4``, and it is charged and counted 32 cycles.

While a head is not in RUN, or is draining, its debt is held at zero. An
abort, a soft reset, a fatal error or clearing the head's enable therefore
forgives the debt of the jobs still in the engines, and a restarted head
starts without debt. Its jobs are still reported and still counted in its
engine-time counters. The rest of such a job's hold falls into the turns that
follow, at most one tile and the items in the angle engine.

Engine ready
^^^^^^^^^^^^

Both ready signals are registered, and they fall only after an acceptance.
They gate every dispatch to their engine, and ``doppler_sched_ready`` also
starts the count of a Doppler turn. The count of an angle turn starts from
the scheduler's queue of charges instead (see `Turns`_).

.. list-table::
   :header-rows: 1

   * - Signal
     - High in a cycle exactly when
     - Low for at most
   * - ``doppler_sched_ready``
     - After the acceptances up to the previous cycle, the next of the four
       contexts (taken in ring order) and the next of the two tile buffers
       (taken alternately) are both free. A tile buffer is taken at
       acceptance and freed when the last column beat of its tile has been
       fed. A context is taken at acceptance and freed when its tile retires:
       its reads are finished or handed to its head's discard count, its
       columns are fed or skipped, its NCI is taken, its extraction is done
       and its write-back beats have left the engine, moved into the
       write-back park or been dropped. The
       tile's fence then waits in its head's fence queue, outside the
       contexts
     - The time until the older of the two tiles in the tile buffers has
       finished its reads and its feed of ``F`` cycles, or until the oldest
       tile holding a context has retired, whichever frees the missing
       resource. A tile waits for write responses only while its write-back
       waits for its head's write room, for as long as "Cost of a late head"
       in the microarchitecture document states
   * - ``angle_sched_ready``
     - The engine's input queue of 8 items held at most 4 items after the
       previous cycle's push and pop
     - The time until the gather stage has taken enough items from the
       queue to leave at most 4 (at most 4, because at most 4 pops are on
       their way to the queue). The gather stage takes an item when one of
       its 8 descriptors is free, that is when placement has finished an
       earlier item

Each not-ready stretch therefore ends when the engine has worked off part of
the jobs it already holds, so it is made of engine work (at most one tile's
feed, or the placement of the items ahead in the angle engine) and of memory
time (a tile's reads and write responses, the items' gather reads). This
specification does not bound the memory time in cycles while other heads
share the port. The cycles that a turn does not count are called ``U`` below:
for a Doppler turn the longest not-ready stretch at its start (``U_D``), and
for an angle turn the cycles at its start in which the engine still holds
items of earlier turns that it has not reported (``U_A``). ``U_A`` is made of
the work of at most 32 items and of their gathers. A gather of a head whose
response limit has fired is answered by the fabric at once with ``err`` beats
(see "Response limit"), which the gather stage takes like data beats, so the
item leaves its gather slot and passes the engine, and its message is
discarded downstream as stale. A late gather therefore holds the
engine for at most the response limit and the answer beats of the head's
outstanding reads, never for the late data.

A head is backlogged on the Doppler or angle engine in a cycle in which it
has a job that the engine can be given now. The head must be enabled (in
RUN and not draining), and its next job must meet every admission condition
of `Dispatch order`_ other than the engine's ready. The engine's ready and
the round robin's turn are not part of the condition, because they are the
scheduler's to give. Queued work that is not admitted does not make a head
backlogged. The conditions are these.

.. list-table::
   :header-rows: 1

   * - Engine
     - The enabled head is backlogged when all of these hold
   * - Doppler engine
     - The head has a next tile (a slot WRITTEN or TRANSFORMING with tiles
       not yet dispatched, the older frame's tiles first), its detection
       line buffer has room (``detect_sched_line_room``), its job bucket
       covers the tile, and every other per-head condition that `Dispatch
       order`_ puts on a tile holds
   * - Angle engine
     - The head's cell queue shows an item (``detect_sched_cell_valid``)
       that is admitted: a stale item, a frame-end marker of a GATHERING
       slot, or a cell of a TRANSFORMING or GATHERING slot whose tile is
       fenced. The head's record staging has room (``output_sched_room``),
       and its job bucket covers the item or the item is stale. This holds
       for a frame-end marker as for a cell

A cell that waits for its tile's fence, a tile that waits for line buffer
room and a job that the head's bucket does not yet cover therefore leave
their head not backlogged until the condition holds. Such a job cannot be
dispatched in any turn, and with reserved turns no later turn gives the time
back, so a share of engine time is only defined over the cycles in which the
heads have admitted work. The round robin dispatches in a head's turn only
in a cycle in which the head is backlogged (see `Turns`_), and the shares of
use case 2 and the backlog-gated engine-time counters are taken over whole
rounds in which every enabled head stays backlogged (see `Engine-time
counters`_).

Every term is taken as it stands after the previous clock edge. The head's
queue still shows a dispatched job in the dispatch's output cycle, so a head
whose only admitted job was just dispatched can stay backlogged for that one
cycle, and for no later cycle. A head abort clears the backlog in the cycle
after the abort, when the head starts to drain. At core reset no head is
backlogged. The definition changes no dispatch and no turn, so it costs no
head any engine time.

Bounds
^^^^^^

The bound is first counted in the counted cycles of the turns as defined
above, and a head that is not a member, which the round passes, counts as
one cycle. Let ``h`` be a member. Between the end of one of its turns and the
start of its next, the round visits every other head once. A member ``g``
runs a turn of exactly ``Q_g`` counted cycles, or fewer if the turn is cut
when ``g`` leaves, whether ``g`` works, is idle, halted or draining, or has a
debt. A head that is not a member is passed in one cycle, and a head that
is a member in any cycle between ``h``'s two turns counts as a member. When
``h`` is the only member, its next turn follows at once. Head ``h``'s next
turn therefore starts within

.. code-block:: text

   W_h = (sum of Q_g over the other members g) + (number of other heads that are not members)

counted cycles. In wall-clock cycles every other member's turn adds its
cycles that are not counted, so the next turn starts within
``W_h + (number of other members) x U`` cycles. For both engines ``U``
depends only on the jobs that earlier turns left in the engine.

If ``h`` is in RUN, not draining, has an admitted job at every decision of
its turn and ``D_h < Q_h`` when the turn starts, it dispatches in the first
cycle of the turn in which the engine is ready, if at least two cycles of
the turn are left then. That cycle is a decision
cycle, and for the Doppler engine it is the turn's first counted cycle. A
debt ``D_h >= Q_h`` leaves ``floor(D_h / Q_h)`` of ``h``'s turns without a
dispatch first, and each of them lasts its quantum, so the dispatch comes at
most that many rounds of ``W_h + Q_h`` counted cycles later.

The bound checker asserts the counted form: every member's turn is loaded
with its quantum and lasts exactly that many counted cycles, except a turn
cut short when its head leaves the round, a head that is not a member is
passed in one cycle, and every member's next turn starts within ``W_h``
counted cycles.

A fault, a soft reset or a restart of one head does not move the other
heads' turns, because the head keeps its turns in every state until software
clears its enable bit. Only a head that joins or leaves the round changes it,
and that moves the other heads' turns by up to its quantum. A turn lasts its
counted cycles whether its head dispatches or not, and whatever its debt, so
the other heads' turns start after the same number of counted cycles
whatever the head's load. The engine time that a head's jobs hold outside its
own turns (the last job of a turn dispatched with less budget than its
charge, or a job that holds the engine longer than its charge) adds to the
cycles that the turns after it do not count, and the head's debt gives the
same time back by lowering the budgets of the head's later turns, which
leaves the engine that much emptier for the turns that follow them. A debt
of less than one charge is given back only at the head's first turn without
a job, so until then the other heads' jobs run up to that debt plus one tile
read later (see `Turns`_), while their turns start after the same number of
counted cycles. The exception is the hold that is not charged: the rest of a
job whose head left RUN, the angle cells dispatched before their slot's first
report, at most 32 items of at most 256 cycles once per frame of the head,
the read time of a head's last tile (see `Turns`_), and the work that a
lone member's last turn leaves in the engine when a second head joins, at
most the tiles in the two tile buffers or the items in the angle engine. A head's settings therefore slow its own frames, and another head's
frames only by these amounts.

A head whose traffic delays another head's admission (a flooding head whose
writes hold back another head's cube writes or write-back, for example)
moves that head's dispatch by the delay itself while the delay ends within
the first ``G`` counted cycles of the other head's turn, and by one round of
``W_h + Q_h`` counted cycles for a longer delay. The jobs then wait behind
the late job by at most ``G`` plus its charge in wall-clock cycles.

Use case 2 latency
^^^^^^^^^^^^^^^^^^

Reserved turns make the latency of a head depend on the other heads'
weights, because idle turns are not lent. The bound below is for use case 2
with weights 4, 2, 1 and 1 on both engines, and with every head a member in
RUN on the CI scene: 256 range bins, 64 chirps and 16 RX, so 16 full tiles of
``F = 4,096``, and 256 detected cells per frame whose hold time is ``H_c``.
A Doppler round is then ``8 x 4,098 = 32,784`` counted cycles and an angle
round ``8 x 202 = 1,616`` counted cycles.

Take head ``h`` of weight ``w`` with one frame in flight, whose frame is
WRITTEN at cycle ``t_0``. Its first tile is dispatched within one Doppler
round of ``t_0`` and every later tile in the head's next turn, because each
turn of weight ``w`` takes exactly ``w`` full tiles charged 4,098. Its last
tile is therefore dispatched within ``16 / w`` rounds. The cells of a tile
can be dispatched once the tile is fenced, and in the worst case every cell
of the frame lies in the last tile. The head's turns are then charged
``C = max(H_c, 32)`` per cell and spend their whole budget of ``202 w`` on
every turn after the first, so its 256 cells are dispatched within
``ceil(256 C / (202 w)) + 1`` angle rounds of the last fence, and the
frame-end marker within one round more. The bound in counted cycles is

.. code-block:: text

   L_w = (16 / w) x 32,784 + 4,096 + (ceil(256 C / (202 w)) + 2) x 1,616

after ``t_0``, plus the cycles that are not counted and the memory time:
the range and cube writes from the last chirp to ``t_0``, the reads,
write-back and fence of the last tile, the gathers of the last cells, and the
write of the last record.

.. list-table::
   :header-rows: 1

   * - Weight ``w``
     - Doppler rounds
     - Angle rounds at ``C = 32``
     - ``L_w`` in counted cycles
     - Left of 600,000 cycles
   * - 4
     - 4
     - 13
     - 156,240
     - 443,760
   * - 2
     - 8
     - 23
     - 303,536
     - 296,464
   * - 1
     - 16
     - 43
     - 598,128
     - 1,872

``C = 32`` holds for every cell of at most 32 cycles, such as the cell of
16 RX and 3 TX placed on one row of 64 azimuth points (``H_c = 24``) in
``top_uc2_four_heads``. A weight-1 head with every cell in its last tile
meets the 600,000-cycle target from last chirp to last record only if the
cycles that are not counted and the memory time stay within 1,872 cycles,
which this specification does not bound, so the target is not guaranteed
for it. With at most 96 cells in the last tile the angle part takes at most
18 rounds, ``L_1 = 557,728`` counted cycles, which leaves 42,272. Cells of
128 cycles (192 channels on 8 rows of 64 points) give ``L_1 = 795,280``,
outside the target. Reserved turns make a weight-1 head pay for the weight-4
head's idle turns, so weights with a spread of 8 hold only for small cells
spread over the frame. Weights 1, 1, 1 and 1 give rounds of 16,392 and 808
counted cycles and ``L = 399,688`` at ``H_c = 128``. ``top_uc2_four_heads``
measures the latency in wall-clock cycles on its own scene, in which only
head 0 has the CI scene.

Range round robin
^^^^^^^^^^^^^^^^^

The range round robin uses the range weights but is work-conserving. A head
without an admitted channel-chirp is passed at once with its deficit cleared.
Otherwise its deficit grows by its quantum when its turn starts, each dispatch
subtracts the job's cost, and the turn ends when the next job costs more than
the deficit (the rest is kept for its next turn). It guarantees each head its
minimum share and is not held to a share target. Range jobs take exactly their
cost in pipeline input cycles, so they are not corrected.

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

Each head has five 32-bit counters, cleared when the head is started (the only
counters that are not cleared only by core reset). The Doppler and angle
counters add the engine time of each of the head's jobs (``H`` for a tile,
``max(H, 32)`` for an angle item) in the cycle after its report, the same
value that corrects the head's debt.
The range counter adds the job cost at dispatch.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - ``range_time``
     - Range job costs of the head
   * - ``doppler_time``
     - Engine times of the head's Doppler tiles
   * - ``doppler_backlog_time``
     - Engine times of the head's tiles of whole backlogged rounds of the
       Doppler engine
   * - ``angle_time``
     - Engine times of the head's angle items
   * - ``angle_backlog_time``
     - Engine times of the head's items of whole backlogged rounds of the
       angle engine

The backlog-gated counters sort jobs into rounds of their engine by the
cycle in which the round robin chose them, the decision cycle, one cycle
before the dispatch appears on the scheduler's output. A round starts with a
decision for a head lower than the head of the decision before it, and with
every decision while exactly one head is enabled, but not with the first
decision after a core reset. It runs up to the first decision of the next
round. The jobs chosen before the first round starts belong to no round, so
a round that began before the counters saw its start is never counted. A round is backlogged when every enabled head is
backlogged (see `Engine ready`_) in every cycle of it, from its first
decision cycle to the first decision cycle of the next round, both included.
An enabled head is one in RUN that is not draining, and a cycle in which no
head is enabled is not backlogged.

The counters take the jobs' engine times as the jobs are reported, in
dispatch order. They hold the engine times of the current round per head
until the first job of the next round is reported. In the cycle after that
report they add the held times to the backlog-gated counters if the round
was backlogged, or drop them otherwise, and start to hold for the new round.
The engine time of every job is added to ``doppler_time`` or ``angle_time``
in the cycle after its report whatever its round. The times of the latest
round therefore wait in the counters until the engine's next round has
dispatched and reported a job, and a round without a next one is never
added. A head start clears the head's held times with its counters.

A whole round holds one full turn of every enabled head, so with the heads
backlogged throughout, the backlog-gated counts follow the weights of the
enabled heads. Gated job by job instead, a stretch of backlog that opens or
closes in the middle of a round would take the turns before or after that
point out of the count, and a share within ±5 % would then need about
twenty rounds of backlog.

A head's share of an engine is its backlog-gated count divided by the sum
over the heads, and its target is its weight divided by the sum of the
weights of the heads that are enabled over those rounds. A halted, idle or
draining member is not enabled, so its reserved turns do not enter either
sum. Stale and abandoned jobs are counted with the work they did.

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
