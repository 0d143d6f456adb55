"""Turn checks of the reserved round robins, from the turn trace checker's logs."""

from sfr_tb_flows import job_costs, read_probes
from sfr_tb_isolation import CLOCK_PS

ENGINES = ("doppler", "angle")

# Not-ready cycles at a turn start beyond the baseline's that show a held write-back context
HELD_MARGIN = 1000

# Counted cycles from a turn's first counted cycle within which a first dispatch needs no fit
# (interface specification, Turns)
GRACE = 1024


class Turn:
    """One turn as the trace logged it."""

    def __init__(self, fields):
        (self.head, self.start, self.end, self.load, self.counted, self.first_counted,
         self.first_grant, self.member, self.no_budget, self.next_head) = fields

    @property
    def cycles(self):
        return self.end - self.start + 1

    @property
    def cut(self):
        """A turn that ended early because its head left the round (entered IDLE)."""
        return not self.member and self.end > self.start


def read_turns(case):
    """Turns and dispatches of each reserved round robin, by engine."""
    result = {}
    for path in sorted(case.out.glob("turns.*")):
        name = path.name.lower()
        engine = next((e for e in ENGINES if e in name), None)
        if engine is None:
            raise ValueError(f"turn trace of an unknown round robin: {path.name}")
        turns, grants = [], []
        for line in path.read_text().splitlines():
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "turn" and len(fields) == 11:
                turns.append(Turn([int(v) for v in fields[1:]]))
            elif fields[0] == "grant" and len(fields) == 5:
                grants.append(tuple(int(v) for v in fields[1:]))
            else:
                raise ValueError(f"unparsed turn trace line: {line}")
        result[engine] = (turns, grants)
    for engine in ENGINES:
        if engine not in result or not result[engine][0]:
            raise ValueError(f"no turn trace of the {engine} round robin")
    return result


def doppler_estimate(cfg):
    """Doppler tile estimate: the feed time of a whole tile."""
    return cfg.tile_rows * cfg.num_rx * cfg.n_chirps // 4


def turn_of(turns, head, cycle):
    """The turn of a head that holds a cycle, from turns sorted by their start."""
    for turn in turns:
        if turn.head == head and turn.start <= cycle <= turn.end:
            return turn
    return None


def check_fit(case, label, traces):
    """Every Doppler dispatch has budget and two cycles left, and a turn's first dispatch made
    GRACE or more counted cycles after its first counted cycle fits in the cycles left,
    e + 2 <= T in its decision cycle (interface specification, Turns). Every cycle after a
    Doppler turn's first counted cycle is counted. A job admitted late in a turn therefore never
    holds the engine past the turn by more than the grace without being charged for it."""
    turns, grants = traces["doppler"]
    heads = {hs.head: hs for hs in case.heads}
    late = []
    for head, cycle, timer, budget in grants:
        e = doppler_estimate(heads[head].cfg)
        turn = turn_of(turns, head, cycle)
        if turn is None:
            late.append((head, cycle, timer, budget, e, "outside every turn of its head"))
        elif budget <= 0 or timer < 2:
            late.append((head, cycle, timer, budget, e, "without budget or two cycles left"))
        elif e + 2 > timer and cycle == turn.first_grant and cycle - turn.first_counted >= GRACE:
            late.append((head, cycle, timer, budget, e,
                         f"as the turn's first dispatch, {cycle - turn.first_counted} cycles after "
                         f"its first counted cycle, {e + 2 - timer} cycles past the turn"))
    case.log(f"  {label}: {len(grants)} Doppler dispatches, {len(late)} against the turn rules")
    for head, cycle, timer, budget, e, why in late[:8]:
        case.log(f"    head {head} at cycle {cycle}: e + 2 = {e + 2}, timer {timer}, budget "
                 f"{budget}, {why}")
    if not grants:
        case.log(f"  {label}: no Doppler dispatch in the turn trace")
        return 1
    return len(late)


def check_counted(case, label, traces, heads=None, in_a_row=True):
    """Every turn lasts exactly as many counted cycles as its timer was loaded with, and with
    in_a_row all of them follow one another from its first counted cycle. Only a turn cut short
    by its head entering IDLE is shorter."""
    errors = 0
    for engine in ENGINES:
        turns, _ = traces[engine]
        checked = 0
        bad = []
        for turn in turns:
            if heads is not None and turn.head not in heads:
                continue
            if turn.cut or not turn.member or turn.load <= 0:
                continue
            checked += 1
            after_ready = turn.end - turn.first_counted + 1 if turn.first_counted >= 0 else -1
            if turn.counted != turn.load or (in_a_row and after_ready != turn.load):
                bad.append(turn)
        who = "every head" if heads is None else "head " + ", ".join(map(str, sorted(heads)))
        rule = "in a row from the first counted cycle" if in_a_row else "in counted cycles"
        case.log(f"  {label} {engine}: {checked} turns of {who}, {len(bad)} not lasting their "
                 f"load {rule}")
        for turn in bad[:6]:
            case.log(f"    head {turn.head} turn at {turn.start}..{turn.end}: load {turn.load}, "
                     f"counted {turn.counted}, first counted {turn.first_counted}, "
                     f"{turn.end - turn.first_counted + 1} cycles from it to the end, "
                     f"{'no dispatch' if turn.first_grant < 0 else 'dispatched'}")
        if checked == 0:
            case.log(f"  {label} {engine}: no turn to check")
            errors += 1
        errors += len(bad)
    return errors


def turn_lengths(traces, engine, head, dispatched):
    """Wall-clock lengths of a head's member turns, with or without a dispatch."""
    turns, _ = traces[engine]
    return [t.cycles for t in turns if t.head == head and t.member
            and t.load > 0 and (t.first_grant >= 0) == dispatched]


def compare_halted(base, fault, base_traces, fault_traces, head):
    """A halted head's angle turns against the same head's working turns of the baseline. Both
    are printed, and every turn after the head's last dispatch must be no longer than its
    not-ready start plus its load, which a working turn that dispatches in its first counted
    cycle also takes."""
    errors = 0
    working = turn_lengths(base_traces, "angle", head, True)
    turns, _ = fault_traces["angle"]

    # take every turn after the head's last dispatch, not a sample of them
    halted_at = max((t.end for t in turns if t.head == head and t.first_grant >= 0), default=0)
    halted = [t for t in turns if t.head == head and t.member and t.load > 0
              and t.first_grant < 0 and t.start > halted_at]
    if not working or not halted:
        base.log(f"  head {head}: {len(working)} working and {len(halted)} halted angle turns, "
                 f"too few to compare")
        return 1
    longest = max(t.cycles for t in halted)
    base.log(f"  head {head} angle turns: working {min(working)} to {max(working)} cycles "
             f"(mean {sum(working) / len(working):.0f}), {len(halted)} halted from cycle "
             f"{halted_at} on, {min(t.cycles for t in halted)} to {longest} cycles (mean "
             f"{sum(t.cycles for t in halted) / len(halted):.0f})")
    for t in halted:
        limit = (t.first_counted - t.start if t.first_counted >= 0 else t.cycles) + t.load
        if t.cycles > limit:
            errors += 1
            if errors <= 6:
                base.log(f"    halted turn at {t.start}..{t.end}: {t.cycles} cycles, not ready "
                         f"for {t.first_counted - t.start}, load {t.load}, so {t.cycles - limit} "
                         f"more cycles than a working turn")
    base.log(f"  head {head}: {errors} of {len(halted)} halted angle turns longer than a working "
             f"turn would be")
    return errors


def check_kept(case, label, traces, head):
    """A head that is soft-reset and started again stays a member of both rounds: from its first
    member turn on, none of its turns is passed or cut short, in IDLE as in RUN."""
    errors = 0
    for engine in ENGINES:
        turns, _ = traces[engine]
        own = [t for t in turns if t.head == head]
        first = next((i for i, t in enumerate(own) if t.member), None)
        if first is None:
            case.log(f"  {label} {engine}: head {head} never had a member turn")
            errors += 1
            continue
        kept = own[first:]
        lost = [t for t in kept if not t.member or t.cut]
        case.log(f"  {label} {engine}: head {head} has {len(kept)} turns from its first member "
                 f"turn on, {len(lost)} of them passed or cut")
        for turn in lost[:6]:
            case.log(f"    head {head} turn at {turn.start}..{turn.end}: "
                     f"{'cut' if turn.cut else 'passed'}")
        errors += len(lost)
    return errors


def uncounted_starts(case, label, traces, heads):
    """Print the longest stretch before the first counted cycle of each head's Doppler turns."""
    turns, _ = traces["doppler"]
    for head in heads:
        waits = [t.first_counted - t.start for t in turns
                 if t.head == head and t.member and t.first_counted >= 0]
        if waits:
            case.log(f"  {label}: head {head} Doppler turns start with up to {max(waits)} cycles "
                     f"that are not counted ({sum(waits)} over {len(waits)} turns)")


def longest_uncounted(traces, heads):
    """The longest stretch before the first counted cycle of the heads' Doppler turns."""
    turns, _ = traces["doppler"]
    waits = [t.first_counted - t.start for t in turns
             if t.head in heads and t.member and t.first_counted >= 0]
    return max(waits) if waits else None


def check_held(base, fault, base_traces, fault_traces, heads):
    """The faulted run must start another head's Doppler turn with a not-ready stretch longer
    than any of the baseline by at least HELD_MARGIN cycles, or the case never held a context
    at another head's turn start."""
    uncounted_starts(base, "baseline run", base_traces, heads)
    uncounted_starts(fault, "fault run", fault_traces, heads)
    before = longest_uncounted(base_traces, heads)
    after = longest_uncounted(fault_traces, heads)
    if before is None or after is None:
        base.log("  held context: no member turn of the other heads in a trace")
        return 1
    base.log(f"  held context: other heads' Doppler turns start with up to {after} cycles not "
             f"counted, against {before} in the baseline (at least {HELD_MARGIN} more needed)")
    if after < before + HELD_MARGIN:
        base.log("  held context: the slow write-back never held another head's turn start, so "
                 "the case was not reached")
        return 1
    return 0


def check_on_time(base, fault, base_traces, fault_traces, heads):
    """No Doppler turn of another head may start with a not-counted stretch that is HELD_MARGIN
    cycles or more longer than the longest of the baseline, because that is a turn start held
    by a job of the faulted head. A tile that a late admission leaves in the engine past its
    turn holds the next free buffer for up to a whole feed of 4,096 cycles."""
    before = longest_uncounted(base_traces, heads)
    after = longest_uncounted(fault_traces, heads)
    if before is None or after is None:
        base.log("  turn starts: no member turn of the other heads in a trace")
        return 1
    turns, _ = fault_traces["doppler"]
    late = [t for t in turns if t.head in heads and t.member
            and t.first_counted >= 0 and t.first_counted - t.start >= before + HELD_MARGIN]
    base.log(f"  turn starts: other heads' Doppler turns start with up to {after} cycles not "
             f"counted, against {before} in the baseline, {len(late)} of them {HELD_MARGIN} or "
             f"more cycles longer")
    for turn in late[:6]:
        base.log(f"    head {turn.head} turn at {turn.start}..{turn.end}: first ready at "
                 f"{turn.first_counted}, {turn.first_counted - turn.start} cycles not counted")
    return len(late)


def job_bucket_levels(bucket, depth, charges, last):
    """Job bucket level in sixteenths of a byte in every cycle up to last, from the debits of
    its head's dispatches (interface specification, Job bucket). The level starts full."""
    rate = bucket & 0xFFFF
    cap = 16 * depth
    debit = [0] * (last + 2)
    for cycle, cost in charges:
        if cycle <= last:
            debit[cycle] += 16 * cost
    levels = [0] * (last + 1)
    level = cap
    for cycle in range(last + 1):
        levels[cycle] = level
        level = min(cap, level + rate - debit[cycle])
    return levels


def check_late_reached(case, label, traces, head):
    """The case must reach its condition: the job bucket covers a head's second tile of a frame
    after the first counted cycle of one of the head's turns, in which it has not dispatched.
    The bucket is replayed from the head's dispatches of both engines, once with every angle
    item charged nothing and once with the largest cell cost, and both replays must place the
    cover in the same turn. A tile has the line buffer room and its slot state from its frame's
    first tile on, which this assumes."""
    hs = next(h for h in case.heads if h.head == head)
    cfg = hs.cfg
    buckets = hs.spec.get("buckets", {})
    bucket, depth = buckets.get("job_bucket", 0), buckets.get("job_depth", 0)
    if not bucket >> 31 & 1:
        case.log(f"  {label}: head {head}'s job bucket is not enabled, so no admission is late")
        return 1
    turns, grants = traces["doppler"]
    _, angle_grants = traces["angle"]
    tiles = cfg.n // cfg.tile_rows
    tile_cost, cell_cost, _ = job_costs(cfg)
    own = [g[1] for g in grants if g[0] == head]
    items = [g[1] for g in angle_grants if g[0] == head]
    last = max(t.end for t in turns)
    replays = [job_bucket_levels(bucket, depth, [(c, tile_cost) for c in own]
                                 + [(c, cost) for c in items], last) for cost in (0, cell_cost)]
    estimate = doppler_estimate(cfg)
    late = 0
    for n in range(1, len(own)):
        if n % tiles == 0:
            continue
        covers = []
        for levels in replays:
            covers.append(next((c for c in range(own[n - 1] + 1, own[n] + 1)
                                if levels[c] >= 16 * tile_cost), None))
        if None in covers:
            case.log(f"  {label}: head {head}'s tile dispatched at {own[n]} before its bucket "
                     f"covers it in the replay")
            return 1
        turn = turn_of(turns, head, covers[0])
        if turn is None or turn is not turn_of(turns, head, covers[1]) \
                or not turn.member or turn.first_counted < 0:
            continue
        if turn.first_counted + 2 < covers[0] and covers[1] < turn.end - 2 \
                and (turn.first_grant < 0 or turn.first_grant > covers[1]):
            late += 1
            left = turn.end - covers[1] + 1
            fits = "fits" if estimate + 2 <= left else "does not fit"
            case.log(f"  {label}: head {head}'s bucket covers a tile at cycle {covers[0]} to "
                     f"{covers[1]}, {covers[0] - turn.first_counted} cycles into its turn "
                     f"{turn.start}..{turn.end}, with {left} cycles left, so e + 2 = "
                     f"{estimate + 2} {fits}")
    case.log(f"  {label}: {late} late admissions of head {head}")
    return 0 if late else 1


def check_left(case, traces, head):
    """A write of 0 to the enable bit of a member in IDLE takes it out of both rounds: a turn of
    it that runs when the write takes effect is cut in that cycle, and every later turn of it is
    passed in one cycle. The write must land in at least one such turn, or the case did not cut
    one."""
    before = probe_cycle(case, "before_disable")
    written = probe_cycle(case, "disable_written")
    if before is None or written is None:
        case.log("  no probe of HEAD_ENABLE before and after the write")
        return 1
    errors = 0
    cuts = 0
    for engine in ENGINES:
        turns = [t for t in traces[engine][0] if t.head == head]
        around = [t for t in turns if t.start <= written and t.end >= before]
        later = [t for t in turns if t.start > written]
        cut = [t for t in around if t.cut]
        overran = [t for t in around if t.member and t.end > written]
        kept = [t for t in later if t.member or t.end > t.start]
        cuts += len(cut)
        case.log(f"  {engine}: head {head}'s HEAD_ENABLE write between cycles {before} and "
                 f"{written}, {len(cut)} turns cut, {len(overran)} member turns running past it, "
                 f"{len(later)} later turns of which {len(kept)} not passed in one cycle")
        for turn in cut + overran + kept[:4]:
            case.log(f"    head {head} turn at {turn.start}..{turn.end}: load {turn.load}, "
                     f"counted {turn.counted}, {'member' if turn.member else 'not a member'}")
        if not later:
            errors += 1
        errors += len(overran) + len(kept)
    if cuts == 0:
        case.log(f"  the write landed in no turn of head {head}, so no cut was seen")
        errors += 1
    return errors


# Angle engine base of a quantum (interface specification, Shares)
ANGLE_BASE = 202


def counting_start(turn):
    """A turn's first counted cycle, the trace's sixth column. Older traces name it the first
    ready cycle, which is the same cycle for a Doppler turn."""
    return turn.first_counted if hasattr(turn, "first_counted") else turn.first_ready


def quantum(hs, engine):
    """A head's quantum for one engine: its weight times the engine's base (interface
    specification, Shares). The Doppler base follows the build's tile size."""
    if "weights" in hs.spec:
        weight = hs.spec["weights"][engine]
    else:
        weight = hs.spec.get("weight", 1)
    base = hs.cfg.tile_samples // 4 + 2 if engine == "doppler" else ANGLE_BASE
    return max(1, weight) * base


def check_full_loads(case, label, traces, heads=None):
    """Every member turn's timer is loaded with its head's whole quantum, whatever the head's
    debt, so a debt limits only the budget (interface specification, Turns). A turn cut when
    its head leaves the round is left out, since only its end differs."""
    errors = 0
    by_head = {hs.head: hs for hs in case.heads}
    for engine in ENGINES:
        turns, _ = traces[engine]
        checked = 0
        bad = []
        for turn in turns:
            if turn.head not in by_head or (heads is not None and turn.head not in heads):
                continue
            if not turn.member or turn.cut:
                continue
            checked += 1
            if turn.load != quantum(by_head[turn.head], engine):
                bad.append(turn)
        case.log(f"  {label} {engine}: {checked} member turns, {len(bad)} not loaded with their "
                 f"head's quantum")
        for turn in bad[:6]:
            case.log(f"    head {turn.head} turn at {turn.start}..{turn.end}: load {turn.load}, "
                     f"quantum {quantum(by_head[turn.head], engine)}")
        if checked == 0:
            case.log(f"  {label} {engine}: no member turn to check")
            errors += 1
        errors += len(bad)
    return errors


def check_starts(base, fault, base_traces, fault_traces, heads, faulty):
    """Every turn of the other heads starts in the same cycle as the turn of the same head and
    number in the baseline, on both engines, up to the last turn that both traces hold. A turn
    of another head that moves shows that the faulted head's own load changed the length of a
    turn before it. Each other head needs turns after the faulted head's first Doppler dispatch
    in the faulted run, the first cycle in which its load can differ, or nothing is compared."""
    errors = 0
    _, grants = fault_traces["doppler"]
    after = next((g[1] for g in grants if g[0] == faulty), None)
    if after is None:
        base.log(f"  turn starts: head {faulty} never dispatched a tile in the faulted run")
        return 1
    for engine in ENGINES:
        base_turns, _ = base_traces[engine]
        fault_turns, _ = fault_traces[engine]
        common = min(max(t.end for t in base_turns), max(t.end for t in fault_turns))
        for head in heads:
            a = [t for t in base_turns if t.head == head and t.member and t.end <= common]
            b = [t for t in fault_turns if t.head == head and t.member and t.end <= common]
            moved = [(x, y) for x, y in zip(a, b) if x.start != y.start]
            later = sum(1 for x in a if x.start >= after)
            worst = max((abs(y.start - x.start) for x, y in moved), default=0)
            base.log(f"  turn starts {engine} head {head}: {min(len(a), len(b))} member turns up "
                     f"to cycle {common} ({later} from cycle {after} on), {len(moved)} moved, "
                     f"worst by {worst} cycles")
            for x, y in moved[:4]:
                base.log(f"    turn {a.index(x)}: baseline {x.start}..{x.end} (load {x.load}), "
                         f"faulted run {y.start}..{y.end} (load {y.load}), "
                         f"{y.start - x.start:+d} cycles")
            if len(a) != len(b):
                base.log(f"    {len(a)} turns in the baseline and {len(b)} in the faulted run "
                         f"up to cycle {common}")
                errors += 1
            if later < 2:
                base.log(f"  turn starts {engine} head {head}: fewer than two turns after cycle "
                         f"{after}, so too little is compared after the difference")
                errors += 1
            errors += len(moved)
    return errors


def first_grant_turn(traces, head):
    """The Doppler turn of a head that holds its first dispatch, and that dispatch."""
    turns, grants = traces["doppler"]
    first = next((g for g in grants if g[0] == head), None)
    if first is None:
        return None, None
    return turn_of(turns, head, first[1]), first


def check_first_tile(base, fault, base_traces, fault_traces, head):
    """The case must reach its admission: in the baseline the head's first tile is dispatched in
    the first counted cycle of its turn, and in the faulted run in the turn that starts in the
    same cycle, the case's number of counted cycles later, still fitting (e + 2 <= T)."""
    hs = next(h for h in base.heads if h.head == head)
    target = base.spec["admission_offset"]
    tolerance = base.spec.get("admission_tolerance", 0)
    estimate = doppler_estimate(hs.cfg)
    errors = 0
    base_turn, base_grant = first_grant_turn(base_traces, head)
    fault_turn, fault_grant = first_grant_turn(fault_traces, head)
    if base_turn is None or fault_turn is None:
        base.log(f"  first tile: no dispatch of head {head} inside one of its turns in a run")
        return 1
    base.log(f"  first tile: baseline dispatch at {base_grant[1]} in the turn at "
             f"{base_turn.start}..{base_turn.end}, first counted cycle "
             f"{counting_start(base_turn)}, "
             f"timer {base_grant[2]} of {base_turn.load}")
    if base_grant[1] != counting_start(base_turn):
        base.log("  first tile: the baseline does not dispatch in its turn's first counted cycle, "
                 "so its release is not where the case needs it")
        errors += 1
    offset = fault_grant[1] - counting_start(fault_turn)
    fits = estimate + 2 <= fault_grant[2]
    base.log(f"  first tile: faulted run dispatch at {fault_grant[1]} in the turn at "
             f"{fault_turn.start}..{fault_turn.end}, {offset} counted cycles in (target {target}, "
             f"tolerance {tolerance}), timer {fault_grant[2]}, e + 2 = {estimate + 2} "
             f"{'fits' if fits else 'does not fit'}")
    if fault_turn.start != base_turn.start:
        base.log("  first tile: the faulted run's turn does not start where the baseline's does")
        errors += 1
    if abs(offset - target) > tolerance or not fits:
        base.log("  first tile: the admission did not land where the case needs it")
        errors += 1
    return errors


def dispatches_per_turn(traces, head):
    """Number of Doppler dispatches in each turn of a head, in turn order."""
    turns, grants = traces["doppler"]
    own = [t for t in turns if t.head == head and t.member]
    return [sum(1 for g in grants if g[0] == head and t.start <= g[1] <= t.end) for t in own]


def check_tile_count(base, fault, base_traces, fault_traces, head):
    """The case must reach the difference it measures: some turn of the head takes a second
    tile in the baseline, and no turn of it does in the faulted run, in which its tiles come one
    per turn."""
    a = dispatches_per_turn(base_traces, head)
    b = dispatches_per_turn(fault_traces, head)
    base.log(f"  tiles per turn of head {head}: baseline {sum(1 for n in a if n >= 2)} turns with "
             f"two or more of {sum(1 for n in a if n)} with a tile, faulted run "
             f"{sum(1 for n in b if n >= 2)} of {sum(1 for n in b if n)}")
    if not any(n >= 2 for n in a) or any(n >= 2 for n in b) or sum(1 for n in b if n) < 2:
        base.log("  tiles per turn: the runs do not differ in the second tile of a turn")
        return 1
    return 0


def check_join_debt(base, fault, base_traces, fault_traces, lone, joining):
    """The case must reach its join, and the lone head's debt must not reach the shared round.
    In the faulted run the lone head's first two tiles go into one lone turn, which overdraws,
    and the joining head's first turn follows that turn. In the baseline that turn takes one
    tile. In both runs the lone head's next turn is shared and starts with its whole budget
    (interface specification, Turns: a lone turn's overdraw is dropped when another head is a
    member at its end), so its first dispatch finds the budget equal to the timer."""
    errors = 0
    for run, traces, tiles in (("baseline", base_traces, 1), ("faulted run", fault_traces, 2)):
        turns, grants = traces["doppler"]
        own = [g for g in grants if g[0] == lone]
        if len(own) < 3:
            base.log(f"  join: {len(own)} dispatches of head {lone} in the {run}, too few")
            errors += 1
            continue
        turn = turn_of(turns, lone, own[0][1])
        taken = sum(1 for g in own if turn is not None and turn.start <= g[1] <= turn.end)
        first_joined = next((t for t in turns if t.head in joining and t.member), None)
        later = next((t for t in turns if turn is not None and t.head == lone
                      and t.start > turn.end), None)
        between = [t for t in turns if turn is not None and first_joined is not None
                   and t.member and turn.end < t.start < first_joined.start]
        if turn is None or first_joined is None or later is None:
            base.log(f"  join: no lone turn with a tile, joining turn or later turn in the {run}")
            errors += 1
            continue
        grant = next((g for g in own if later.start <= g[1] <= later.end), None)
        base.log(f"  join {run}: head {lone}'s turn at {turn.start}..{turn.end} takes {taken} "
                 f"tiles, head {first_joined.head}'s first turn starts at {first_joined.start}, "
                 f"head {lone}'s next turn at {later.start}..{later.end} (load {later.load}) "
                 + (f"dispatches at {grant[1]} with timer {grant[2]} and budget {grant[3]}"
                    if grant else "does not dispatch"))
        if taken != tiles or first_joined.start <= turn.end or between:
            base.log(f"  join: the {run} does not join after a lone turn of {tiles} tiles")
            errors += 1
        if grant is None or grant[3] != grant[2] or grant[1] != counting_start(later):
            base.log(f"  join: in the {run} head {lone}'s first shared turn does not dispatch in "
                     f"its first counted cycle with its budget equal to its timer")
            errors += 1
    return errors


def run_turn_checks(base, fault):
    """The turn checks that a case names, on its baseline and faulted runs."""
    checks = base.spec.get("turn_checks", [])
    if not checks:
        return 0
    faulty = base.spec["faulty_head"]
    others = [hs.head for hs in base.heads if hs.head != faulty]
    try:
        traces = {"baseline": read_turns(base), "fault": read_turns(fault)}
    except ValueError as exc:
        base.log(f"  turn checks could not run: {exc}")
        return 1
    errors = 0
    for run, case in (("baseline", base), ("fault", fault)):
        if "fit" in checks:
            errors += check_fit(case, f"{run} run", traces[run])
            uncounted_starts(case, f"{run} run", traces[run], others)
        if "counted" in checks:
            errors += check_counted(case, f"{run} run", traces[run])
        if "loaded" in checks:
            errors += check_counted(case, f"{run} run", traces[run], in_a_row=False)
        if "full_load" in checks:
            errors += check_full_loads(case, f"{run} run", traces[run])
    if "held" in checks:
        errors += check_held(base, fault, traces["baseline"], traces["fault"], others)
    if "late_reached" in checks:
        errors += check_late_reached(fault, "fault run", traces["fault"], faulty)
    if "on_time" in checks:
        errors += check_on_time(base, fault, traces["baseline"], traces["fault"], others)
    if "halted" in checks:
        errors += compare_halted(base, fault, traces["baseline"], traces["fault"], faulty)
    if "member" in checks:
        errors += check_member(fault, traces["fault"], faulty)
    if "left" in checks:
        errors += check_left(fault, traces["fault"], faulty)
    if "kept" in checks:
        errors += check_kept(fault, "fault run", traces["fault"], faulty)
    if "join_debt" in checks:
        errors += check_join_debt(base, fault, traces["baseline"], traces["fault"], faulty, others)
    if "tile_count" in checks:
        errors += check_tile_count(base, fault, traces["baseline"], traces["fault"], faulty)
    if "first_tile" in checks:
        errors += check_first_tile(base, fault, traces["baseline"], traces["fault"], faulty)
    if "starts" in checks:
        errors += check_starts(base, fault, traces["baseline"], traces["fault"], others, faulty)
    return errors


def probe_cycle(case, tag):
    """Cycle at which the testbench logged a register probe, from the simulation log."""
    path = case.out / "sim.log"
    if not path.exists():
        return None
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) > 3 and fields[1] == "TB:" and fields[2] == tag and fields[3] == "register":
            return int(fields[0]) // CLOCK_PS
    return None


def check_member(case, traces, head):
    """A head that stays HALTED keeps its turns: after the HEAD_ENABLE write the trace must
    still show it as a member of both rounds, never passed, and HEAD_ENABLE must read 0 for
    it."""
    probes = read_probes(case)["reg"]
    written = probe_cycle(case, "disable_written")
    if "disable_written" not in probes or written is None:
        case.log("  no probe of HEAD_ENABLE after the write")
        return 1
    errors = 0
    if probes["disable_written"] >> head & 1:
        case.log(f"  HEAD_ENABLE reads {probes['disable_written']:#x} after the write, head "
                 f"{head} should read 0")
        errors += 1
    for engine in ENGINES:
        later = [t for t in traces[engine][0] if t.head == head and t.start > written]
        members = sum(1 for t in later if t.member)
        passes = len(later) - members
        case.log(f"  {engine}: head {head} after the HEAD_ENABLE write at cycle {written}: "
                 f"{members} member turns, {passes} passes")
        if members == 0 or passes:
            errors += 1
    return errors
