"""Top-level flow of the response limit register."""

from sfr_tb_flows import Batch
from sfr_tb_four import RESP_LIMIT_RESET, STATUS_ECC, STATUS_LATE, on, start_all
from sfr_tb_isolation import (HEAD_HALTED, HEAD_IDLE, HEAD_RUN, STATUS_DRAIN_DONE,
                              STATUS_DRAIN_TIMEOUT, STATUS_DROPPED, STATUS_FATAL, safety_bits)

# RESP_LIMIT field (interface specification, Supervisor page)
LIMIT_FIELD = 0xFFFFF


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


LIMIT_FLOWS = {
    "response_limit": flow_response_limit,
}
