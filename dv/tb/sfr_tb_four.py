"""Four-head top-level flows: use case 2, the peak input rate, and isolation against a baseline."""

import re
from bisect import bisect_right
from types import SimpleNamespace

from sfr_tb_flows import Batch, Script, read_probes
from sfr_tb_turns import counting_start, first_grant_turn, read_turns, run_turn_checks
from sfr_tb_isolation import (CLOCK_PS, FAULTS, HEAD_HALTED, HEAD_IDLE, HEAD_RUN, STATUS_DRAIN_DONE,
                              STATUS_DRAIN_TIMEOUT, STATUS_DROPPED, STATUS_FATAL,
                              expect_good_head_clean, read_latency, safety_bits)

# requirement figures
LATENCY_LIMIT = 600000
SHARE_TOLERANCE = 0.05
GROWTH_LIMIT = 5.0
WRITE_SHARE_MIN = 0.80

# engine costs (interface specification, Shares)
DOPPLER_BASE = 4098
ANGLE_BASE = 202

ENGINE_COUNTERS = ("RANGE_TIME", "DOPPLER_TIME", "DOPPLER_BACKLOG_TIME", "ANGLE_TIME",
                   "ANGLE_BACKLOG_TIME")
IRQ_EVENTS = STATUS_DROPPED | STATUS_FATAL | STATUS_DRAIN_TIMEOUT
CLIENT_CUBE = 0
AXI_CLIENTS = ("cube", "doppler", "angle", "output")
RESP_SLVERR = 2
RESP_DECERR = 3
SLOT_FREE = 0
SLOT_FILLING = 1
SLOT_WRITTEN = 2
SLOT_TRANSFORMING = 3
SLOT_GATHERING = 4
SLOT_ABORTING = 5


def on(case, s, hs):
    """A script of another head that adds to the same operation list."""
    t = Script(case, hs)
    t.ops = s.ops
    return t


def start_all(case):
    """Program every head, its weight and buckets included, and start them together."""
    s = Script(case, case.heads[0])
    s.add("print programming every head", f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    mask = 0
    for hs in case.heads:
        s.add(*hs.program(case.regs))
        mask |= 1 << hs.head
    # interrupts on drops and head errors, so a test can see them at the pins
    for hs in case.heads:
        on(case, s, hs).write("IRQ_ENABLE", IRQ_EVENTS)
    s.add(f"apb_w {s.sup('SAFETY_IRQ_ENABLE'):x} fff")
    # a case that sets the response limit sets it in both runs
    if "resp_limit" in case.spec:
        s.add(f"apb_w {s.sup('RESP_LIMIT'):x} {case.spec['resp_limit']:x}")
    # a baseline and its faulted run enable the heads in the same cycle, however long each
    # one's programming took, so that the two differ only in the fault
    if "enable_cycle" in case.spec:
        s.add(f"wait_until {case.spec['enable_cycle']}")
    s.enable(mask)
    for hs in case.heads:
        on(case, s, hs).poll_head_state(HEAD_RUN, 20000)
    return s


def probe_engine_time(case, s):
    for hs in case.heads:
        t = on(case, s, hs)
        for name in ENGINE_COUNTERS:
            t.probe(f"h{hs.head}_{name.lower()}", name)


def weight_of(hs, engine):
    """A head's weight for one engine: its own per-engine weight, or the weight of all three."""
    if "weights" in hs.spec:
        return max(1, hs.spec["weights"][engine])
    return max(1, hs.spec.get("weight", 1))


def tile_cost(cfg):
    return cfg.tile_rows * cfg.n_chirps * cfg.num_rx // 4


def doppler_hold(cfg):
    """Hold time of a whole tile when engine time is charged as used: the busier of the column
    feed and the VC extraction with its flush step."""
    group = 1 if cfg.num_rx <= 8 else 2
    feed = cfg.tile_rows * cfg.num_rx * cfg.n_chirps // 4
    extract = cfg.tile_rows * cfg.dprime * cfg.num_tx * group + 1
    return max(feed, extract)


def angle_hold(cfg):
    """Hold time of a cell with data when engine time is charged as used."""
    rows = set()
    n_az = 1 << cfg.az_log2
    n_el = 1 << cfg.el_log2
    for word in cfg.geometry[:cfg.n_vc]:
        row, column = (word >> 8) & 0xF, word & 0x3F
        if word >> 15 & 1 and row < n_el and column < n_az:
            rows.add(row)
    return max(-(-cfg.n_vc // 2), len(rows) * n_az // 4)


def read_trace(case):
    path = case.out / "axi_trace.txt"
    if not path.exists():
        return None
    events = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        if kind in ("aw", "ar", "b") and len(fields) == 4:
            events.append((kind, int(fields[1]), int(fields[2]), int(fields[3])))
        elif kind == "rl" and len(fields) == 3:
            events.append((kind, int(fields[1]), int(fields[2]), 0))
        elif kind == "w" and len(fields) == 2:
            events.append((kind, int(fields[1]), 0, 0))
        elif kind == "chirp" and len(fields) == 4:
            events.append((kind, int(fields[1]), int(fields[2]), int(fields[3])))
        else:
            raise ValueError(f"unparsed trace line: {line}")
    return events


# latency


def frame_latencies(case, heads, frames):
    """Cycles from each frame's end beat to its summary write, per head, or None if missing."""
    log = read_latency(case)
    if log is None:
        case.log("  latency: no latency log")
        return None
    ends, summaries = log
    result = {}
    for hs in heads:
        h = hs.head
        head_ends = ends.get(h, [])
        head_summaries = summaries.get(h, {})
        if len(head_ends) < frames:
            case.log(f"  latency: {len(head_ends)} frame ends of head {h}, expected {frames}")
            return None
        cycles = []
        for frame in range(frames):
            if frame not in head_summaries:
                case.log(f"  latency: no summary of head {h} frame {frame}")
                return None
            cycles.append(round((head_summaries[frame] - head_ends[frame]) / CLOCK_PS))
        result[h] = cycles
    return result


def check_latency_limit(case, frames):
    latencies = frame_latencies(case, case.heads, frames)
    if latencies is None:
        return 1
    errors = 0
    for h, cycles in latencies.items():
        worst = max(cycles)
        case.log(f"  head {h} latency from last chirp to summary: {', '.join(map(str, cycles))} "
                 f"cycles, worst {worst} (limit {LATENCY_LIMIT})")
        if worst > LATENCY_LIMIT:
            errors += 1
    return errors


# engine shares


def counters(case):
    probes = read_probes(case)["reg"]
    values = {}
    for hs in case.heads:
        for name in ENGINE_COUNTERS:
            tag = f"h{hs.head}_{name.lower()}"
            if tag not in probes:
                raise ValueError(f"no probe {tag}")
            values[(hs.head, name)] = probes[tag]
    return values


def share_errors(case, label, engine, measured, floor):
    """Shares of a measurement per head against the engine's weights. Fails a measurement too
    small to show contention."""
    total = sum(measured.values())
    weights = sum(weight_of(hs, engine) for hs in case.heads)
    if total < floor:
        case.log(f"  {label}: {total} backlogged cycles in all, less than {floor}, so the scene "
                 f"did not keep the engine contended")
        return 1, {}
    errors = 0
    shares = {}
    for hs in case.heads:
        share = measured[hs.head] / total
        target = weight_of(hs, engine) / weights
        shares[hs.head] = share
        deviation = share / target - 1.0
        verdict = "ok" if abs(deviation) <= SHARE_TOLERANCE else "OUT OF LIMIT"
        case.log(f"  {label} head {hs.head}: share {share:.4f} against weight share {target:.4f} "
                 f"({100 * deviation:+.1f} %, limit ±{100 * SHARE_TOLERANCE:.0f} %) {verdict}")
        if verdict != "ok":
            errors += 1
    return errors, shares


# cycles at either end of a round in which a change of the backlog makes its gating ambiguous,
# since the trace logs some flags a cycle after the scheduler sees them
GATE_MARGIN = 2

# an angle item's engine time is at least its charge floor (interface specification,
# Engine time charged as used); a Doppler tile's is its hold time
ANGLE_CHARGE_MIN = 32


def engine_time(engine, hold):
    """Engine time of a reported job from its hold time."""
    return max(hold, ANGLE_CHARGE_MIN) if engine == "angle" else hold


def read_sched_trace(case):
    """Dispatches, hold reports, slot states, cell-queue flags, turns and engine ready flags that
    the scheduler's trace checker logged, each with its cycle."""
    path = case.out / "sched_trace.txt"
    if not path.exists():
        raise ValueError("no scheduler trace")
    trace = {"ss": [], "cv": [], "fc": [], "lr": [], "or": [], "dd": [], "dh": [], "df": [],
             "ap": [], "ah": [], "dt": [], "at": [], "dr": [], "ar": []}
    sizes = {"ss": 5, "cv": 3, "fc": 8, "lr": 3, "or": 3, "dd": 5, "dh": 5, "df": 5, "ap": 3,
             "ah": 6, "dt": 3, "at": 3, "dr": 3, "ar": 3}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] not in sizes or len(fields) != sizes[fields[0]]:
            raise ValueError(f"unparsed scheduler trace line: {line}")
        trace[fields[0]].append(tuple(int(v) for v in fields[1:]))
    return trace


class Timeline:
    """A flag over cycles, kept as the cycles at which it changes."""

    def __init__(self, changes):
        self.cycles = [c for c, _ in changes]
        self.values = [v for _, v in changes]

    def at(self, cycle):
        i = bisect_right(self.cycles, cycle) - 1
        return self.values[i] if i >= 0 else False

    def always(self, first, last):
        """True when the flag holds in every cycle from first to last."""
        if not self.at(first):
            return False
        i = bisect_right(self.cycles, first)
        while i < len(self.cycles) and self.cycles[i] <= last:
            if not self.values[i]:
                return False
            i += 1
        return True


def no_job_buckets(case):
    """The trace does not show the job buckets, so the backlog is only known while every head's
    job bucket is disabled, which is the reset state."""
    for hs in case.heads:
        if "job_bucket" in {name.lower() for name in hs.spec.get("buckets", {})}:
            raise ValueError(f"head {hs.head} has a job bucket, which the backlog trace cannot show")


def doppler_backlog(case, trace):
    """Cycles in which every enabled head is backlogged on the Doppler engine (interface
    specification, Engine ready): a slot WRITTEN or TRANSFORMING with tiles not yet dispatched,
    and room in the head's detection line buffer. A dispatch takes its tile from the next cycle
    on."""
    no_job_buckets(case)
    heads = [hs.head for hs in case.heads]
    tiles = {hs.head: hs.cfg.n // hs.cfg.tile_rows for hs in case.heads}
    events = [(c, 0, h, s, state) for c, h, s, state in trace["ss"]]
    events += [(c + 1, 1, h, s, 0) for c, h, s, _ in trace["dd"]]
    events += [(c, 2, h, 0, (mask >> h) & 1) for c, mask in trace["lr"] for h in heads]
    events.sort()
    state = {(h, s): 0 for h in heads for s in range(2)}
    taken = {(h, s): 0 for h in heads for s in range(2)}
    room = {h: 0 for h in heads}
    changes = []
    for i, (cycle, kind, h, s, value) in enumerate(events):
        if h not in tiles:
            continue
        if kind == 0:
            state[(h, s)] = value
            if value == SLOT_FILLING:
                taken[(h, s)] = 0
        elif kind == 1:
            taken[(h, s)] += 1
        else:
            room[h] = value
        if i + 1 < len(events) and events[i + 1][0] == cycle:
            continue
        waiting = all(room[h] and any(state[(h, s)] in (SLOT_WRITTEN, SLOT_TRANSFORMING)
                                      and taken[(h, s)] < tiles[h] for s in range(2))
                      for h in heads)
        if not changes or changes[-1][1] != waiting:
            changes.append((cycle, waiting))
    return Timeline(changes)


def angle_backlog(case, trace):
    """Cycles in which every enabled head is backlogged on the angle engine (interface
    specification, Engine ready): its cell queue shows an admitted item and its record staging
    has room. A cell is admitted when its slot is TRANSFORMING or GATHERING with the cell's tile
    fenced, a frame-end marker when its slot is GATHERING, and a stale item at once. A fence
    counts from the cycle after its report, in tile order, and a slot's epoch advances at every
    entry to ABORTING."""
    no_job_buckets(case)
    heads = [hs.head for hs in case.heads]
    rows = {hs.head: hs.cfg.tile_rows for hs in case.heads}
    events = [(c, 0, (h, s, v)) for c, h, s, v in trace["ss"]]
    events += [(c + 1, 1, (h, s, tile)) for c, h, s, tile in trace["df"]]
    events += [(c, 2, (h, valid, slot, epoch, rbin, end))
               for c, h, valid, slot, epoch, rbin, end in trace["fc"]]
    events += [(c, 3, (h, (mask >> h) & 1)) for c, mask in trace["or"] for h in heads]
    events.sort()
    state = {(h, s): SLOT_FREE for h in heads for s in range(2)}
    epoch = {(h, s): 0 for h in heads for s in range(2)}
    fenced = {(h, s): 0 for h in heads for s in range(2)}
    front = {h: None for h in heads}
    room = {h: 0 for h in heads}

    def admitted(h):
        if front[h] is None or not room[h]:
            return False
        slot, tag_epoch, rbin, end = front[h]
        now = state[(h, slot)]
        if tag_epoch != epoch[(h, slot)] or now == SLOT_FREE:
            return True
        if end:
            return now == SLOT_GATHERING
        return now in (SLOT_TRANSFORMING, SLOT_GATHERING) and rbin // rows[h] < fenced[(h, slot)]

    changes = []
    for i, (cycle, kind, value) in enumerate(events):
        h = value[0]
        if h not in rows:
            continue
        if kind == 0:
            _, s, new = value
            if new == SLOT_ABORTING and state[(h, s)] != SLOT_ABORTING:
                epoch[(h, s)] = (epoch[(h, s)] + 1) % 16
            if new == SLOT_FILLING:
                fenced[(h, s)] = 0
            state[(h, s)] = new
        elif kind == 1:
            _, s, tile = value
            if tile == fenced[(h, s)]:
                fenced[(h, s)] += 1
        elif kind == 2:
            _, valid, slot, tag_epoch, rbin, end = value
            front[h] = (slot, tag_epoch, rbin, end) if valid else None
        else:
            room[h] = value[1]
        if i + 1 < len(events) and events[i + 1][0] == cycle:
            continue
        waiting = all(admitted(h) for h in heads)
        if not changes or changes[-1][1] != waiting:
            changes.append((cycle, waiting))
    return Timeline(changes)


def pair_reports(label, dispatches, reports):
    """Match each hold report to its dispatch. Both engines report in the order they accepted
    the jobs, and a dispatch is accepted at once."""
    if len(dispatches) != len(reports):
        raise ValueError(f"{label}: {len(dispatches)} dispatches and {len(reports)} hold reports")
    for n, (d, r) in enumerate(zip(dispatches, reports)):
        if d[1] != r[1]:
            raise ValueError(f"{label}: dispatch {n} of head {d[1]} at cycle {d[0]} reported for "
                             f"head {r[1]} at cycle {r[0]}")
    return list(zip(dispatches, reports))


def split_rounds(pairs):
    """Dispatch and report pairs split into rounds. The round visits the heads in order 0 to 3,
    so a dispatch of a lower head than the one before starts a round."""
    rounds = []
    for d, r in pairs:
        if not rounds or d[1] < rounds[-1][-1][0][1]:
            rounds.append([])
        rounds[-1].append((d, r))
    return rounds


def round_shares(case, label, engine, pairs, backlog, floor, required=True):
    """Engine time per head over whole rounds in which every head was backlogged. The round
    visits the heads in order 0 to 3, so a dispatch of a lower head than the one before starts
    a round, and the dispatches before the first such one belong to no whole round. A round
    counts when every head had work waiting from its first dispatch up to the first dispatch of
    the next round, so that no turn in it ended for want of work."""
    rounds = split_rounds(pairs)
    measured = {hs.head: 0 for hs in case.heads}
    counted = 0
    for i in range(1, len(rounds) - 1):
        first = rounds[i][0][0][0]
        last = rounds[i + 1][0][0][0]
        if not backlog.always(first, last):
            continue
        counted += 1
        for d, r in rounds[i]:
            measured[d[1]] += engine_time(engine, r[-1])
    case.log(f"  {label}: {counted} of {len(rounds)} rounds with every head backlogged throughout, "
             f"engine time {', '.join(f'head {h} {v}' for h, v in measured.items())}")
    if counted == 0:
        case.log(f"  {label}: no whole round with every head backlogged, so no share is measured"
                 + ("" if required else " (not required of this scene)"))
        return int(required), {}
    return share_errors(case, label, engine, measured, floor)


def gated_sum(case, engine, pairs, backlog):
    """Engine times per head of the whole rounds in which every head was backlogged, as the
    backlog-gated counters take them (interface specification, Engine-time counters), as a
    range: the low sum takes a round when the backlog held over it widened by GATE_MARGIN
    cycles at both ends, the high sum when it held over it narrowed by as much. A round runs
    from its first decision, the cycle before its first dispatch, to the next round's first
    decision. The jobs before the first round and the last round are never added."""
    rounds = split_rounds(pairs)
    low = {hs.head: 0 for hs in case.heads}
    high = dict(low)
    for i in range(1, len(rounds) - 1):
        first = rounds[i][0][0][0] - 1
        last = rounds[i + 1][0][0][0] - 1
        sure = backlog.always(first - GATE_MARGIN, last + GATE_MARGIN)
        maybe = first + GATE_MARGIN > last - GATE_MARGIN \
            or backlog.always(first + GATE_MARGIN, last - GATE_MARGIN)
        for d, r in rounds[i]:
            if sure:
                low[r[1]] += engine_time(engine, r[-1])
            if maybe:
                high[r[1]] += engine_time(engine, r[-1])
    return low, high


def check_holds(case, doppler, angle):
    """Every hold report against the specification's hold time of its job."""
    errors = 0
    heads = {hs.head: hs for hs in case.heads}
    for d, r in doppler:
        cfg = heads[r[1]].cfg
        # a whole tile holds the engine for F, or F + 1 when the extraction ends last
        feed = tile_cost(cfg)
        most = max(feed + 1, doppler_hold(cfg))
        if not feed <= r[-1] <= most:
            case.log(f"  head {r[1]}: Doppler tile {d[3]} reported {r[-1]} cycles at cycle {r[0]}, "
                     f"expected {feed} to {most}")
            errors += 1
    for _, r in angle:
        cfg = heads[r[1]].cfg
        want = angle_hold(cfg) if r[3] else 1
        if r[-1] != want:
            case.log(f"  head {r[1]}: angle item reported {r[-1]} cycles at cycle {r[0]} "
                     f"({'cell' if r[3] else 'marker or empty'}), expected {want}")
            errors += 1
    return errors


def engine_trace(case):
    """Both engines' dispatches paired with their hold reports, and each engine's backlog."""
    trace = read_sched_trace(case)
    doppler = pair_reports("Doppler", trace["dd"], trace["dh"])
    angle = pair_reports("angle", trace["ap"], trace["ah"])
    return doppler, angle, doppler_backlog(case, trace), angle_backlog(case, trace)


def check_counters_with_trace(case, frames, doppler, angle, doppler_wait, angle_wait):
    """Every hold report against its job's hold time, and the engine-time counters against the
    hold reports that the trace shows."""
    values = counters(case)
    errors = check_holds(case, doppler, angle)
    tiles = {hs.head: frames * (hs.cfg.n // hs.cfg.tile_rows) for hs in case.heads}
    d_low, d_high = gated_sum(case, "doppler", doppler, doppler_wait)
    a_low, a_high = gated_sum(case, "angle", angle, angle_wait)
    for hs in case.heads:
        h = hs.head
        reported = sum(r[-1] for _, r in doppler if r[1] == h)
        count = sum(1 for _, r in doppler if r[1] == h)
        items = sum(engine_time("angle", r[-1]) for _, r in angle if r[1] == h)
        case.log(f"  head {h}: {count} Doppler tiles (expected {tiles[h]}) reporting {reported} cycles, "
                 f"DOPPLER_TIME {values[(h, 'DOPPLER_TIME')]}, DOPPLER_BACKLOG_TIME "
                 f"{values[(h, 'DOPPLER_BACKLOG_TIME')]} (trace {d_low[h]} to {d_high[h]}); angle "
                 f"items reporting {items} cycles, ANGLE_TIME {values[(h, 'ANGLE_TIME')]}, "
                 f"ANGLE_BACKLOG_TIME {values[(h, 'ANGLE_BACKLOG_TIME')]} (trace {a_low[h]} to "
                 f"{a_high[h]}); RANGE_TIME {values[(h, 'RANGE_TIME')]}")
        if count != tiles[h]:
            errors += 1
        if values[(h, "DOPPLER_TIME")] != reported or values[(h, "ANGLE_TIME")] != items:
            case.log(f"  head {h}: engine-time counters differ from the hold reports")
            errors += 1
        if not d_low[h] <= values[(h, "DOPPLER_BACKLOG_TIME")] <= d_high[h] \
                or not a_low[h] <= values[(h, "ANGLE_BACKLOG_TIME")] <= a_high[h]:
            case.log(f"  head {h}: backlog-gated counters outside the range the trace gives")
            errors += 1

    # shares as the counters give them, over whole backlogged rounds
    for name in ("DOPPLER_BACKLOG_TIME", "ANGLE_BACKLOG_TIME"):
        total = sum(values[(hs.head, name)] for hs in case.heads) or 1
        case.log(f"  {name} shares (counters): " + ", ".join(
            f"head {hs.head} {values[(hs.head, name)] / total:.4f}" for hs in case.heads))
    return errors


def turn_shares(case, label, engine, turns, ready, dispatches, last):
    """Counted cycles of each head's turns over the whole rounds from the engine's first dispatch
    to its last hold report. A turn's cycles are counted from its first cycle with the signal
    that starts its count high to its end: the Doppler engine's ready, or the angle round
    robin's count_ready (interface specification, Turns). The round visits the heads in order,
    so a turn of the lowest member starts a round."""
    if not turns or not dispatches:
        case.log(f"  {label}: no turn or no dispatch in the trace")
        return 1, {}
    first = dispatches[0][0]
    lowest = min(hs.head for hs in case.heads)
    # a ready change is taken before a turn change of the same cycle, which sees the new value
    events = [(c, 1, h) for c, h in turns] + [(c, 0, v) for c, v in ready]
    events.sort()
    counted = {hs.head: 0 for hs in case.heads}
    in_round = dict(counted)
    rounds = 0
    turn, engine_ready, started, since = None, 0, False, 0
    for cycle, kind, value in events + [(last, 3, 0)]:
        if cycle > last:
            cycle, kind = last, 3

        # count the cycles since the last event into the running turn
        if turn in in_round and started:
            in_round[turn] += cycle - since
        since = cycle
        if kind == 3:
            break
        if kind == 1:
            if value == lowest and value != turn and cycle >= first:
                # keep a round only when it started after the first dispatch
                if rounds:
                    for h in counted:
                        counted[h] += in_round[h]
                rounds += 1
                in_round = {h: 0 for h in counted}
            turn = value
            started = bool(engine_ready)
        else:
            engine_ready = value
            started = started or bool(engine_ready)
    whole = rounds - 1
    case.log(f"  {label}: {whole} whole rounds from cycle {first} to {last}, counted turn cycles "
             f"{', '.join(f'head {h} {v}' for h, v in counted.items())}")
    if whole < 1:
        case.log(f"  {label}: no whole round of turns")
        return 1, {}
    # a whole round of full turns is the least that shows every head's share
    base = DOPPLER_BASE if engine == "doppler" else ANGLE_BASE
    weights = sum(weight_of(hs, engine) for hs in case.heads)
    return share_errors(case, label, engine, counted, weights * base)


def check_shares(case, frames):
    """Each head's share of turn time on both engines over the rounds of the ten frames, and its
    share of engine time over the rounds in which every head was backlogged, against the
    weights. The Doppler engine must have backlogged rounds; the angle engine is measured when
    the scene has any. The engine-time counters are checked against the hold reports."""
    trace = read_sched_trace(case)
    doppler, angle, doppler_wait, angle_wait = engine_trace(case)
    errors = check_counters_with_trace(case, frames, doppler, angle, doppler_wait, angle_wait)
    doppler_weights = sum(weight_of(hs, "doppler") for hs in case.heads)
    angle_weights = sum(weight_of(hs, "angle") for hs in case.heads)

    # turn time, which the scheduler reserves whether a head works or not
    e, _ = turn_shares(case, "Doppler turn share", "doppler", trace["dt"], trace["dr"],
                       trace["dd"], trace["dh"][-1][0] if trace["dh"] else 0)
    errors += e
    e, _ = turn_shares(case, "angle turn share", "angle", trace["at"], trace["ar"],
                       [(c, h) for c, h in trace["ap"]], trace["ah"][-1][0] if trace["ah"] else 0)
    errors += e

    # engine time used while every head was backlogged
    e, _ = round_shares(case, "Doppler share", "doppler", doppler, doppler_wait,
                        4 * doppler_weights * DOPPLER_BASE)
    errors += e
    e, _ = round_shares(case, "angle share", "angle", angle, angle_wait,
                        4 * angle_weights * ANGLE_BASE, required=False)
    errors += e
    return errors


def check_angle_shares(case, frames):
    """Angle shares over the rounds in which every head was backlogged with an admitted item,
    against the angle weights. The counters of both engines are checked against the hold reports as in use case 2."""
    doppler, angle, doppler_wait, angle_wait = engine_trace(case)
    errors = check_counters_with_trace(case, frames, doppler, angle, doppler_wait, angle_wait)
    weights = sum(weight_of(hs, "angle") for hs in case.heads)
    e, _ = round_shares(case, "angle share", "angle", angle, angle_wait, 4 * weights * ANGLE_BASE)
    return errors + e


# use case 2


def flow_uc2(case):
    """Four heads of different sizes and weights, first with aligned frame starts, then staggered."""
    s = start_all(case)
    aligned = case.spec["aligned_frames"]
    staggered = case.spec["staggered_frames"]
    offset = case.spec["stagger_cycles"]
    frames = aligned + staggered
    for hs in case.heads:
        on(case, s, hs).ring(f"ring_h{hs.head}_all.txt", frames)

    s.add(f"print {aligned} frames with aligned frame starts")
    for hs in case.heads:
        on(case, s, hs).stream("a", aligned, hs.cfg)
    s.add(*[f"stream_wait {hs.head}" for hs in case.heads])
    s.add(f"print {staggered} frames with frame starts {offset} cycles apart")
    for i, hs in enumerate(case.heads):
        if i:
            s.add(f"wait {offset}")
        on(case, s, hs).stream("s", staggered, hs.cfg)
    s.add(*[f"stream_wait {hs.head}" for hs in case.heads])
    s.add(*[f"ring_wait {hs.head}" for hs in case.heads])
    s.add("print engine-time counters")
    probe_engine_time(case, s)
    for hs in case.heads:
        on(case, s, hs).expect("STATUS", 0, STATUS_DROPPED | STATUS_FATAL | STATUS_DRAIN_DONE)

    case.plan = []
    for hs in case.heads:
        ring = f"ring_h{hs.head}_all.txt"
        case.plan.append(Batch(hs.head, "a", aligned, hs.cfg, ring, 0))
        case.plan.append(Batch(hs.head, "s", staggered, hs.cfg, ring, aligned))
    case.frames_started = {hs.head: frames for hs in case.heads}
    case.frames_done = dict(case.frames_started)
    case.drops_expected = {}
    case.plan_checks.append(lambda: check_latency_limit(case, frames))
    case.plan_checks.append(lambda: check_shares(case, frames))
    return s.ops


# angle shares under backlog


def flow_angle_shares(case):
    """Four heads whose cells queue faster than the angle engine takes them, one frame each
    with aligned starts."""
    s = start_all(case)
    frames = case.spec["frames"]
    for hs in case.heads:
        on(case, s, hs).ring(f"ring_h{hs.head}_all.txt", frames)
    s.add(f"print {frames} frames per head with aligned frame starts")
    for hs in case.heads:
        on(case, s, hs).stream("a", frames, hs.cfg)
    s.add(*[f"stream_wait {hs.head}" for hs in case.heads])
    s.add(*[f"ring_wait {hs.head}" for hs in case.heads])
    s.add("print engine-time counters")
    probe_engine_time(case, s)
    for hs in case.heads:
        on(case, s, hs).expect("STATUS", 0, STATUS_DROPPED | STATUS_FATAL | STATUS_DRAIN_DONE)

    case.plan = [Batch(hs.head, "a", frames, hs.cfg, f"ring_h{hs.head}_all.txt", 0)
                 for hs in case.heads]
    case.frames_started = {hs.head: frames for hs in case.heads}
    case.frames_done = dict(case.frames_started)
    case.drops_expected = {}
    case.plan_checks.append(lambda: check_angle_shares(case, frames))
    return s.ops


# peak input rate


def flow_peak(case):
    """Every head at 16 RX and 40 Msps, frames back to back with gaps that let the Doppler
    engine keep up, so write-back and gathers run during the next frame's chirps."""
    s = start_all(case)
    frames = case.spec["frames"]
    for hs in case.heads:
        on(case, s, hs).ring(f"ring_h{hs.head}_all.txt", frames)
    s.add(f"print {frames} frames per head at the peak input rate")
    for hs in case.heads:
        on(case, s, hs).stream("a", frames, hs.cfg)
    s.add(*[f"stream_wait {hs.head}" for hs in case.heads])

    # read the drop counters before waiting for the rings, so a lost frame is seen by cause
    s.add(f"wait {case.spec.get('settle_cycles', 200000)}", "print drop counters and slots")
    for hs in case.heads:
        t = on(case, s, hs)
        for cause in range(7):
            t.add(f"apb_probe h{hs.head}_drop{cause} {t.addr('DROP_COUNT', cause):x}")
        t.probe(f"h{hs.head}_state", "STATE")
    s.add(*[f"ring_wait {hs.head}" for hs in case.heads])
    for hs in case.heads:
        on(case, s, hs).expect("STATUS", 0, STATUS_DROPPED | STATUS_FATAL | STATUS_DRAIN_DONE)

    case.plan = [Batch(hs.head, "a", frames, hs.cfg, f"ring_h{hs.head}_all.txt", 0)
                 for hs in case.heads]
    case.frames_started = {hs.head: frames for hs in case.heads}
    case.frames_done = dict(case.frames_started)
    case.drops_expected = {}
    case.plan_checks.append(lambda: check_write_share(case))
    case.plan_checks.append(lambda: check_ingest_fill(case))
    return s.ops


INGEST_FILL_LINE = re.compile(r"Ingest head (\d+): highest fill (\d+) of (\d+) beats")
WRITE_WAIT_LINE = re.compile(r"Write arbiter: longest wait of a Doppler engine write (\d+) cycles "
                             r"and of a point output write (\d+) cycles")


def check_ingest_fill(case):
    """The input margin at peak rate: every head's ingest buffer stays below its size, and the
    other clients' longest write wait stays within the specification's bound."""
    errors = 0
    sim_log = case.out / "sim.log"
    text = sim_log.read_text() if sim_log.exists() else ""
    fills = {int(h): (int(fill), int(size)) for h, fill, size in INGEST_FILL_LINE.findall(text)}
    for hs in case.heads:
        if hs.head not in fills:
            case.log(f"  ingest fill: no count for head {hs.head}")
            errors += 1
            continue
        fill, size = fills[hs.head]
        case.log(f"  ingest fill: head {hs.head} highest {fill} of {size} beats, margin {size - fill} "
                 f"beats ({100.0 * (size - fill) / size:.1f} %)")
        if fill >= size:
            errors += 1
    found = WRITE_WAIT_LINE.search(text)
    limit = case.spec.get("write_wait_max")
    if found is None or limit is None:
        case.log("  write wait: no count from the fabric's share checker or no bound in the case")
        return errors + 1
    doppler, output = (int(v) for v in found.groups())
    case.log(f"  write wait: longest {doppler} cycles (Doppler engine) and {output} cycles (point "
             f"output) while grantable, bound {limit}")
    if max(doppler, output) > limit:
        errors += 1
    return errors


WRITE_SHARE_LINE = re.compile(r"Write arbiter: (\d+) cube writer beats and (\d+) other beats granted "
                              r"in (\d+) cycles with the cube writer waiting")


def check_write_share(case):
    """The cube writer's share of the write beats granted while its request waits at the write
    arbiter, as the fabric's share checker counts it, against the requirement's 80 %. The case
    names how many beats of other clients must have competed."""
    errors = 0
    minimum = case.spec.get("write_share_min", 0)
    sim_log = case.out / "sim.log"
    found = WRITE_SHARE_LINE.search(sim_log.read_text()) if sim_log.exists() else None
    if found is None:
        case.log("  write share: no count from the fabric's share checker")
        return 1
    cube, other, waiting = (int(v) for v in found.groups())
    share = cube / (cube + other) if cube + other else 1.0
    case.log(f"  write share: {cube} cube writer beats and {other} other beats granted in {waiting} "
             f"cycles with the cube writer waiting, share {share:.4f} (at least "
             f"{WRITE_SHARE_MIN:.2f}, with at least {minimum} other beats)")
    if minimum == 0 or other < minimum:
        case.log("  write share: too few other beats competed to measure the share")
        errors += 1
    if share < WRITE_SHARE_MIN:
        errors += 1

    # for information, the share of W beats at the port in busy windows
    events = read_trace(case)
    if events is None:
        return errors
    owners = []
    w_cycles = []
    for kind, cycle, ident, value in events:
        if kind == "aw":
            owners.extend([ident >> 2] * (value + 1))
        elif kind == "w":
            w_cycles.append(cycle)
    if len(owners) != len(w_cycles):
        case.log(f"  write share: {len(w_cycles)} W beats against {len(owners)} beats of AW bursts")
        return errors + 1
    window = 1024
    busy = {}
    for cycle, client in zip(w_cycles, owners):
        counts = busy.setdefault(cycle // window, [0, 0])
        counts[0 if client == CLIENT_CUBE else 1] += 1
    full = [c for c in busy.values() if c[0] + c[1] >= 0.9 * window and c[1] > 0]
    cube_w = sum(c[0] for c in full)
    total_w = sum(c[0] + c[1] for c in full)
    all_cube = sum(1 for c in owners if c == CLIENT_CUBE)
    case.log(f"  W beats: {all_cube} of the cube writer, {len(owners) - all_cube} of other clients")
    if total_w:
        case.log(f"  cube writer's share of W beats in {len(full)} windows of {window} cycles with "
                 f"the W channel at least 90 % busy and other clients writing: "
                 f"{cube_w / total_w:.3f}")
    return errors


# use case 3 with four heads, against a baseline run


FATAL_KINDS = ("slverr_cube", "decerr_cube", "decerr_ring", "firewall")

# memory faults that leave one head's responses later than RESP_LIMIT, each a fatal error of the
# head with its own cause (interface specification, Response limit)
LATE_KINDS = ("slow_writeback", "late_doppler_read", "late_angle_read", "late_cube_write")
# a memory fault that leaves one head's responses slow but each within RESP_LIMIT: no error of
# the head, which must finish its own frames correctly while the others run as in the baseline
SLOW_KINDS = ("slow_within_limit",)
STATUS_LATE = 1 << 15
STATUS_ECC = 1 << 14


def flow_isolation4(case):
    """One head faulted while three others run. The baseline run is the same scene with the same
    head enabled and running its normal frames."""
    fault = case.spec["fault"]
    faulty = next(hs for hs in case.heads if hs.head == case.spec["faulty_head"])
    good = [hs for hs in case.heads if hs is not faulty]
    faulted = case.run == "fault"
    good_frames = case.spec["good_frames"]
    faulty_frames = case.spec.get("faulty_frames", 1)
    s = start_all(case)
    t = on(case, s, faulty)

    for hs in good:
        on(case, s, hs).ring(f"ring_h{hs.head}_all.txt", good_frames)
    case.plan = [Batch(hs.head, "g", good_frames, hs.cfg, f"ring_h{hs.head}_all.txt", 0)
                 for hs in good]
    case.frames_started = {hs.head: good_frames for hs in case.heads}
    case.frames_done = {hs.head: good_frames for hs in case.heads}
    case.drops_expected = {}

    if faulted and fault in ("slverr_cube", "decerr_cube"):
        resp = RESP_SLVERR if fault == "slverr_cube" else RESP_DECERR
        low = faulty.cube_base[0] + case.spec.get("error_offset", 0)
        s.add(f"mem_error {low:x} {low + 4095:x} {resp}")
    if faulted and fault == "decerr_ring":
        ring_bytes = 16 << faulty.ring_log2
        s.add(f"mem_error {faulty.ring_base:x} {faulty.ring_base + ring_bytes - 1:x} {RESP_DECERR}")
    if faulted and fault == "flood":
        # the flood's dropped frames leave unread range data that later frames write again
        s.add(f"cube_ignore {faulty.cube_base[0]:x} {faulty.cube_base[1] + faulty.cube_span:x}")

    s.add("print streaming the other heads")
    for hs in good:
        on(case, s, hs).stream("g", good_frames, hs.cfg)

    if fault in ("markers", "stall"):
        # the baseline sends the same frames one at a time, without their faults
        faulty_stream_faults(case, s, t, faulty, strip=not faulted)
    elif fault == "halted_disable":
        # both runs halt the head, and only the faulted run writes its enable bit to 0
        t.add(f"print head {faulty.head} frames into a firewall fault")
        t.stream("f", faulty_frames, faulty.cfg)
        t.poll_head_state(HEAD_HALTED, 200000)
        if faulted:
            mask = sum(1 << hs.head for hs in case.heads) & ~(1 << faulty.head)
            t.add(f"print writing HEAD_ENABLE {mask:#x} while head {faulty.head} is HALTED")
            t.enable(mask)
            t.add("wait 2000")
            t.expect_sup("HEAD_STATE", HEAD_HALTED << (2 * faulty.head), 3 << (2 * faulty.head))
            t.add(f"apb_probe disable_written {t.sup('HEAD_ENABLE'):x}")
    elif fault == "soft_reset_idle":
        soft_resets(case, s, t, faulty, faulted)
    elif fault == "disable_idle":
        disable_idle(case, t, faulty, faulted)
    elif fault == "held_admission":
        held_admission(case, t, faulty, faulted, faulty_frames)
    elif not faulted or fault in SLOW_KINDS:
        # baseline: the same head runs its normal frames, as it does on the slow memory
        t.add(f"print head {faulty.head} running its normal frames"
              + (" on its slow memory" if faulted else ""))
        t.ring(f"ring_h{faulty.head}_all.txt", faulty_frames)
        t.stream("f", faulty_frames, faulty.cfg)
        case.plan.append(Batch(faulty.head, "f", faulty_frames, faulty.cfg,
                               f"ring_h{faulty.head}_all.txt", 0))
        case.frames_started[faulty.head] = faulty_frames
        case.frames_done[faulty.head] = faulty_frames
    elif fault in FATAL_KINDS:
        t.add(f"print head {faulty.head} frames into a {fault.replace('_', ' on the ')} fault")
        t.stream("f", faulty_frames, faulty.cfg)
        t.poll_head_state(HEAD_HALTED, 200000)
    elif fault in LATE_KINDS:
        # the drain lasts until the late responses have arrived
        t.add(f"print head {faulty.head} frames with its {fault.replace('_', ' ')} memory")
        t.stream("f", faulty_frames, faulty.cfg)
        t.poll_head_state(HEAD_HALTED, 200000)
    elif fault == "flood":
        flood = case.spec.get("flood", {"rate_msps": 0, "gap_percent": 0, "frame_gap": 0})
        t.add(f"print head {faulty.head} flooding at one beat per cycle, its ring never read")
        scene = case.out / f"scene_h{faulty.head}_flood.txt"
        scene.write_text(faulty.scene_text(case.spec.get("flood_frames", 60), faulty.cfg,
                                           stream=flood))
        t.add(f"stream {faulty.head} {scene} {case.out / f'beats_h{faulty.head}_flood.txt'}")
    elif fault in ("bucket", "overrun", "late_admission"):
        t.add(f"print head {faulty.head} frames with its {fault.replace('_', ' ')} settings")
        t.ring(f"ring_h{faulty.head}_all.txt", faulty_frames if fault != "bucket" else 0)
        t.stream("f", faulty_frames, faulty.cfg)
        if fault != "bucket":
            case.plan.append(Batch(faulty.head, "f", faulty_frames, faulty.cfg,
                                   f"ring_h{faulty.head}_all.txt", 0))
            case.frames_started[faulty.head] = faulty_frames
            case.frames_done[faulty.head] = faulty_frames
    else:
        raise ValueError(f"unknown fault {fault}")

    s.add(*[f"stream_wait {hs.head}" for hs in good])
    s.add(*[f"ring_wait {hs.head}" for hs in good])
    if fault in ("markers", "stall", "soft_reset_idle", "disable_idle"):
        pass
    elif fault == "halted_disable":
        t.add(f"stream_wait {faulty.head}")
    elif not faulted or fault in ("overrun", "late_admission", "held_admission") + SLOW_KINDS:
        t.add(f"stream_wait {faulty.head}", f"ring_wait {faulty.head}")
    elif fault == "flood":
        t.add(f"stream_abort {faulty.head}")
    else:
        t.add(f"stream_wait {faulty.head}")

    s.add("print checking that the other heads saw nothing of it")
    for hs in good:
        expect_good_head_clean(on(case, s, hs), hs)
        s.add(f"irq_expect {hs.head} 0")
    if faulted or fault == "halted_disable":
        faulty_reported(case, s, t, faulty, fault, faulty_frames)
    return s.ops


def soft_resets(case, s, t, faulty, faulted):
    """The faulted head is soft-reset in mid-frame, each time after a different wait, and
    started again between resets. It ends in IDLE. The baseline runs the same number of frames
    without the resets."""
    h = faulty.head
    waits = case.spec["reset_waits"]
    if not faulted:
        t.add(f"print head {h} running its normal frames")
        t.ring(f"ring_h{h}_all.txt", len(waits))
        t.stream("f", len(waits), faulty.cfg)
        t.add(f"stream_wait {h}", f"ring_wait {h}")
        case.plan.append(Batch(h, "f", len(waits), faulty.cfg, f"ring_h{h}_all.txt", 0))
        case.frames_started[h] = len(waits)
        case.frames_done[h] = len(waits)
        return
    everyone = sum(1 << hs.head for hs in case.heads)
    for i, wait in enumerate(waits):
        if i:
            t.add(f"print starting head {h} again", f"axi_quiet {h} 0")
            t.enable(everyone)
            t.poll_head_state(HEAD_RUN, 20000)
        t.add(f"print head {h} frame {i}, soft reset {wait} cycles after its frame start")
        t.stream(f"r{i}", 1, faulty.cfg)
        t.poll("FRAMES_STARTED", i + 1, 0xFFFFFFFF, 100000)
        t.add(f"wait {wait}")
        t.write("CONTROL", 1)

        # drained to IDLE, then nothing of the head may move until it is started again
        t.poll_head_state(HEAD_IDLE, 200000)
        t.add(f"axi_quiet {h} 1")
        t.expect("STATUS", STATUS_DRAIN_DONE, STATUS_DRAIN_DONE | STATUS_FATAL)
        t.write("STATUS", STATUS_DRAIN_DONE)
        t.add(f"stream_wait {h}", "wait 500")
        t.add(f"cube_forget {faulty.cube_base[0]:x} {faulty.cube_base[1] + faulty.cube_span:x}")
    case.unchecked_heads = {h}


def disable_idle(case, t, faulty, faulted):
    """The faulted head runs one frame and is soft-reset into IDLE, where it stays a member. At
    the case's cycle the faulted run writes 0 to its HEAD_ENABLE bit, which takes it out of both
    rounds and cuts a turn of it that is running. The baseline makes the same APB reads and
    leaves the bit alone."""
    h = faulty.head
    t.add(f"print head {h} running one frame")
    t.ring(f"ring_h{h}_all.txt", 1)
    t.stream("f", 1, faulty.cfg)
    t.add(f"stream_wait {h}", f"ring_wait {h}")
    case.plan.append(Batch(h, "f", 1, faulty.cfg, f"ring_h{h}_all.txt", 0))

    # soft reset into IDLE
    t.add(f"print soft reset of head {h} into IDLE")
    t.write("CONTROL", 1)
    t.poll_head_state(HEAD_IDLE, 200000)
    t.expect("STATUS", STATUS_DRAIN_DONE, STATUS_DRAIN_DONE | STATUS_FATAL)
    t.write("STATUS", STATUS_DRAIN_DONE)

    # clear the enable bit at a cycle inside one of the head's turns
    cycle = case.spec["disable_cycle"]
    t.add(f"wait_until {cycle}", f"apb_probe before_disable {t.sup('HEAD_ENABLE'):x}")
    if faulted:
        mask = sum(1 << hs.head for hs in case.heads) & ~(1 << h)
        t.add(f"print writing HEAD_ENABLE {mask:#x} while head {h} is IDLE")
        t.enable(mask)
    t.add(f"apb_probe disable_written {t.sup('HEAD_ENABLE'):x}")

    # wait a whole Doppler round of every head, so that both rounds come back to the head
    round_cycles = sum(weight_of(hs, "doppler") * DOPPLER_BASE for hs in case.heads)
    t.add(f"wait {round_cycles}")
    case.unchecked_heads = {h}


# Cycles from the script's wait_until before the job bucket write to the dispatch decision of
# the tile it releases, with the APB bus held by the script so that no ring poll delays the write.
# The phase of pclk against clk makes it 37 to 40 cycles, so the tile lands up to four cycles
# before the case's offset and never after it.
RELEASE_LATENCY = 41


def release_cycle(case, faulty, faulted):
    """Cycle of the job bucket write that admits the held head's first tile. The baseline writes
    it at the case's cycle, inside another head's turn, so the tile is dispatched in the first
    counted cycle of the head's next turn. The faulted run writes it the case's number of counted
    cycles into that same turn, found in the baseline's turn trace: the two runs are the same up
    to that turn, because the tile is not admitted in either."""
    if not faulted:
        return case.spec["release_cycle"]
    baseline = SimpleNamespace(out=case.build / case.name / "baseline")
    turn, grant = first_grant_turn(read_turns(baseline), faulty.head)
    if turn is None:
        raise ValueError(f"no dispatch of head {faulty.head} in a turn of the baseline's trace")
    return counting_start(turn) + case.spec["admission_offset"] - RELEASE_LATENCY


def held_admission(case, t, faulty, faulted, frames):
    """The faulted head's job bucket holds its jobs from its first frame start, after the check
    of its commit, until before the frame is written: it is enabled with a rate of zero while its
    depth is zero. Raising the depth leaves the level at zero, and one write of the highest rate
    then covers a tile within about 24 cycles, so the head's first tile is admitted only from
    that write on. Both runs hold it, and only the cycle of the write differs. The bucket then
    keeps the highest rate and the greatest depth, which hold nothing back."""
    h = faulty.head
    depth = case.regs.sup("JOB_DEPTH", h)
    bucket = case.regs.sup("JOB_BUCKET", h)
    t.ring(f"ring_h{h}_all.txt", frames)
    t.stream("f", frames, faulty.cfg)
    t.poll("FRAMES_STARTED", 1, 0xFFFFFFFF, 100000)
    t.add(f"print head {h} job bucket held at zero", f"apb_w {bucket:x} 80000000")

    # hold the bus from before the write, so that no ring poll delays it
    cycle = release_cycle(case, faulty, faulted)
    t.add(f"wait_until {cycle - 2000}", "apb_lock", f"apb_w {depth:x} ffffff",
          f"wait_until {cycle}", f"print releasing head {h}'s job bucket",
          f"apb_w {bucket:x} 8000ffff", "apb_unlock")
    case.plan.append(Batch(h, "f", frames, faulty.cfg, f"ring_h{h}_all.txt", 0))
    case.frames_started[h] = frames
    case.frames_done[h] = frames


def faulty_stream_faults(case, s, t, faulty, strip):
    """Frames of the faulted head one at a time, with their stream faults unless stripped."""
    sequence = case.spec["faulty_sequence"]
    if strip:
        sequence = [{} for _ in sequence]
    kept = [i for i, item in enumerate(sequence) if not item.get("fault")
            or not item.get("dropped", True)]
    t.ring(f"ring_h{faulty.head}_all.txt", 0)
    drops = {}
    for i, item in enumerate(sequence):
        name = f"f{i}"
        fault = item.get("fault")
        scene = case.out / f"scene_h{faulty.head}_{name}.txt"
        if fault:
            kind, cause = FAULTS[fault]
            t.add(f"print head {faulty.head} frame {i}: {fault} at beat {item['beat']}")
            scene.write_text(faulty.scene_text(1, faulty.cfg,
                                               fault=(0, kind, item["beat"], item.get("value", 0))))
        else:
            t.add(f"print head {faulty.head} frame {i}: good")
            scene.write_text(faulty.scene_text(1, faulty.cfg))
        t.add(f"stream {faulty.head} {scene} {case.out / f'beats_h{faulty.head}_{name}.txt'}",
              f"stream_wait {faulty.head}")
        if i in kept:
            case.plan.append(Batch(faulty.head, name, 1, faulty.cfg,
                                   f"ring_h{faulty.head}_all.txt", i))
            t.add(f"ring_start {faulty.head} {kept.index(i) + 1}", f"ring_wait {faulty.head}")
            continue
        drops[cause] = drops.get(cause, 0) + 1
        t.poll("STATE", HEAD_RUN, 0x1FF, 40000)
        t.add(f"cube_forget {faulty.cube_base[0]:x} {faulty.cube_base[1] + faulty.cube_span:x}")
        t.add(f"apb_poll {t.addr('DROP_COUNT', cause):x} {drops[cause]:x} ffffffff 20000")
        for other in range(7):
            t.add(f"apb_r {t.addr('DROP_COUNT', other):x} {drops.get(other, 0):x} ffffffff")
        t.expect("STATUS", STATUS_DROPPED, STATUS_DROPPED | STATUS_FATAL)
        t.add(f"irq_expect {faulty.head} 1", "irq_safety_expect 0")
        t.write("STATUS", STATUS_DROPPED)
        t.add(f"irq_expect {faulty.head} 0")
    case.frames_started[faulty.head] = len(sequence)
    case.frames_done[faulty.head] = len(kept)
    case.drops_expected[faulty.head] = drops


def faulty_reported(case, s, t, faulty, fault, frames):
    """The faulted head's state, status, counters and interrupts as the specification gives them."""
    h = faulty.head
    if fault in FATAL_KINDS or fault in LATE_KINDS or fault == "halted_disable":
        # head-fatal: abort, drain, halt, reported in both status registers and both interrupts;
        # a late response has its own cause bit and no other
        late = STATUS_LATE if fault in LATE_KINDS else 0
        t.add("wait 200", f"axi_quiet {h} 1")
        t.expect_sup("HEAD_STATE", HEAD_HALTED << (2 * h), 3 << (2 * h))
        t.expect("STATE", HEAD_HALTED, 0xFF)
        t.expect_sup("SAFETY_STATUS", 1 << h, 0xFFF)
        t.expect("STATUS", STATUS_FATAL | STATUS_DRAIN_DONE | late,
                 STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_DRAIN_TIMEOUT | 1 | STATUS_LATE
                 | (STATUS_ECC if late else 0))
        t.expect("FRAMES_DONE", 0)
        t.add(f"irq_expect {h} 1", "irq_safety_expect 1")
        case.unchecked_heads = {h}
        # later frame starts find the head draining (cause 6) or halted (not counted)
        for cause in range(6):
            t.add(f"apb_r {t.addr('DROP_COUNT', cause):x} 0 ffffffff")
    elif fault == "flood":
        t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * h), 3 << (2 * h))
        t.expect_sup("SAFETY_STATUS", 0, safety_bits(h))
        t.expect("STATUS", 0, STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_DRAIN_TIMEOUT)
        for name in ("FRAMES_STARTED", "FRAMES_DONE", "RING_DROPS", "SUMMARY_DROPS"):
            t.probe(f"flood_{name.lower()}", name)
        for cause in range(7):
            t.add(f"apb_probe flood_drop{cause} {t.addr('DROP_COUNT', cause):x}")
        case.unchecked_heads = {h}
        case.plan_checks.append(lambda: check_flood_counts(case, h))
    elif fault == "bucket":
        # a starved job bucket only holds the head's own jobs back: no error of any kind
        t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * h), 3 << (2 * h))
        t.expect("STATUS", 0, STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_DRAIN_TIMEOUT)
        t.expect_sup("SAFETY_STATUS", 0, safety_bits(h))
        t.probe("bucket_frames_done", "FRAMES_DONE")
        t.probe("bucket_frames_started", "FRAMES_STARTED")
        t.add(f"apb_probe bucket_drop6 {t.addr('DROP_COUNT', 6):x}")
        # its later frames find no free slot, and nothing else is dropped
        for cause in range(6):
            t.add(f"apb_r {t.addr('DROP_COUNT', cause):x} 0 ffffffff")
        case.unchecked_heads = {h}
        case.plan_checks.append(lambda: check_starved(case, h, frames))
    elif fault in ("overrun", "late_admission", "held_admission"):
        t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * h), 3 << (2 * h))
        t.expect("STATUS", 0, STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_DROPPED)
    elif fault in ("soft_reset_idle", "disable_idle"):
        t.expect_sup("HEAD_STATE", HEAD_IDLE << (2 * h), 3 << (2 * h))
        t.expect_sup("SAFETY_STATUS", 0, safety_bits(h))
    elif fault in SLOW_KINDS:
        # slow responses within the limit are no fault: no late cause, no abort, every frame done
        t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * h), 3 << (2 * h))
        t.expect("STATUS", 0, STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_DRAIN_TIMEOUT
                 | STATUS_DROPPED | STATUS_LATE)
        t.expect_sup("SAFETY_STATUS", 0, safety_bits(h))
        t.expect("FRAMES_DONE", frames)
        t.add(f"irq_expect {h} 0")
    else:
        t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * h), 3 << (2 * h))
        t.expect("STATUS", 0, STATUS_FATAL | STATUS_DRAIN_DONE)
        t.expect_sup("SAFETY_STATUS", 0, safety_bits(h))


def check_flood_counts(case, head):
    """Every frame start of the flooding head is accepted or refused for want of a slot, and no
    frame completes, since its ring is never read."""
    probes = read_probes(case)["reg"]
    values = {k[len("flood_"):]: v for k, v in probes.items() if k.startswith("flood_")}
    path = case.out / f"beats_h{head}_flood.txt"
    if not path.exists() or "frames_started" not in values or "drop6" not in values:
        case.log("  flood: no beat log or counter probes of the flooding head")
        return 1
    starts = sum(int(line.split()[0], 16) & 1 for line in path.read_text().splitlines())
    case.log("  flooding head: " + ", ".join(f"{k} {v}" for k, v in values.items()))
    counted = values["frames_started"] + values["drop6"]
    case.log(f"  flooding head: {starts} frame starts sent, {values['frames_started']} accepted and "
             f"{values['drop6']} refused for want of a slot")
    return 0 if counted == starts and starts > 0 else 1


def check_starved(case, head, frames):
    """A starved job bucket must hold the head's frames back: fewer of them finish than sent,
    and every frame it sent is either accepted or counted as dropped for want of a slot."""
    probes = read_probes(case)["reg"]
    done = probes.get("bucket_frames_done")
    started = probes.get("bucket_frames_started")
    refused = probes.get("bucket_drop6")
    if done is None or started is None or refused is None:
        case.log("  bucket: no FRAMES_DONE, FRAMES_STARTED or DROP_COUNT[6] probe")
        return 1
    case.log(f"  starved head {head}: {done} of {frames} frames done, {started} accepted and "
             f"{refused} refused for want of a slot")
    errors = 0
    if done >= frames:
        case.log("  bucket: every frame of the starved head finished, so the bucket held nothing back")
        errors += 1
    if started + refused != frames or refused == 0:
        case.log("  bucket: the starved head's frames are not all accepted or reported as refused")
        errors += 1
    return errors


def id_response_times(case):
    """Every time of a transaction as the response limit counts it, from the later of its own
    request and the completion of the transaction of its ID before it to its last R beat or its
    B response, per direction and AXI ID, taken from the AXI trace. The trace sees a request
    when the port takes it, a few cycles after the fabric's grant, so these are a little short
    of the fabric's count."""
    events = read_trace(case)
    if events is None:
        return None
    open_since = {}
    last_done = {}
    times = {}
    for kind, cycle, ident, _ in events:
        if kind in ("aw", "ar"):
            direction = "write" if kind == "aw" else "read"
            open_since.setdefault((direction, ident), []).append(cycle)
        elif kind in ("b", "rl"):
            direction = "write" if kind == "b" else "read"
            queue = open_since.get((direction, ident))
            if not queue:
                raise ValueError(f"{kind} of ID {ident} at cycle {cycle} with nothing outstanding")
            start = max(queue.pop(0), last_done.get((direction, ident), 0))
            last_done[(direction, ident)] = cycle
            times.setdefault((direction, ident), []).append(cycle - start)
    return times


def response_times(case):
    """Longest time of a transaction of each client and direction as the response limit
    counts it."""
    times = id_response_times(case)
    if times is None:
        return None
    worst = {}
    for (direction, ident), cycles in times.items():
        name = (AXI_CLIENTS[ident >> 2], direction)
        worst[name] = max(worst.get(name, 0), max(cycles))
    return worst


# reset value of RESP_LIMIT (interface specification, Response limit)
RESP_LIMIT_RESET = 4096


def check_slow_within_limit(fault):
    """The faulted run's slow client of the faulty head must answer every transaction within
    RESP_LIMIT, or the case does not test a head that is slow within the limit. It must also be
    slow: its slowest response at least the added delay."""
    h = fault.spec["faulty_head"]
    limit = fault.spec.get("resp_limit", RESP_LIMIT_RESET)
    slow = []
    for key, extra in fault.spec.get("fault_mem", {}).items():
        match = re.fullmatch(r"(cube|doppler|angle|output)_(b|r)_extra_h(\d)", key)
        if match and int(match.group(3)) == h:
            slow.append((match.group(1), "write" if match.group(2) == "b" else "read", extra))
    if not slow:
        fault.log(f"  slow memory: the case slows no client of head {h}")
        return 1
    times = id_response_times(fault)
    if times is None:
        fault.log("  slow memory: no AXI trace of the faulted run")
        return 1
    errors = 0
    for client, direction, extra in slow:
        ident = (AXI_CLIENTS.index(client) << 2) | h
        cycles = times.get((direction, ident), [])
        if not cycles:
            fault.log(f"  slow memory: no {client} {direction} of head {h} in the trace")
            errors += 1
            continue
        fault.log(f"  head {h} {client} {direction}s: {len(cycles)} transactions, "
                  f"{min(cycles)} to {max(cycles)} cycles from the request or the completion "
                  f"before it (added delay {extra}, RESP_LIMIT {limit})")
        if max(cycles) >= limit or max(cycles) < extra:
            fault.log(f"  slow memory: head {h}'s {client} {direction}s are not slow within "
                      f"the limit")
            errors += 1
    return errors


def compare_with_baseline(base, fault):
    """The other heads' records bit-identical to the baseline and their latency per frame
    within the requirement's growth."""
    errors = 0
    faulty_head = base.spec["faulty_head"]
    frames = base.spec["good_frames"]
    good = [hs for hs in base.heads if hs.head != faulty_head]
    for hs in good:
        name = f"ring_h{hs.head}_all.txt"
        a = (base.out / name).read_text().split() if (base.out / name).exists() else None
        b = (fault.out / name).read_text().split() if (fault.out / name).exists() else None
        if a is None or b is None or a != b or not a:
            base.log(f"  head {hs.head}: ring entries differ from the baseline "
                     f"({len(a or [])} in the baseline, {len(b or [])} in the faulted run)")
            errors += 1
        else:
            base.log(f"  head {hs.head}: {len(a)} ring entries bit-identical to the baseline")
    lat_base = frame_latencies(base, good, frames)
    lat_fault = frame_latencies(fault, good, frames)
    if lat_base is None or lat_fault is None:
        return errors + 1
    worst = -100.0
    # a head that leaves the round moves the other heads' turns by the turn rules, so a case
    # that names that change prints their latency without comparing it
    compared = not base.spec.get("round_changes")
    for hs in good:
        h = hs.head
        growth = [100.0 * (f - b) / b for b, f in zip(lat_base[h], lat_fault[h])]
        worst = max(worst, max(growth))
        base.log(f"  head {h} latency per frame, baseline {lat_base[h]}, faulted run "
                 f"{lat_fault[h]} cycles, growth {', '.join(f'{g:+.1f} %' for g in growth)}")
        if compared and max(growth) > GROWTH_LIMIT:
            errors += 1
    if not compared:
        base.log(f"  worst latency growth of the other heads: {worst:+.1f} %, not compared, "
                 f"because head {faulty_head} leaves the round")
        return errors + run_turn_checks(base, fault)
    base.log(f"  worst latency growth of the other heads: {worst:+.1f} % "
             f"(limit +{GROWTH_LIMIT:.0f} %)")
    if base.spec.get("fault") in SLOW_KINDS:
        errors += check_slow_within_limit(fault)
        slow_head = [hs for hs in base.heads if hs.head == faulty_head]
        slow_frames = base.spec.get("faulty_frames", 1)
        lat_slow = frame_latencies(fault, slow_head, slow_frames)
        lat_slow_base = frame_latencies(base, slow_head, slow_frames)
        if lat_slow is None or lat_slow_base is None:
            errors += 1
        else:
            base.log(f"  head {faulty_head} latency per frame on its slow memory "
                     f"{lat_slow[faulty_head]} cycles, baseline {lat_slow_base[faulty_head]}, "
                     f"not compared")
    errors += check_response_margin(base)
    if base.spec.get("sched_trace"):
        errors += check_engine_wait(base, fault)
    return errors + run_turn_checks(base, fault)


def check_engine_wait(base, fault):
    """How much later each job of the other heads leaves the Doppler and angle engines in the
    faulted run than in the baseline, from the hold reports of the scheduler trace. The jobs of
    one head are matched in order. Where the specification bounds the wait that a late head's
    job inside an engine puts on the other heads, as RESP_LIMIT plus a number of cycles that the
    case names per engine, the latest job must stay within it. An engine without a bound is
    printed only."""
    faulty_head = base.spec["faulty_head"]
    bounds = base.spec.get("engine_wait", {})
    limit = base.spec.get("resp_limit")
    errors = 0
    traces = {}
    for run in (base, fault):
        trace = read_sched_trace(run)
        traces[run.run] = {"doppler": trace["dh"], "angle": trace["ah"]}
    for engine in ("doppler", "angle"):
        worst = None
        for hs in base.heads:
            if hs.head == faulty_head:
                continue
            a = [r[0] for r in traces["baseline"][engine] if r[1] == hs.head]
            b = [r[0] for r in traces["fault"][engine] if r[1] == hs.head]
            if len(a) != len(b):
                base.log(f"  {engine} engine: head {hs.head} reports {len(a)} jobs in the "
                         f"baseline and {len(b)} in the faulted run")
                errors += 1
            for n, (x, y) in enumerate(zip(a, b)):
                if worst is None or y - x > worst[0]:
                    worst = (y - x, hs.head, n, x, y)
        if worst is None:
            base.log(f"  {engine} engine: no job of the other heads to compare")
            errors += 1
            continue
        delay, head, n, x, y = worst
        if engine in bounds and limit is not None:
            bound = limit + bounds[engine]
            verdict = "within" if delay <= bound else "PAST"
            base.log(f"  {engine} engine: the other heads' jobs leave at most {delay} cycles later "
                     f"than in the baseline (head {head} job {n}, cycle {x} against {y}), "
                     f"{verdict} the bound RESP_LIMIT + {bounds[engine]} = {bound}")
            errors += delay > bound
        else:
            base.log(f"  {engine} engine: the other heads' jobs leave at most {delay} cycles later "
                     f"than in the baseline (head {head} job {n}, cycle {x} against {y}), no bound "
                     f"stated, printed only")
    return errors


def check_response_margin(base):
    """The baseline of a case that sets RESP_LIMIT must answer every transaction within it, or
    its memory is not the normal memory the limit is chosen for. Printed for every client."""
    limit = base.spec.get("resp_limit")
    if limit is None or not base.spec.get("axi_trace"):
        return 0
    worst = response_times(base)
    if not worst:
        base.log("  response limit: no AXI trace of the baseline")
        return 1
    for (client, direction), cycles in sorted(worst.items()):
        base.log(f"  baseline {client} {direction}s: longest {cycles} cycles from the request "
                 f"or the completion before it (RESP_LIMIT {limit})")
    longest = max(worst.values())
    if longest >= limit:
        base.log(f"  response limit: the baseline takes {longest} cycles, not below {limit}")
        return 1
    return 0


FOUR_FLOWS = {
    "uc2": flow_uc2,
    "angle_shares": flow_angle_shares,
    "peak": flow_peak,
    "isolation4": flow_isolation4,
}
