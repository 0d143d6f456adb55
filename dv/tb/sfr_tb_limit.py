"""Top-level flows of the response limit register and the point limit."""

from sfr_model.chain import process_frame
from sfr_model.records import describe, unpack

from sfr_tb_flows import Batch, Script, read_probes
from sfr_tb_four import RESP_LIMIT_RESET, STATUS_ECC, STATUS_LATE, on, start_all
from sfr_tb_isolation import (HEAD_HALTED, HEAD_IDLE, HEAD_RUN, STATUS_DRAIN_DONE,
                              STATUS_DRAIN_TIMEOUT, STATUS_DROPPED, STATUS_FATAL, safety_bits)

# RESP_LIMIT field (interface specification, Supervisor page)
LIMIT_FIELD = 0xFFFFF

# summary's points_dropped field (interface specification, Records)
POINTS_DROPPED_MAX = 8191

# STATUS bits of the ring and the point limit
STATUS_RING_DROP = 1 << 7
STATUS_EXCESS = 1 << 8


def memory_extra(case, head):
    """The case's extra response time of one head's Doppler client, read and write."""
    mem = case.spec.get("mem", {})
    return mem.get(f"doppler_r_extra_h{head}", 0), mem.get(f"doppler_b_extra_h{head}", 0)


def flow_response_limit(case):
    """RESP_LIMIT after reset, written and read back, and its effect: with the case's limit, a
    head whose Doppler read data or write responses come later than the limit is reported with
    the late-response cause, drains and halts, and a head whose responses come earlier runs its
    frame without an error. Then the limit is turned off and the first late head is soft-reset,
    started again and runs a frame with the same late memory without an error."""
    limit = case.spec["resp_limit"]
    late = case.spec["late_heads"]
    heads = {hs.head: hs for hs in case.heads}
    for hs in case.heads:
        read, write = memory_extra(case, hs.head)
        kind = "late" if hs.head in late else "on time"
        case.log(f"  head {hs.head}: Doppler read data {read} and write responses {write} cycles "
                 f"later than the memory's own latency, expected {kind} against {limit}")
        if (hs.head in late) != (max(read, write) > limit):
            raise ValueError(f"head {hs.head}'s memory does not fit its expectation")

    # the register alone, before anything runs
    s = start_all(case)
    programming = s.ops
    s.ops = []
    address = s.sup("RESP_LIMIT")
    s.add("print RESP_LIMIT after reset, written and read back",
          f"apb_r {address:x} {RESP_LIMIT_RESET:x} ffffffff",
          f"apb_w {address:x} ffffffff", f"apb_r {address:x} {LIMIT_FIELD:x} {LIMIT_FIELD:x}",
          f"apb_w {address:x} 0", f"apb_r {address:x} 0 {LIMIT_FIELD:x}",
          f"apb_w {address:x} 5a5a5", f"apb_r {address:x} 5a5a5 {LIMIT_FIELD:x}")
    # start_all writes the case's limit before it enables the heads
    s.add(*programming)
    s.add(f"apb_r {address:x} {limit:x} {LIMIT_FIELD:x}")

    s.add("print one frame per head")
    for hs in case.heads:
        t = on(case, s, hs)
        t.ring(f"ring_h{hs.head}_a.txt", 0 if hs.head in late else 1)
        t.stream("a", 1, hs.cfg)
    for h in late:
        on(case, s, heads[h]).poll_head_state(HEAD_HALTED, 200000)
    s.add(*[f"stream_wait {hs.head}" for hs in case.heads])
    s.add(*[f"ring_wait {hs.head}" for hs in case.heads if hs.head not in late])

    s.add("print late heads reported and halted, the others clean")
    for hs in case.heads:
        t = on(case, s, hs)
        h = hs.head
        if h in late:
            t.add("wait 200", f"axi_quiet {h} 1")
            t.expect_sup("HEAD_STATE", HEAD_HALTED << (2 * h), 3 << (2 * h))
            t.expect_sup("SAFETY_STATUS", 1 << h, safety_bits(h))
            t.expect("STATUS", STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_LATE,
                     STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_DRAIN_TIMEOUT | STATUS_LATE
                     | STATUS_ECC | STATUS_DROPPED)
            t.add(f"irq_expect {h} 1")
        else:
            t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * h), 3 << (2 * h))
            t.expect_sup("SAFETY_STATUS", 0, safety_bits(h))
            t.expect("STATUS", 0, STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_DRAIN_TIMEOUT
                     | STATUS_LATE | STATUS_DROPPED)
            t.add(f"irq_expect {h} 0")
    s.add("irq_safety_expect 1")

    # limit off: the first late head runs a frame with the same memory
    again = heads[late[0]]
    t = on(case, s, again)
    h = again.head
    t.add(f"print RESP_LIMIT 0, head {h} soft-reset and started again with the same memory",
          f"apb_w {address:x} 0", f"apb_r {address:x} 0 {LIMIT_FIELD:x}")
    t.write("CONTROL", 1)
    t.poll_head_state(HEAD_IDLE, 100000)
    t.add(f"apb_w {t.sup('SAFETY_STATUS'):x} {1 << h:x}")
    t.write("STATUS", STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_LATE)
    t.expect("STATUS", 0, STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_LATE)
    t.add(f"cube_forget {again.cube_base[0]:x} {again.cube_base[1] + again.cube_span:x}",
          f"ring_next {h} {case.out / f'ring_h{h}_b.txt'}", f"ring_start {h} 1",
          f"axi_quiet {h} 0")
    t.enable(sum(1 << hs.head for hs in case.heads))
    t.poll_head_state(HEAD_RUN, 20000)
    t.stream("b", 1, again.cfg)
    t.add(f"stream_wait {h}", f"ring_wait {h}")
    t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * h), 3 << (2 * h))
    t.expect_sup("SAFETY_STATUS", 0, safety_bits(h))
    t.expect("STATUS", 0, STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_LATE)

    case.plan = []
    for hs in case.heads:
        aborted = hs.head in late
        case.plan.append(Batch(hs.head, "a", 1, hs.cfg, f"ring_h{hs.head}_a.txt", 0,
                               aborted=aborted))
    case.plan.append(Batch(h, "b", 1, again.cfg, f"ring_h{h}_b.txt", 0))
    case.frames_started = {hs.head: 1 for hs in case.heads}
    case.frames_started[h] = 2
    case.frames_done = {hs.head: 0 if hs.head in late else 1 for hs in case.heads}
    case.frames_done[h] = 1
    case.drops_expected = {}
    return s.ops


def flow_points_dropped_saturate(case):
    """One frame with more detections than points_dropped can hold and a point limit of 0.
    POINT_EXCESS is read before the enable and after the frame's summary."""
    hs = case.heads[0]
    s = Script(case, hs)
    ring = f"ring_h{hs.head}_all.txt"
    s.add("print programming the head with point limit 0 and both thresholds 0",
          f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    s.add(*hs.program(case.regs))
    s.probe("excess_before", "POINT_EXCESS")
    s.enable(1 << hs.head)
    s.poll_head_state(HEAD_RUN, 20000)

    s.add("print one noise frame, every cell detected")
    s.ring(ring, 1)
    s.stream("b0", 1, hs.cfg)
    s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}")
    s.probe("excess_after", "POINT_EXCESS")
    s.expect("STATUS", STATUS_EXCESS, STATUS_EXCESS | STATUS_RING_DROP | STATUS_DROPPED)

    case.plan = [Batch(hs.head, "b0", 1, hs.cfg, ring, 0)]
    case.frames_started = {hs.head: 1}
    case.frames_done = {hs.head: 1}
    case.plan_checks.append(lambda: check_points_dropped_saturate(case, hs, ring))
    return s.ops


def check_points_dropped_saturate(case, hs, ring):
    """The model must detect every cell, the summary must carry the saturated count and the
    truncated flag as the specification gives them, and POINT_EXCESS the whole excess."""
    beats_to_frames, read_beats, read_ring = case.helpers[:3]
    cfg = hs.cfg
    cells = cfg.n * cfg.dprime
    errors = 0

    # require the model to detect every cell of the frame
    frames, _ = beats_to_frames(read_beats(case.out / f"beats_h{hs.head}_b0.txt"), cfg)
    if len(frames) != 1:
        case.log(f"  saturation: {len(frames)} frames logged, expected 1")
        return 1
    res = process_frame(frames[0][0], frames[0][1], cfg, head=hs.head, frame=0)
    detected = len(res.cells) + res.excess
    case.log(f"  model: {detected} of {cells} cells detected, {len(res.cells)} reported, "
             f"excess {res.excess}")
    if detected != cells or res.excess != cells or cells <= POINTS_DROPPED_MAX:
        case.log("  saturation: the frame must detect more cells than points_dropped holds, "
                 "all of them beyond the point limit")
        errors += 1

    # check the summary's fields by the specification's rule rather than the model
    got = read_ring(case.out / ring)
    summary_words = [w for w in got if w & 3 == 2]
    points = [w for w in got if w & 3 == 1]
    want = {"points_written": 0, "points_dropped": min(cells, POINTS_DROPPED_MAX),
            "truncated": 1, "ring_drop": 0}
    if len(summary_words) != 1 or points:
        case.log(f"  saturation: {len(summary_words)} summaries and {len(points)} records in the "
                 f"ring, expected one summary and no record")
        errors += 1
    for word in summary_words:
        summary = unpack(word)
        case.log(f"  summary: {describe(word)}")
        for name, value in want.items():
            if summary[name] != value:
                case.log(f"  saturation: summary {name} is {summary[name]}, expected {value}")
                errors += 1

    # check that POINT_EXCESS advances by the whole excess
    probes = read_probes(case)["reg"]
    before, after = probes.get("excess_before"), probes.get("excess_after")
    if before is None or after is None:
        case.log("  saturation: no POINT_EXCESS probe")
        return errors + 1
    advance = (after - before) & 0xFFFFFFFF
    case.log(f"  POINT_EXCESS advanced by {advance} ({before} to {after}), expected {cells}")
    if advance != cells:
        errors += 1
    return errors


LIMIT_FLOWS = {
    "response_limit": flow_response_limit,
    "points_dropped_saturate": flow_points_dropped_saturate,
}
