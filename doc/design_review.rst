Design review
=============

Before design work the architecture was reviewed by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and its budgets. A second review of the plan added
the cases C1 to C5, and the first build showed C6. The revised scheduling (engine time
charged as used, with the overrun carried) and the token buckets were reviewed
in the same way before their RTL was written, by working their specification
through cases with only the requirements beside it, which added S1 to S13, and the
four-head isolation tests showed S14 and S15. The revised turn rules and the revised
range dispatch and write credit were reviewed the same way, from the
specification alone, which added T1 to T8 and P1 to P6. The changed turn
rules and the write credit revised after them were reviewed again, which
added the V rows below up to V9, and the turn tests of the merged design
showed V10. The specification of the V10 charge was reviewed the same way
after its RTL, which added V11 to V17. The containment rules that close V2,
V7 and V11 to V17 were written into the specification and reviewed from it
before their RTL was written, which added W1 to W12. The scheduler changes made after that
review, the backlog of the engine-time counters, the Doppler engine's per-head room and a
write-back park, and a rule of fixed wall-clock turns were reviewed the same way, which
added X1 to X33. This table keeps each
finding, the fix carried in the design, and the test in ``make test`` or the
run that covers it, or says that none exists yet.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A head's token bucket runs dry inside an admitted Doppler tile, so the
       shared engine holds the tile for about 115,000 cycles and every other
       head misses its deadline. Angle gathers stall the same way.
     - serious
     - Two buckets per head. The job bucket is debited with a job's whole
       byte cost at admission and an admitted job's requests are never held
       back. The stream bucket throttles only the head's own cube-writer
       segments before they enter the shared write queue. The commit check
       refuses a job bucket shallower than the set's largest job.
     - ``unit_fabric`` (bytes taken through each stream and job bucket over
       40,000 cycles against the rate, and the fabric's latency with every
       bucket empty equal to that with none enabled). The isolation test with
       a starved bucket is ``top_isolation4_bucket``
   * - R2
     - A soft reset lands after a Doppler tile's reads have returned and
       before its write-back. The drain sees nothing outstanding, the slot is
       reused, and the old NCI rows and write-back land in the new frame.
     - serious
     - Jobs carry slot and epoch, an abort advances the epoch and stale
       results are discarded. A slot leaves ABORTING only when every unit's
       busy bit of the slot and the fabric's outstanding count are clear.
     - ``make model`` (slot model and its variant without the engine drain),
       ``unit_sched``, ``top_soft_reset`` (soft resets swept across a frame,
       two of them between a tile's last read and its write-back)
   * - R3
     - At ``N = 64``, ``N_c = 32`` and one or four RX the tile height exceeds
       ``N``, so chirp segments land outside the cube buffer.
     - serious
     - ``R_t`` is capped at ``N``.
     - ``top_smallest_sizes`` (64-point range, 32-point Doppler, one and
       four RX)
   * - R4
     - A host that stops reading its ring makes the summary drop, both slots
       wait for the summary's response, and the head loses every later frame.
     - serious
     - The slot frees when its last gather has returned, independent of the
       ring. One ring entry is kept for each frame's summary, and a dropped
       summary is counted.
     - ``top_ring_full``
   * - R5
     - A reset of one clock domain alone leaves the APB toggle handshake out
       of step, and at reset exit the core replays the last write or runs an
       access built from reset values.
     - serious
     - Each side takes its toggle reference from the other side's
       synchronized toggle at reset exit and ignores the other side while it
       is in reset.
     - ``top_core_reset``, ``top_apb_reset``, ``top_apb_reset_odd``
   * - R6
     - The DDMA shift ``s*`` stays inside the Doppler engine, so a target at
       unfolded bin 150 is reported at bin 22.
     - serious
     - ``s*`` travels with every NCI value through detection, the cell queue
       and the angle engine into the record.
     - ``top_uc1_long_range``, ``top_smallest_sizes``
   * - R7
     - The in-place VC write-back writes every cube address twice per frame,
       so an address-level write-once check fails on every frame.
     - serious
     - The invariant holds in two phases per tile, told apart by the client
       in the AXI ID.
     - The memory model's two-phase checker in every top-level test
   * - R8
     - Four heads at peak input need 24.1 bytes per cycle of the write
       channel while Doppler write-back adds up to 14. With burst-counting
       arbitration the cube writer gets too little and ingest overflows.
     - serious
     - The write arbiter counts beats and guarantees the cube writer 80% of
       write beats while it waits. The other clients hold at most 8 of the
       32 write slots. Revised after the first build: the wait also covers
       granted cube bursts whose data is still queued, and range dispatch
       may use either pipeline, so that three heads do not share one.
     - ``unit_fabric`` (81.6% of write beats while backlogged). The share
       rule of the arbiter is proved by ``make formal`` and asserted by its
       bound checker in every test. ``top_peak_rate`` (four heads at 16 RX
       and 40 Msps with write-back and gathers running) drops no frame, its
       records are exact, and the cube writer had 88.5% of the beats granted
       while it waited (223,786 cycles)
   * - R9
     - One range job per head held until its last output cannot keep up at
       ``N = 64`` and 16 RX at 40 Msps, so the head drops every frame.
     - serious
     - A head's range lock covers only its job's input. The next job may
       enter either pipeline once the previous input has been sent, because
       both paths to the cube writer have one fixed latency.
     - ``top_full_rate_n64``. ``sfr_top_range_checker`` asserts each head's
       order in every top-level test
   * - R10
     - A work-conserving DWRR cannot hold every head within 5% of its weight
       when the heads are not all backlogged.
     - serious
     - Shares are measured as engine time while the heads are backlogged,
       with backlog-gated counters.
     - ``unit_sched`` share measurements. ``top_uc2_four_heads`` (weights
       4:2:1:1, ten frames) measures each head's share of the turn time of
       both engines over the whole rounds of the ten frames (Doppler 0.5000,
       0.2500, 0.1250 and 0.1250 over 70 rounds, angle 0.5000, 0.2500, 0.1249
       and 0.1250 over 1,441 rounds), and the shares of engine time from a
       scheduler trace over the whole rounds in which every head was
       backlogged. Its Doppler shares of engine time are 0.5000, 0.2500,
       0.1250 and 0.1250 over 10 such rounds.
       The backlog-gated counters, which gate each report on the cycle it
       arrives in, give 0.5044, 0.2301, 0.1327 and 0.1327,
       because a window that ends inside a round counts the heads before the
       first head that ran out and not those after it. The scene never has
       all four cell queues occupied at once, so no angle share of engine
       time is measured there. ``top_angle_shares`` (angle weights
       4:2:1:1, cells of 128 to 256 cycles, one frame per head) measures
       the angle shares over 39 whole rounds with every cell queue
       occupied: 0.4979, 0.2426, 0.1298 and 0.1298 (within 3.8%)
   * - R11
     - With tiles interleaved all heads end Doppler together, and at 256
       cycles per cell the angle work brings use case 2 close to its 600,000
       cycle limit.
     - minor
     - Angle engine target of at most 200 cycles per cell at ``N_az = 64``
       with 8 occupied rows.
     - ``unit_angle`` (128 cycles per cell). ``top_uc2_four_heads``: the
       worst of forty frames takes 141,545 cycles from last chirp to summary,
       against 600,000
   * - C1
     - A head abort reports the drain while a Doppler tile of the head is
       still in the engine with nothing outstanding on AXI. The slot is
       reused and the old tile's rows and write-back pass as current.
     - serious
     - Same mechanism as R2. The head's drain completes only when every slot
       of the head is FREE, which needs every busy bit clear. Epochs advance
       on abort and are never reset by it.
     - ``make model``, ``unit_sched``, ``top_soft_reset``
   * - C2
     - With staggered frames and lending of idle engine time, a flooding head
       takes every second tile from a quiet head that would otherwise have
       the engine alone, and the quiet head's latency grows by over 50%.
     - serious
     - Each enabled head's Doppler and angle share is reserved as a turn of
       fixed length, worked or idle. A job is dispatched only when its charge
       fits in the rest of the turn, and nothing is lent to another head. The
       use case 2 budget already assumes quarter shares.
     - ``unit_sched`` (quiet head's latency +0.0% under another head's
       flood) and ``top_isolation4_flood`` (+0.6% per frame against the
       flooding head's normal frames). See S14 for the other faults
   * - C3
     - Settings written between a commit and the frame start that takes it
       mix into the frame, so a frame runs with half of the next set.
     - serious
     - While a commit is pending, writes to the pending registers and the
       table data register are refused with PSLVERR.
     - ``top_commit_lock``
   * - C4
     - A commit that changes only registers also swaps every table bank, so
       the frame picks up an old or unwritten table.
     - serious
     - One swap bit per table in the commit. Only the named tables change
       bank, and each slot's snapshot records the banks it uses.
     - ``top_table_swap``, ``top_reconfig``
   * - C5
     - An APB reset clears the request toggle. The core can see the toggle
       change before it sees the reset and executes the last access again.
     - serious
     - The reset level crosses as data through a synchronizer of the
       receiving clock, and each toggle takes more synchronizer stages than
       the reset level beside it, which is checked first. After a core reset the core side
       reports itself ready only after it has taken its reference.
     - ``top_apb_reset_odd`` (APB reset with the request toggle at 1 and at
       0, access in the release cycle). Simulation gives both synchronizers
       equal delay, so the ordering of the two paths is shown by their stage
       counts, not by the test
   * - C6
     - A Doppler tile at 1 RX, 128 chirps, ``B = 8`` and 7 TX holds the
       engine for about 14,300 cycles but is charged 4,096, so the overrun is
       taken from the turns of the heads behind it, and one head's settings
       slow the others.
     - serious
     - Each job is charged a per-slot estimate of its hold time at dispatch,
       and the engine reports the cycles its busier stage actually worked on
       the job. The difference is carried as a debt into the head's own next
       turns, and the engine-time counters count the reported cycles.
     - ``unit_sched`` (other heads' latency +1.2% with one head's tiles at
       three times their estimate, engine-time counters against the
       testbench's count). The four-head top-level test is not written
   * - S1
     - With a fixed angle estimate of 200 cycles and the debt floor at ``-Q``,
       a head whose cells hold the engine 24 cycles gets at most two cells per
       turn, so heads with small cells take 9.7% of the engine against a
       weight of 25%.
     - serious
     - Each slot's angle estimate starts at ``max(ceil(V / 2), N_az / 4)`` and
       becomes the hold time of the slot's first reported cell.
     - No test checks the estimate itself. ``top_uc2_four_heads`` measures the
       angle engine's turn shares, and ``top_angle_shares`` its shares of
       engine time with every cell queue occupied
   * - S2
     - The placement count left out the lane-conflict cycles, so a geometry
       that puts every pair of channels in one grid lane takes 40% of the
       placement stage at a weight of 25% while its counters show 25%.
     - serious
     - The hold time counts the cycles placement actually works, one more for
       each pair in one lane, and the specification's formula includes them.
     - ``unit_angle`` checks one hold report per item, in order. The reported
       value is not checked by a test
   * - S3
     - Lowering a weight from 255 to 1 leaves a debt of ``-Q`` of the old
       quantum, so the next turn runs 51,712 cycles where the progress bound
       allows 405.
     - serious
     - The timer is loaded with ``Q - max(D, -Q)`` with the quantum of the new
       weight.
     - No test changes a weight while a head runs
   * - S4
     - Doppler tiles that overrun their estimate are dispatched again before
       their first report arrives, so the overrunning head delays the others
       by one extra tile per report in flight (6% on the sixteenth tile in the
       review's model).
     - serious
     - The Doppler estimate is the tile's feed time ``F``. The extraction of a
       range bin never takes longer than its transform, so a whole tile holds
       the engine at most ``F + 1`` cycles.
     - ``unit_sched`` (one head's tiles at three times their estimate, other
       heads +1.2%)
   * - S5
     - Fixed-length idle turns make use case 2's 600,000 cycles depend on the
       spread of the weights (about 584,000 cycles for the last head's tiles
       at weights 1:2:3:4 in the review's model).
     - serious
     - Idle time is still not lent. The specification states the weight
       condition of use case 2 (on each engine the sum of the weights at most
       five times the smallest) with its derivation.
     - ``top_uc2_four_heads`` (weights 4:2:1:1)
   * - S6
     - A turn running when its head starts draining had no stated end, which
       at weight 255 could idle the engine for 2 million cycles.
     - minor
     - The turn ends in the cycle after the head leaves RUN and the round
       moves on.
     - Specification text only, no directed test
   * - S7
     - The engine-time counters were cleared at head start in one section and
       only by core reset in another.
     - minor
     - One clearing rule, stated once.
     - Specification text only, no directed test
   * - S8
     - The job bucket's cost of a CI cell was printed as 208 bytes where its
       formula gives 240.
     - minor
     - The figure follows the formula.
     - Specification text only, no directed test
   * - S9
     - The configuration check was placed at commit in one section and at
       frame start in another, so a bucket enabled in between gave two
       outcomes.
     - minor
     - One check cycle, and a bucket change after it is covered by the rule
       for a depth lowered after the check.
     - Specification text only, no directed test
   * - S10
     - Queued cube-writer bursts of a stale slot were "still issued" in one
       section and "never issued" in another.
     - minor
     - They are never issued. They leave the queue with their beats and are
       counted as retired for the drain.
     - The cube writer's checker assertions on retired bursts in every top-
       level test, and ``top_soft_reset`` and ``top_isolation_flood`` reach
       the retire path
   * - S11
     - The bound of a local error completion, 16 cycles, did not hold while
       the read channel streams another head's data.
     - minor
     - The bound is stated in cycles without an AXI response in that
       direction.
     - ``unit_fabric`` (other heads' latency +1.2% to +2.4% with repeated
       violations)
   * - S12
     - The stream bucket's two-sided bound fails when the write channel, not
       the bucket, limits a head.
     - minor
     - It is stated as an upper bound.
     - ``unit_fabric`` (bytes taken against the rate)
   * - S13
     - The four-entry queue of Doppler estimates relied on an unstated push
       and pop order.
     - minor
     - The order is stated and the queue is sized for it.
     - Specification text only, no directed test
   * - S14
     - One head halts on a fatal error while three others run frames shorter
       than one Doppler round. The halted head's turn leaves the round and
       every later turn of the others moves. A turn with a dispatch also ends
       sooner in wall-clock time than an idle one, because the dispatch takes
       its whole charge in one decision cycle. The other heads' latency grows
       by up to +172% against the run without the fault, and the phase of
       the round moves with the other faults too (up to +206%).
     - serious
     - A head holds its turns in RUN, DRAINING and HALTED, and leaves the
       round only in IDLE. This replaces the fix of S6. A turn runs down in
       counted cycles (engine-ready cycles, and every cycle after the head's
       first dispatch of the turn), whether or not it dispatches. A separate
       budget per turn limits the dispatches, and its overdraw and the hold
       reports are paid by shortening the head's own later turns.
     - ``top_isolation4_*``: at most +0.6% per frame with a halted, stalled,
       starved, flooding or overrunning head or malformed markers. The overrun case
       failed (+126.4%) for the reason given in S15
   * - S15
     - ``top_isolation4_overrun`` programs the overrunning head's 7-TX tables
       in the faulted run only, so every head is enabled 3,027 cycles later
       than in the baseline. While no head is a member, the round robin's turn
       pointer moves one head per cycle, so it points at head 0 at the
       baseline's enable and at head 3 at the faulted run's. Head 3's
       12,294-cycle turn comes first, every turn moves by that much against
       the frames, and head 0's first frame, written 5,857 cycles after its
       turn ended, waits a whole round (+126.4%). The overrunning tiles
       themselves move no turn: the next head was dispatched exactly one
       quantum after each of them, and the Doppler engine was never short of
       a context for them.
     - serious
     - An empty round rests at head 0, so heads enabled together start with
       the lowest member's turn whatever the enable cycle. The four-head
       isolation runs also enable their heads in one fixed cycle (26,000)
       after programming, so that the baseline differs from the faulted run
       only in the fault.
     - ``unit_sched`` case ``idle_round`` (three joins after 1,001 to 1,003
       idle cycles, each starting head 0's whole turn in the join cycle),
       ``top_isolation4_overrun`` (traced with ``+sched_trace`` and
       ``+doppler_trace``)
   * - T1
     - A head's job is admitted late in its turn and dispatched with its full
       budget. It leaves no debt, yet holds the Doppler engine almost a
       tile past the turn, and the next turn waits for a tile buffer in
       cycles that are not counted. With four weight-1 heads on CI tiles
       about 2,000 cycles move every later turn, and a job bucket that
       refills about once a round can repeat it (+12% on the other
       heads' Doppler phase).
     - serious
     - The budget never exceeds the timer, so the estimated work a head
       leaves in the engine after its turn is at most its overdraw, which is
       charged. A head's first dispatch after the turn's first counted cycle
       must also fit in the cycles left, so a job admitted late waits for
       the head's next turn. Later dispatches of the turn may overdraw, which
       keeps the angle shares of heads whose items are close to their
       quantum.
     - ``unit_sched`` case ``late_admit`` (real job bucket refilling in
       about 17,500 cycles against a round of 16,392, every working head's
       work left after its turn at most its overdraw, no other head's turn
       waiting for the engine). It fails on the earlier rule with 1,081
       cycles of uncharged work after head 0's turn
   * - T2
     - Counting every cycle starts only at a dispatch, so a halted head's angle
       turn can last longer in wall-clock time than a working one when
       items popped just before the turn make the angle engine not ready
       (up to about 1,024 cycles in a round).
     - moderate
     - Every cycle of a turn is counted from its first ready cycle on,
       whether the head dispatches or not, so the cycles that are not counted
       depend only on the jobs that earlier turns left in the engine.
     - ``unit_sched`` cases ``halted_angle`` and ``halted_enable_write``
       (every turn lasts its cycles before the first ready cycle plus its
       load). On the earlier rule the halted turns last 242 instead of 202
       and 4,598 instead of 4,098 cycles
   * - T3
     - The turn length depends on the engines' ready signals, which the
       specification does not define, and no progress bound is given in
       wall-clock cycles.
     - moderate
     - The interface specification defines when each ready signal is high,
       what frees it and what bounds each low stretch, and gives the bound
       in wall-clock cycles as the counted bound plus one not-ready stretch
       ``U`` per other member. ``U`` contains memory time, which the
       specification does not bound in cycles while other heads share the
       port, so the wall-clock bound is conditional on it.
     - ``sfr_sched_dwrr_checker`` (counted bound, and the wall-clock bound
       with the longest turn-start wait of the run as ``U``) in every test
       that builds the scheduler. ``make formal`` proves both bounds at small
       sizes with ``U = 3`` assumed. No test measures ``U``
   * - T4
     - The use case 2 latency derivation (117,280 r cycles) leaves out the time
       from the last chirp to WRITTEN, the wait for the head's first
       turn, the last cell and summary, uncounted cycles, and the
       condition that frames are at least 65,568 r cycles apart.
     - moderate
     - Open in the text. The measured latency is far inside the limit.
     - ``top_uc2_four_heads`` (latency against 600,000 cycles)
   * - T5
     - The overdraw at the end of a turn was written as a remainder added to
       the debt, which reads as lowering it.
     - minor
     - The specification adds the overdraw. The budget's width is not stated.
     - Specification text only
   * - T6
     - A turn cut short when its head enters IDLE is not an exception of the
       turn-length assertion, and writing 0 to ``HEAD_ENABLE`` while
       HALTED is not described.
     - minor
     - Both are specified. A cut turn ends in the head's first IDLE cycle,
       its remainder or overdraw is dropped, and it is the only turn shorter
       than its load. A write of 0 or 1 to ``HEAD_ENABLE`` while HALTED has no
       effect, so the head keeps its turns until the soft reset. The RTL
       already behaved this way.
     - ``unit_sched`` cases ``cut_idle`` (one cut turn ending in the first
       IDLE cycle, the next turn in the cycle after, passes, a rejoined head
       loaded with its whole quantum) and ``halted_enable_write`` (the
       scheduler side only, with a stall inside the halted turns).
       ``cut_idle`` passes on the earlier RTL as well, and
       ``halted_enable_write`` fails there only through T2. No top-level
       test writes ``HEAD_ENABLE`` while a head is HALTED
   * - T7
     - A halted head keeps its share until software resets it. One head at R9's
       full rate needs 37.6% of the Doppler engine, which three or four
       equal members do not leave it.
     - minor
     - Listed as a known weakness in the README. The rate condition is not in
       the specification.
     - None
   * - T8
     - S14 was listed as covered before its RTL had run.
     - minor
     - The isolation tests have since run on the RTL (S14).
     - ``top_isolation4_*``
   * - V1
     - With every dispatch required to fit in the turn, a turn loaded with
       less than ``e + 2`` after a debt runs idle. A weight-1 Doppler head
       whose tile reports ``F + 1`` then gets one tile in two rounds (share
       0.143 against 0.25), and the angle heads of ``top_angle_shares`` with
       128-cycle items get four items in three turns (-11.5 %).
     - serious
     - Only a turn's first dispatch after its first counted cycle must fit.
       A dispatch in the first counted cycle, or after an earlier dispatch of
       the turn, may overdraw as any last dispatch does.
     - ``top_angle_shares``, ``unit_sched`` (shares). No test reports ``F +
       1`` for a weight-1 Doppler head
   * - V2
     - A tile whose write-back waits on the memory keeps its context after its
       hold is reported, and ``doppler_sched_ready`` waits for the next
       context in ring order. The wait falls at the start of other heads'
       turns as cycles that are not counted and not charged, so the
       wall-clock bound has no number while the memory is shared.
     - serious
     - A Doppler context retires when its write-back beats have left the
       engine. The write responses and each tile's fence are counted in a fence
       queue per head outside the context ring, and the fence still goes out
       only after the tile's last response. The fabric caps each head at 16
       reads, 4 of the 8 shared writes and 6 cube writes, and times every AXI
       ID against RESP_LIMIT (reset 4,096 cycles). A late response is a fatal
       error of the owning head (STATUS bit 15). The fabric then answers the
       head's outstanding transactions to their clients at once with err,
       refuses its later requests and discards the late responses when they
       arrive, so the drain ends when they have all arrived and holds no other
       head's work.
     - top_isolation4_slow_writeback (head 1's write responses 30,000 cycles
       late, RESP_LIMIT 400: other heads bit-identical, latency within 5% in
       every frame, head 1 reported and drained),
       top_isolation4_late_doppler_read, top_isolation4_late_angle_read,
       top_isolation4_late_cube_write, top_response_limit, make formal (the caps in the fabric
       harness). The fabric unit testbench has no case of the caps or the limit
   * - V5
     - The Doppler base of 4,098 was a constant, so a build with a larger
       ``TILE_SIZE`` had tiles larger than a weight-1 quantum.
     - minor
     - The base is ``TILE_SIZE / 4 + 2`` in the specification and the RTL.
     - None (every test builds the default tile size)
   * - V6
     - A soft reset of one head and its restart take it out of the rounds and
       back, which moves the phase of every other head's turns. In a
       four-head isolation scene with three mid-frame soft resets of one
       head, another head's frames take up to +11.4 % longer.
     - moderate
     - Membership follows the enable that software wrote. Control keeps a
       member flag per head, set by an accepted enable and cleared by a write
       of 0 to the head's ``HEAD_ENABLE`` bit outside HALTED, so a soft-reset
       head stays a member in IDLE and its turns run idle for their load.
       The round keeps its length and the other heads' turns stay where they
       were. An IDLE member is not passed at once, because passing it
       shortens the round while the head is idle and moves the other heads'
       turns back when it restarts, which is the fault itself. A head leaves
       the round, and its running turn is cut, only when it is IDLE with its
       flag cleared. A read-modify-write of ``HEAD_ENABLE``, which reads 1
       only for heads in RUN, clears the flag of a soft-reset head
     - ``top_turn_idle`` (head 1 keeps its turns in IDLE and RUN, every turn
       lasts its load, other heads within 5 % and bit-identical), changed
       for this rule and not run on it yet, so it stays a listed failure.
       ``unit_sched`` case ``cut_idle`` for the scheduler side of a head
       that leaves the round. No test writes 0 to ``HEAD_ENABLE`` for a
       soft-reset head
   * - V7
     - Every dispatch takes ``e + 2`` from the budget but holds the engine
       only ``e`` while the engine is backlogged, so a head of short jobs
       gets less engine time than its weight. The use case 2 angle holds (4
       to 24 cycles) give shares of 0.542, 0.235, 0.126 and 0.098 against
       0.5, 0.25, 0.125 and 0.125, and a lone Doppler head of weight 1 gets
       one 4,096-cycle tile per 4,098-cycle turn, two cycles lost per tile.
     - serious
     - An angle turn counts the engine's own cycles of work: from the oldest
       unreported item of the head in turn, and every item is charged and
       credited at least 32 cycles (W11). The Doppler engine keeps e + 2 in a
       shared round.
     - top_angle_shares_short (listed failure: 0.5037, 0.2519, 0.1185 and
       0.1259 over 16 rounds, head 2 at -5.2% because the first round counts it
       as backlogged while its cells wait for their fence), top_angle_shares,
       top_uc2_four_heads, unit_sched
   * - P1
     - The 80% write credit belongs to the cube writer as a whole. A flooding
       head without a stream bucket can take it, so the other heads'
       Doppler write-back and ring writes get at most about 19% of the
       write beats, their write-back time grows in cycles that are not
       charged, and their own segments can back up until their ingest
       overflows.
     - serious
     - Each head has a write credit regulator at its stream bucket's rate
       capped at 6.25 bytes per cycle (the cap while the bucket is disabled)
       and 128 KB deep. Only cube writer bursts within it are metered and
       earn or use the four-fifths credit. The others join the round robin of
       the Doppler engine and point output and take one of their 8 slots.
       P1 was not the cause of the overrun failure (S15).
     - ``unit_fabric`` (head 0 flooding with the reset settings: metered
       bytes within the rate and depth, other clients 42.4% to 42.5% of the
       write beats over 4 seeds against at least 40%). ``make formal``
       (only metered bursts earn credit) and the write arbiter's bound
       checker in every test. ``top_isolation4_flood`` (+1.3%)
   * - P2
     - Nothing shows that R8's 24.1 bytes per cycle is met. While the cube
       writer forms its next burst it is not waiting, its credits clear,
       and other clients can get up to 128 write beats ahead of it.
     - moderate
     - The interface specification derives the peak rate: 24.1 bytes per
       cycle against the 25.6 that four fifths of the channel give, at most
       128 beats ahead of the cube writer when it starts waiting, and the
       response latency that its 24 slots allow (127 cycles for 128-byte
       segments).
     - ``top_peak_rate`` in the reset configuration: no frame dropped,
       records exact, share 88.5% while waiting, highest ingest fill 84 of
       1,024 beats
   * - P3
     - The wait of the other clients' writes is bounded but the bound is not
       given in cycles.
     - minor
     - The specification bounds it at 983 cycles in which the write could be
       granted, with a memory that takes a W beat in every cycle.
     - ``top_peak_rate``: longest wait 134 cycles (Doppler engine) and 25
       (point output)
   * - P4
     - The microarchitecture still defined ``cube_waiting`` the old way.
     - minor
     - The write share signals were redefined with the rule.
     - ``sfr_fabric_share_checker`` reads the new signals
   * - P5
     - The order of a head's channel-chirps rests on both paths having one
       fixed latency, with no check, and a channel-chirp being sent when
       a purge arrives is not stated to be sent whole.
     - moderate
     - ``sfr_top_range_checker`` asserts one pipeline at a time per head and
       the order of its jobs. The purge rule is stated under "Sensor stream"
       (Ordering) of the interface specification as the RTL behaves. A
       channel-chirp whose dispatch reached ingest by the purge's first cycle
       is sent whole and its output discarded, and the buffered ones are
       discarded unread.
     - ``sfr_top_range_checker`` in every top-level test. It catches a
       channel-chirp cut short only when the head's next one starts, and no
       test places a purge inside a channel-chirp on purpose
   * - P6
     - When an egress can take a job is not defined, and it sets the peak rate
       at N = 64.
     - minor
     - Open.
     - None
   * - V3
     - With the credit given by the stream bucket's enable bit, no head is
       metered after reset, so the four-fifths share that keeps four heads at
       peak input lossless is gone by default, and with unmetered bursts in
       the other clients' 8 slots the cube writer of all heads shares 8
       slots.
     - serious
     - A write credit regulator per head at the stream bucket's rate capped
       at 6.25 bytes per cycle, and at the cap while the bucket is disabled,
       so heads within the peak input are metered in the reset
       configuration.
     - ``top_peak_rate`` in the reset configuration (no stream bucket),
       ``unit_fabric``
   * - V4
     - A head metered by a stream bucket with a rate above its input takes
       the credit as before P1.
     - minor
     - The regulator caps the metered rate at 6.25 bytes per cycle whatever
       the bucket's rate.
     - ``unit_fabric`` (metered bytes within the capped rate)
   * - V8
     - A head that starts to flood is metered until its regulator's depth
       is spent, about 13,400 cycles at 128 KB, and takes the credit from
       the other clients meanwhile.
     - minor
     - The depth is one chirp of the largest set (64 KB). With the regulator
       moved to the entry of the shared queue (V9) the onset remains: the
       flood passes 64 KB beyond its rate, about 6,700 cycles at 16 bytes per
       cycle, in which the Doppler engine and point output keep one fifth of
       the write beats granted while the cube writer waits. Another head's
       segment waits meanwhile for at most one burst per head at the entry
       and the 64 beats of the shared queue. The onset is not removed.
     - ``unit_fabric`` (bytes taken through head 0's regulator within rate
       and depth). ``top_flood_no_bucket`` includes the onset
   * - V9
     - An unmetered flood still delays the other heads' segments: each
       unmetered burst at the front of the cube writer's shared queue waits
       for a round robin turn and one of the 8 slots, and the metered
       segments of other heads queued behind it wait with it. With the
       memory ready in half the cycles and one head flooding at 16 bytes per
       cycle without a bucket, another head's frame takes 10.5% longer.
     - serious
     - The write credit regulator acts where the stream bucket acts, at the
       entry to the cube writer's shared queue, and a burst above its rate
       waits in its own head's chirp buffer. The shared queue holds only
       bursts within their rates, and no cube writer burst takes the other
       clients' round robin turn or write slots. To avoid holding a lone
       head whose input exceeds 6.25 bytes per cycle (the Doppler rate
       tests drive 7.5 and 11.3), the cap divides 25 bytes per cycle among
       the heads in RUN (400, 200, 133 or 100 sixteenths of a byte per
       cycle). The specification works the cases through (Flooding head).
     - ``top_flood_no_bucket`` (already in ``make test``): records
       bit-identical, worst growth +4.7%, unchanged from the former design
       and 0.3% inside the limit, in head 2's first frame, which grows by
       0.0% with a 16 KB stream bucket (``top_flood_stream_bucket``, +1.3%
       worst), so probably the onset (V8). Not traced. ``top_isolation4_flood``
       +1.3%. ``top_peak_rate`` (no frame dropped, share 88.6%).
       ``top_doppler_rate_1rx`` and ``_2rx``: no frame dropped, still
       listed failures for the two cycles per tile (V7).
       ``top_doppler_rate_3rx`` passes.
       ``unit_fabric`` (bytes through the regulator within rate and
       depth, other clients 79.2% to 79.3% of the write beats). ``make
       formal`` (the cube writer never takes the other clients' turn)
   * - V10
     - With every dispatch charged ``max(e, 2)`` (V7), a full Doppler tile
       leaves ``B = 2`` in a weight-1 turn, so the turn takes a second tile
       whenever one is admitted before the turn ends, overdraws by 4,094 and
       loads the head's next turn with 4 cycles instead of 4,098. Whether the
       second tile comes in time depends on the head's own load, so the other
       heads' turns move by a whole turn. In ``top_turn_late_admission`` the
       baseline's head 1 dispatched at cycles 58,797 (``B = 4,098``) and
       58,799 (``B = 2``) and its next turn lasted 4 cycles, while with its
       bucket refilling slowly it took one tile per 4,098-cycle turn. Head 0's
       second frame took 24,439 cycles against 3,237 in the baseline
       (+655.0%), and the use case 2 Doppler turn shares were 0.5618, 0.2533,
       0.0902 and 0.0946.
     - serious
     - The Doppler round robin charges ``e + 2`` while its round has another
       member, so a full tile spends a whole weight-1 quantum and a turn of
       weight ``w`` takes exactly ``w`` full tiles. A lone member is still
       charged ``max(e, 2)`` and keeps both tile buffers fed, because its
       overdraw moves no other head. The angle engine keeps ``max(e, 2)``.
       The two cycles are at most 0.4% of the smallest Doppler tile.
     - ``top_turn_late_admission`` (worst growth +0.0%, 18 Doppler
       dispatches in each run, none against the turn rules).
       ``top_uc2_four_heads`` (Doppler turn shares 0.4954, 0.2495, 0.1275
       and 0.1275 over 71 rounds, engine time 0.4884, 0.2558, 0.1279 and
       0.1279 over 11 backlogged rounds). ``top_doppler_rate_1rx`` and
       ``_16rx`` for the lone member (24,576 cycles for 6 tiles against
       24,576). ``top_reconfig_heads`` passes again. ``top_flood_no_bucket``
       and ``top_flood_stream_bucket`` are unchanged by this fix (+10.9% and
       +10.5%, listed failures with their traced cause). ``make formal``
       (tasks ``heads3_shared`` and ``heads2_shared``: the charge of either
       variant and a budget never above the timer, k-induction depth 4) and
       ``sfr_sched_dwrr_checker``. ``unit_sched`` (the turn cases keep the
       angle charge on both engines)
   * - V11
     - The charge of V10 keeps a weight-2 turn exact only when its first tile
       is admitted in the turn's first counted cycle. Admitted 100 cycles
       in, the first full tile fits (4,098 of 8,096 left), the second needs
       no fit test and leaves a debt of 100, and every later turn of the
       frame is loaded with 8,096, takes two tiles and overdraws 100 again.
       At an admission 4,097 cycles in, the head's turns last 4,099 cycles
       instead of 8,196, so the other heads' turns move by up to 32,776
       counted cycles over a 16-tile frame, set by when this head's frame was
       written.
     - serious
     - A turn's timer is loaded with the head's whole quantum whatever its
       debt, and only its dispatch budget with the quantum less the debt. A
       debt of a quantum or more leaves the turn without dispatches but never
       shortens it.
     - top_turn_first_tile_100 and top_turn_first_tile_4097 (other heads' turns
       start where the baseline's do, frames within 5%), make formal (a turn
       lasts its quantum in counted cycles whatever the debt, k-induction) and
       sfr_sched_dwrr_checker, unit_sched
   * - V12
     - Tiles that do not fill ``TILE_SIZE`` overdraw under the V10 charge.
       At 12 RX and 64 chirps (3,072-cycle tiles, charge 3,074) a weight-1
       turn leaves 1,024 after its first tile, takes a second when one is
       admitted in time, and its next turns are loaded 2,048, 3,072, 4,096,
       2,046 and so on, or 4,098 each when no second tile comes. The other
       heads' turns move by 2,050 to 3,586 counted cycles with this head's
       load.
     - serious
     - Covered by the timer rule of V11: a tile that does not fill TILE_SIZE
       changes only the head's own budget.
     - top_turn_short_tiles (3,072-cycle tiles at weight 1), unit_sched
   * - V13
     - A debt in a shared Doppler round is repaid only when the head has no
       tile at its turn's first counted cycle, because that dispatch
       overdraws it again. A lone weight-1 head with a debt of 4,094 that is
       joined by a second head keeps turns of 4 cycles that each take a full
       tile, so the joining head's turns start up to about 4,090 uncounted
       cycles late, until one of the lone head's tiles comes a cycle late and
       its next turn jumps to 4,098. Correcting the debt by the hold less the
       estimate, rather than the charge, also lets a tile held one cycle long
       ramp a weight-1 turn down from 4,098 to 1 over 4,098 rounds.
     - serious
     - The timer rule of V11, the debt corrected by the hold less the charge,
       and a lone member's debt cleared when a second head joins. The only
       member dispatches whenever the engine is ready.
     - top_turn_join_debt (a lone head with a debt joined by a second head,
       compared from the joining head's first turn), unit_sched
   * - V14
     - The specification does not say which cycle's membership selects the
       charge. A lone head's first tile dispatched in the cycle in which a
       second head's member flag sets is charged 4,096 or 4,098, which
       decides whether a second tile follows in that turn.
     - minor
     - The membership that selects the charge is sampled at the turn's start,
       as the weight is.
     - sfr_sched_dwrr_checker (the charge of every grant), make formal (charge
       tasks)
   * - V15
     - With one member, the text says its next turn follows at once, and
       also that the round passes each non-member in one cycle, so the next
       turn starts 1 or 4 cycles after the last ends. The bound ``W_h``
       does not say whether non-members count.
     - minor
     - The bound W_h counts one cycle for every head that is not a member.
     - make formal (progress bound tasks with non-members),
       sfr_sched_dwrr_checker
   * - V16
     - A job admitted with exactly its charge left in the turn still ends
       after the turn when the engine is idle, because the tile's feed starts
       only after its column reads, about 2,000 cycles for a full tile read
       in address order, and that time is not charged.
     - minor
     - The interface specification (Bounds) states the work left after a turn
       as the overdraw plus the last tile's read time, which is memory time
       counted in U.
     - unit_sched (work left after a turn within the overdraw and the work held
       at its first counted cycle)
   * - V17
     - The use case 2 weights 4:2:1:1 give a weight ratio of 8, while the
       latency section assumes a ratio of at most 5. Its own formula gives
       938,240 cycles against the 600,000-cycle target. A tighter count
       (16 reserved rounds of 32,784 cycles for a weight-1 head, one tile
       feed, 16 angle rounds and the marker) gives about 556,000 cycles,
       leaving about 44,000 for memory time, range latency and uncounted
       cycles, which are not bounded. ``top_uc2_four_heads`` measures a
       worst of 149,494 cycles on its scene.
     - minor
     - The interface specification (Use case 2 latency) derives the bound for
       weights 4:2:1:1 with its conditions: 581,968 counted cycles for a
       weight-1 head, with write responses within 128 cycles of their grant.
     - top_uc2_four_heads measures one scene against 600,000 cycles. The bound
       itself is a derivation, not a test
   * - W1
     - The Doppler reader's limit of 16 read bursts still counts the bursts of
       a head that was stopped for late read data, so the next tile of every
       other head is read only when the late beats arrive (about 26,000 cycles
       later with data 30,000 cycles late), or never.
     - serious
     - The fabric answers a stopped head's outstanding reads at once with err
       beats, so the reader's bursts complete and leave its limit. The reader's
       discard count holds a whole tile's beats.
     - top_isolation4_late_doppler_read
   * - W2
     - The angle engine has no discard path, so a stale item whose gather data
       is late keeps its gather slot and its place in the in-order pipeline,
       and the engine and the angle round wait for the data.
     - serious
     - As W1: the gather's outstanding reads are answered at once with err
       beats when the head is stopped, and the item passes as stale.
     - top_isolation4_late_angle_read
   * - W3
     - Cube-writer writes have no per-head cap, so one head with late cube
       write responses takes every write slot of the port in about 2,200 cycles
       and stops the writes of every head.
     - serious
     - Each head holds at most 6 cube-writer writes, a quarter of the cube
       writer's 24 slots, which carries the peak input of one head at 16 RX and
       40 Msps with responses within 127 cycles.
     - top_isolation4_late_cube_write, top_peak_rate
   * - W4
     - Responses that are slow but each within RESP_LIMIT are not contained. At
       4,000 cycles per write response and a cap of 4, one tile's write-back
       takes about 96,000 cycles, and the Doppler engine waits meanwhile for
       every head.
     - serious
     - In part, as X8. A request at its head's cap does not hold the
       Doppler engine's request port, but a slow head's write-back still holds
       the engine. The specification states what such a head can cost the
       others per tile and per cell. Listed in the README's known issues.
     - top_isolation4_slow_within_limit,
       top_isolation4_slow_gather_within_limit (listed failures)
   * - W5
     - The interface's Engine ready table still freed a context only after its
       write-back was answered and its fence sent.
     - serious
     - The row frees a context when its write-back beats have left the engine
       or been dropped, and the fences wait in the head's fence queue.
     - top_isolation4_slow_writeback
   * - W6
     - The microarchitecture's Turn timer and debt section still described
       skipped turns, one load for timer and budget and an item-counted angle
       turn.
     - serious
     - The section was rewritten from the interface rules: timer loaded with
       the quantum, budget from the debt, no skip, angle counting from the
       oldest unreported item, a charge queue of charges.
     - sfr_sched_dwrr_checker, make formal
   * - W7
     - Turn granularity turns a delay of tens of cycles into a whole round. A
       weight-1 head with full tiles can dispatch only in its turn's first
       counted cycle, so a flood that delays its frame by about 128 cycles
       moves the frame by a Doppler round (+32,784 counted cycles).
     - serious
     - A grace count of 1,024 cycles from the turn's start lets a first
       dispatch go without the fit test, with its overdraw taken into the debt.
       The angle round's quantization remains (see the flood tests).
     - top_flood_no_bucket and top_flood_stream_bucket (listed failures: head 0
       within limits, head 2's third frame +7.5% and +6.9% with its fence
       141 and 42 cycles later under the flood, one angle round), unit_sched
   * - W8
     - The local completion queues are served in order, so a late head's
       refused request at the front holds later refused requests of other
       heads.
     - minor
     - A stopped head's outstanding transactions are answered by the fabric at
       once, so a front entry of that head does not wait for its late
       responses.
     - None (no test has two faulty heads at once)
   * - W9
     - The per-head cap of 4 shared writes halves the Doppler write-back's
       latency tolerance for a healthy head, against the text that the cap
       costs a healthy head nothing.
     - minor
     - The text was corrected: the Doppler rate and the use case 2 bound are
       given for write responses within 128 cycles of their grant.
     - None (top_peak_rate and top_uc2_four_heads run with shorter latencies)
   * - W10
     - A debt below one full-tile charge is not given back, so a late admission
       shifts the other heads in wall-clock time for hundreds of rounds.
     - minor
     - The specification states that such a debt is carried, bounds the wall-
       clock shift and lists the dropped lone overdraw among the uncharged
       holds.
     - top_turn_first_tile_4097
   * - W11
     - Short angle cells make the angle round several times longer in wall-
       clock time than in counted time, which uses up the use case 2 margin.
     - serious
     - Every angle item is charged and credited at least 32 cycles for its
       gather slot.
     - top_angle_shares_short (listed failure, see V7), top_angle_shares,
       unit_sched
   * - W12
     - The outcome of a response in the cycle in which its ID's limit expires
       was not given, and a limit of zero relied on an unstated hold at zero.
     - minor
     - A completion in that cycle is on time, and the timer holds at zero, so a limit of zero never fires.
     - None
   * - X1
     - A small wall-clock shift caused by another head can cost a head a whole
       round, because a Doppler job admitted past the grace window must fit the
       rest of its turn. At weight 1 a tile admitted 1,100 counted cycles in
       waits 32,784 cycles for the next turn.
     - serious
     - Open. The listed turn and flood failures show it.
     - top_turn_short_tiles, top_turn_join_debt, top_flood_no_bucket,
       top_flood_stream_bucket (listed failures)
   * - X2
     - A debt smaller than one charge is never given back, because a second tile
       needs only a positive budget, and the debt is dropped at the head's first
       turn without a tile. The overdraw stays as a lag of every later tile of
       every head.
     - serious
     - Open.
     - top_turn_first_tile_4097 (listed failure)
   * - X3
     - Tiles that do not fill TILE_SIZE move the other heads' turns in wall-
       clock time with this head's load, because each overdraw is engine work
       done after the turn.
     - serious
     - Open.
     - top_turn_short_tiles (listed failure)
   * - X4
     - The grace window does not give the bound that Bounds states. A fence that
       a flood delays falls late in an angle turn, and the cells that miss the
       turn wait a round, not the delay.
     - serious
     - Open.
     - top_flood_no_bucket, top_flood_stream_bucket (listed failures)
   * - X5
     - The share guarantee and its counters used a backlog (a queued item) that
       includes work the engine cannot be given, such as cells waiting for their
       tile's fence, so a head's idle reserved turn counted as backlogged.
     - serious
     - A head is backlogged on an engine when its next job meets every admission
       condition but the engine's ready (Engine ready). The counters take the
       round robins' own admission signals, and the test uses the same
       definition.
     - top_angle_shares_short, top_angle_shares, unit_sched
   * - X6
     - The use case 2 latency bound is not shown for the weight-1 head. With the
       32-cycle angle charge floor it leaves 1,872 cycles for the memory time of
       the last chirp, tile and records.
     - serious
     - Open. The bound is as before and the acceptance test measures the
       latency.
     - top_uc2_four_heads
   * - X7
     - The 32-cycle angle charge floor matches the engine's item rate only at a
       128-cycle gather, and a turn's count starts one cycle after the last
       earlier item is reported, so up to one item's hold of another head is
       counted in the new turn.
     - minor
     - Open.
     - None
   * - X8
     - A head whose responses are each slow but within RESP_LIMIT (W4) holds the
       Doppler engine for every head, about 96,000 cycles per tile at
       4,000-cycle write responses, and waits at the cube writer's and point
       output's ports for the other heads.
     - serious
     - In part. The fabric reserves a head's room when a port takes a request,
       and the Doppler engine offers only requests of heads with room, so a
       request at its cap does not hold the engine's port. The write-back park
       that removes the tile's beats from the engine is specified and not built.
     - top_isolation4_slow_within_limit, top_isolation4_slow_gather_within_limit
       (listed failures), unit_fabric
   * - X9
     - Bounds lists the cells dispatched before their slot's first report as a
       hold not charged, while Engine time charged as used charges their overrun
       through the debt.
     - minor
     - Open.
     - None
   * - X10
     - The worked case of 3,072-cycle tiles gives wrong budgets, and the
       weight-2 case leaves out an admission at exactly 4,098 counted cycles.
     - minor
     - Open.
     - None
   * - X11
     - Engine ready said that neither ready signal waits for write responses,
       although a tile whose write-back waits for its head's room keeps its
       buffer.
     - minor
     - The doppler_sched_ready row says that write responses can hold it, as
       Cost of a late head states.
     - None
   * - X12
     - The fit test never applies to an angle turn of weight 1 to 5, because the
       grace window is longer than its quantum.
     - minor
     - Open.
     - None
   * - X13
     - Turns and Bounds give different bounds for the work that a late job
       leaves after its turn.
     - minor
     - Open.
     - None
   * - X14
     - With RESP_LIMIT at zero one unanswered read keeps an angle item
       unreported, and no later angle turn of any head starts to count.
     - minor
     - Open.
     - None
   * - X15
     - The backlog gate of the engine-time counters was taken in the report
       cycle, so a window edge can take a whole turn out of one head's count.
     - serious
     - The counters count whole rounds in which every enabled head was
       backlogged, sorted by their decision cycle.
     - top_angle_shares_short, unit_sched, sfr_sched_stats_checker
   * - X16
     - The test plan measured shares on the old backlog.
     - minor
     - The test plan and the test use the Engine ready definition.
     - top_angle_shares_short, top_angle_shares
   * - X17
     - The backlog table required staging room and a bucket for a frame-end
       marker, while Dispatch order named them for cells only.
     - minor
     - Dispatch order says that a marker needs them too, as the RTL does.
     - None
   * - X18
     - The Doppler backlog row must follow every admission condition, including
       the write-back park's room flag.
     - minor
     - The row follows Dispatch order. The room flag is not built, so it is not
       an admission condition yet.
     - None
   * - X19
     - The share's target was not stated.
     - minor
     - The target is the head's weight over the sum of the enabled heads'
       weights.
     - None
   * - X20
     - The park's entry rule did not say whether its wait count restarts at each
       burst, and a head with responses of 129 to 300 cycles would never park.
     - serious
     - The specified park is entered after 32 cycles with the beat queue full
       and no room. Not built.
     - None
   * - X21
     - W4 stays open for the cube writer's and point output's ports.
     - serious
     - Open. A per-head hold budget at the ports stopped a lone slow head on its
       own ring writes and was removed.
     - top_writeback_order
   * - X22
     - The interface was not updated for the two-context limit and the park in
       Worked cases, Engine ready and Bounds.
     - minor
     - The park's room counts the VC regions with a three-region park, and
       Engine ready was updated. Not built.
     - None
   * - X23
     - Reset values of the room bits, counts and park state were not given.
     - minor
     - Stated in the microarchitecture.
     - None
   * - X24
     - The park's RAM is in the shared class although it holds one head's beats.
     - minor
     - The reason is stated in the register table. Not built.
     - None
   * - X25
     - (Fixed-window turn rule) A late-work charge falls on the heads that
       waited behind the late job, and the lost time is not given back.
     - serious
     - The fixed-window rule is not in this release.
     - None
   * - X26
     - (Fixed-window turn rule) A head whose tiles do not fill TILE_SIZE gets
       75% of its weight's engine time.
     - serious
     - The fixed-window rule is not in this release.
     - None
   * - X27
     - (Fixed-window turn rule) A delay that another head causes still costs a
       whole round.
     - serious
     - The fixed-window rule is not in this release.
     - None
   * - X28
     - (Fixed-window turn rule) The use case 2 bound leaves out the latency from
       the last tile's feed to its fence.
     - serious
     - The fixed-window rule is not in this release.
     - None
   * - X29
     - (Fixed-window turn rule) Engine ready contradicts the fixed turns.
     - minor
     - The fixed-window rule is not in this release.
     - None
   * - X30
     - (Fixed-window turn rule) The projection assumes read and gather times
       that the fabric does not guarantee.
     - minor
     - The fixed-window rule is not in this release.
     - None
   * - X31
     - (Fixed-window turn rule) The turns after a join are sized with a quantum
       that a weight change can alter.
     - minor
     - The fixed-window rule is not in this release.
     - None
   * - X32
     - (Fixed-window turn rule) Reset values of the projection registers are not
       given.
     - minor
     - The fixed-window rule is not in this release.
     - None
   * - X33
     - (Fixed-window turn rule and park) The projection does not model the two-
       context limit.
     - minor
     - Neither rule is in this release.
     - None
