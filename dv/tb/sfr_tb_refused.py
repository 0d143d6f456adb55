"""Refused commit of an invalid set while another head runs."""

import os
import re
from pathlib import Path

from sfr_tb_flows import (COMMIT_MASK, PENDING_MASK, STATE_COMMIT_PENDING, STATUS_UNEXPECTED,
                          Batch, Script, job_costs, mixed, read_probes, with_settings)
from sfr_tb_isolation import (CLOCK_PS, HEAD_HALTED, HEAD_IDLE, HEAD_RUN, STATUS_DRAIN_DONE,
                              STATUS_DRAIN_TIMEOUT, STATUS_FATAL, address, head_latency,
                              safety_bits)

STATUS_CONFIG_ERROR = 1 << 2
STATUS_DEADLINE = 1 << 3
HEAD_DRAINING = 2
STATE_HEAD = 3
SLOT0_STATE = 7 << 2
SLOT_WRITTEN = 2
SLOT_TRANSFORMING = 3
STATE_FIELDS = 0x1FF
DROP_CAUSES = 7

# The script takes the bus this many cycles ahead of a timed write
BUS_HOLD_CYCLES = 200

# The check takes four cycles, so at most ten reads at 100-cycle spacing are ample
COMMIT_POLL_CYCLES = 1000

# TBL_STATE: every table in bank 0 and bank 0 busy after core reset, bank 1 active after a
# commit with every swap bit (the bank-busy bits then depend on frames in flight)
TBL_STATE_RESET = 0x0F00
TBL_STATE_MASK = 0xFF0F
TBL_STATE_BANK1 = 0x000F
TBL_STATE_ACTIVE = 0x000F
# bank 1 active and busy, bank 0 free, with no frame in flight
TBL_STATE_BANK1_IDLE = 0xF00F
TBL_STATE_BANK0 = 0x0000
TABLES = ("range_window", "doppler_window", "calib", "geometry")


def flow_config_refused(case):
    """Head 0 commits an invalid set during its last old frame. The commit must be refused at
    the next frame start, the head must keep its active set and tables, and head 1 runs on."""
    hs, other = case.heads[0], case.heads[1]
    s = Script(case, hs)
    t = Script(case, other)
    t.ops = s.ops
    set_a, set_x = hs.sets["A"], hs.sets["X"]
    old_frames = case.spec.get("old_frames", 2)
    later_frames = case.spec.get("later_frames", 2)
    other_frames = case.spec.get("other_frames", 4)

    s.add("print programming both heads", f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    s.add(*hs.program(case.regs))
    s.add(*other.program(case.regs))
    s.enable((1 << hs.head) | (1 << other.head))
    s.poll_head_state(1, 20000)
    t.poll_head_state(1, 20000)
    s.ring(f"ring_h{hs.head}_all.txt", old_frames + later_frames)
    t.ring(f"ring_h{other.head}_all.txt", other_frames)
    s.add("print streaming set A on head 0 and a steady scene on head 1")
    t.stream("b0", other_frames, other.cfg)
    s.stream("b0", old_frames, set_a)

    # commit the invalid set, with a calibration swap, during the last old frame
    s.poll("FRAMES_STARTED", old_frames)
    s.add("print committing an invalid set with a calibration swap during the last old frame")
    s.add(*hs.pending(case.regs, set_x))
    s.add(*hs.tables(case.regs, 0, set_x, which=(2,)))
    s.write("COMMIT", 0x41)
    s.expect("STATE", STATE_COMMIT_PENDING, STATE_COMMIT_PENDING)
    s.add(f"stream_wait {hs.head}")

    # check the refusal at the next frame start
    s.stream("b1", later_frames, set_a)
    s.poll("FRAMES_STARTED", old_frames + 1)
    s.expect("STATE", 0, STATE_COMMIT_PENDING)
    s.expect("STATUS", STATUS_CONFIG_ERROR, STATUS_CONFIG_ERROR)
    s.expect("CONFIG_ERRORS", 1)
    s.add(f"stream_wait {hs.head}", f"stream_wait {other.head}", f"ring_wait {hs.head}",
          f"ring_wait {other.head}")
    t.expect("STATUS", 0, STATUS_CONFIG_ERROR)
    t.expect("CONFIG_ERRORS", 0)
    s.write("STATUS", STATUS_CONFIG_ERROR)
    s.expect("STATUS", 0, STATUS_CONFIG_ERROR)

    # a frame under the refused set's shift, thresholds or calibration must look different
    wrong = [("set A with the refused shift and thresholds",
              with_settings(set_a, set_x, ("nci_shift", "range_alpha", "doppler_alpha"))),
             ("set A with the refused calibration", mixed(set_a, set_x, ("calib",)))]
    case.plan = [
        Batch(hs.head, "b0", old_frames, set_a, f"ring_h{hs.head}_all.txt", 0),
        Batch(hs.head, "b1", later_frames, set_a, f"ring_h{hs.head}_all.txt", old_frames,
              alternatives=wrong),
        Batch(other.head, "b0", other_frames, other.cfg, f"ring_h{other.head}_all.txt", 0),
    ]
    case.frames_started = {hs.head: old_frames + later_frames, other.head: other_frames}
    case.frames_done = dict(case.frames_started)
    return s.ops


def program_with(hs, regs, **changes):
    """The head's programming with some of its case keys changed, for example the stall
    timeout that the pending FRONT register carries."""
    kept = hs.spec
    hs.spec = {**kept, **changes}
    try:
        return hs.program(regs)
    finally:
        hs.spec = kept


def flow_commit_refused_idle(case):
    """A head's first commit fails its check while the head is IDLE. The commit must be refused
    when the check completes, with no frame start, the enable refused, and the head must then
    take a valid set and start without a core reset. The case's soft-reset heads get a soft
    reset between the refusal and the valid set. Another head runs a steady scene throughout."""
    heads = {hs.head: hs for hs in case.heads}
    steady = heads[case.spec["steady_head"]]
    refused = [heads[h] for h in case.spec["refused_heads"]]
    soft_reset = set(case.spec.get("soft_reset_heads", []))
    frames = case.spec.get("frames", 2)
    steady_frames = case.spec.get("steady_frames", 6)
    s = Script(case, steady)

    # start the steady head
    s.add("print programming and starting the steady head",
          f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    s.add(*steady.program(case.regs))
    running = 1 << steady.head
    s.enable(running)
    s.poll_head_state(HEAD_RUN, 20000)
    s.ring(f"ring_h{steady.head}_all.txt", steady_frames)
    s.stream("b0", steady_frames, steady.cfg)
    s.poll("FRAMES_STARTED", 1, limit=30000)

    for hs in refused:
        h = hs.head
        t = Script(case, hs)
        t.ops = s.ops
        enable_refused = 1 << (8 + h)

        # program everything with stall_timeout 0, commit, enable
        t.add(f"print head {h}: window, ring and tables into bank 1, a set with stall_timeout 0, "
              f"COMMIT 0xF1 and the enable")
        t.add(*program_with(hs, case.regs, stall_timeout=0))
        t.enable(running | (1 << h))
        t.expect_sup("SAFETY_STATUS", enable_refused, enable_refused)
        t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * steady.head),
                     (3 << (2 * h)) | (3 << (2 * steady.head)))
        t.expect_sup("HEAD_ENABLE", running, 0xF)

        # check the refusal, which needs no frame start
        t.add(f"print head {h}: the failing commit refused while IDLE")
        t.poll("COMMIT", 0, 1, limit=COMMIT_POLL_CYCLES)
        t.expect("STATE", 0, STATE_COMMIT_PENDING | 3)
        t.expect("CONFIG_ERRORS", 1)
        t.expect("STATUS", STATUS_CONFIG_ERROR, STATUS_CONFIG_ERROR)
        t.expect("TBL_STATE", TBL_STATE_RESET, TBL_STATE_MASK)
        s.expect("CONFIG_ERRORS", 0)
        s.expect("STATUS", 0, STATUS_CONFIG_ERROR)
        t.add(f"apb_w {t.sup('SAFETY_STATUS'):x} {enable_refused:x}")
        t.write("STATUS", STATUS_CONFIG_ERROR)
        t.expect_sup("SAFETY_STATUS", 0, enable_refused)
        t.expect("STATUS", 0, STATUS_CONFIG_ERROR)

        # soft-reset the IDLE head, which keeps the refusal's outcome
        if h in soft_reset:
            t.add(f"print head {h}: soft reset after the refusal")
            t.write("CONTROL", 1)
            t.poll_head_state(HEAD_IDLE, 20000)
            t.add("wait 200")
            t.expect_sup("HEAD_STATE", HEAD_IDLE << (2 * h), 3 << (2 * h))
            t.expect("COMMIT", 0, 1)
            t.expect("CONFIG_ERRORS", 1)
            t.expect("TBL_STATE", TBL_STATE_RESET, TBL_STATE_MASK)
            t.write("STATUS", STATUS_DRAIN_DONE)
            t.expect("STATUS", 0, STATUS_CONFIG_ERROR | STATUS_DRAIN_DONE)

        # write, commit and enable a valid set
        t.add(f"print head {h}: a valid set in the sixteen pending registers, COMMIT 0xF1 and "
              f"the enable")
        for name, value in hs.pending_values():
            t.write(name, value)
        for name, value in hs.pending_values():
            t.expect(name, value, PENDING_MASK[name])
        t.write("COMMIT", COMMIT_MASK)
        t.expect("COMMIT", COMMIT_MASK, COMMIT_MASK)
        t.expect("STATE", STATE_COMMIT_PENDING, STATE_COMMIT_PENDING)
        running |= 1 << h
        t.enable(running)
        t.poll_head_state(HEAD_RUN, 20000)
        t.expect_sup("SAFETY_STATUS", 0, enable_refused)
        t.expect_sup("HEAD_ENABLE", running, 0xF)
        s.probe(f"steady_at_start_h{h}", "FRAMES_STARTED")

        # stream frames under the set that the enable took with every bank 1 table
        t.add(f"print head {h}: {frames} frames under the valid set")
        t.ring(f"ring_h{h}_all.txt", frames)
        t.stream("b0", frames, hs.cfg)
        t.poll("FRAMES_STARTED", 1, limit=30000)
        t.expect("STATE", 0, STATE_COMMIT_PENDING)
        t.expect("COMMIT", 0, COMMIT_MASK)
        t.expect("TBL_STATE", TBL_STATE_BANK1, TBL_STATE_ACTIVE)

    # let every frame finish, then check the refusal counts
    s.add(*[f"stream_wait {hs.head}" for hs in refused])
    s.probe("steady_after_frames", "FRAMES_STARTED")
    s.add(*[f"ring_wait {hs.head}" for hs in refused])
    s.add(f"stream_wait {steady.head}", f"ring_wait {steady.head}")
    s.add("print refusals counted once per refused head, none for the steady head")
    expect_refusal_counts(case, s, refused)

    case.plan = [Batch(steady.head, "b0", steady_frames, steady.cfg,
                       f"ring_h{steady.head}_all.txt", 0)]
    case.plan += [Batch(hs.head, "b0", frames, hs.cfg, f"ring_h{hs.head}_all.txt", 0)
                  for hs in refused]
    case.frames_started = {hs.head: frames for hs in refused}
    case.frames_started[steady.head] = steady_frames
    case.frames_done = dict(case.frames_started)
    case.plan_checks.append(lambda: check_steady_throughout(case, steady, refused,
                                                            steady_frames))
    return s.ops


def expect_refusal_counts(case, s, refused):
    """Expect one refusal on each refused head, running again, and none on the steady head of s."""
    for hs in refused:
        t = Script(case, hs)
        t.ops = s.ops
        t.expect("CONFIG_ERRORS", 1)
        t.expect("STATUS", 0, STATUS_UNEXPECTED)
        t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * hs.head), 3 << (2 * hs.head))
    s.expect("CONFIG_ERRORS", 0)
    s.expect("STATUS", 0, STATUS_UNEXPECTED)
    s.expect_sup("SAFETY_STATUS", 0, 0x3FFF)


def check_steady_throughout(case, steady, refused, steady_frames, earlier=(), suffix=""):
    """The steady head must be inside its scene at the earlier probes given, when each refused
    head starts and after the refused heads' frames, or the case does not show it running
    beside them. A case with several steady heads names each one's probes with a suffix."""
    probes = read_probes(case)["reg"]
    errors = 0
    tags = list(earlier) + [f"steady_at_start_h{hs.head}" for hs in refused] \
        + ["steady_after_frames"]
    tags = [f"{tag}{suffix}" for tag in tags]
    for tag in tags:
        value = probes.get(tag)
        if value is None:
            case.log(f"  steady head: no FRAMES_STARTED probe {tag}")
            errors += 1
            continue
        case.log(f"  steady head {steady.head}: {value} of {steady_frames} frames started at "
                 f"{tag}")
        if not 1 <= value < steady_frames:
            case.log(f"  steady head: not inside its scene at {tag}")
            errors += 1
    return errors


def failing_values(hs, cfg):
    """The pending registers of a set with stall_timeout 0 in FRONT, which fails the check."""
    return [(name, value & 0xFFFF if name == "FRONT" else value)
            for name, value in hs.pending_values(cfg)]


def start_pair(case):
    """Program and start the steady head and the head under test, and stream the steady scene.
    Returns both scripts on one operation list, the two heads and the enable mask."""
    heads = {hs.head: hs for hs in case.heads}
    steady = heads[case.spec["steady_head"]]
    hs = heads[case.spec["refused_head"]]
    steady_frames = case.spec.get("steady_frames", 6)
    s = Script(case, steady)
    t = Script(case, hs)
    t.ops = s.ops

    s.add("print programming both heads, set A on the head under test",
          f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    s.add(*steady.program(case.regs))
    s.add(*hs.program(case.regs))
    running = (1 << steady.head) | (1 << hs.head)
    s.enable(running)
    s.poll_head_state(HEAD_RUN, 20000)
    t.poll_head_state(HEAD_RUN, 20000)
    s.add(f"print head {steady.head}: steady scene of {steady_frames} frames")
    s.ring(f"ring_h{steady.head}_all.txt", steady_frames)
    s.stream("b0", steady_frames, steady.cfg)
    return s, t, steady, hs, running


def commit_failing(t, case, hs, cfg):
    """Write a set with stall_timeout 0 and its four tables into bank 0, and commit it with
    every swap bit."""
    t.add(f"print head {hs.head}: set B with stall_timeout 0 and its tables in bank 0, "
          f"COMMIT 0x{COMMIT_MASK:X}")
    for name, value in failing_values(hs, cfg):
        t.write(name, value)
    t.add(*hs.tables(case.regs, 0, cfg))
    t.write("COMMIT", COMMIT_MASK)


def expect_refused(s, t, state):
    """The commit refused with the head still in the given state: commit clear, one
    configuration error, STATUS bit 2, bank 1 still active, nothing on the steady head."""
    t.expect("STATE", state, STATE_COMMIT_PENDING | STATE_HEAD)
    t.expect("COMMIT", 0, 1)
    t.expect("CONFIG_ERRORS", 1)
    t.expect("STATUS", STATUS_CONFIG_ERROR, STATUS_CONFIG_ERROR)
    t.expect("TBL_STATE", TBL_STATE_BANK1_IDLE, TBL_STATE_MASK)
    s.expect("CONFIG_ERRORS", 0)
    s.expect("STATUS", 0, STATUS_CONFIG_ERROR)


def release_stopped_head(t, hs, ring):
    """Clear the injected errors and the cube check of the stopped head's aborted frame, and
    point its ring host at a new file."""
    t.add("mem_error_clear",
          f"cube_forget {hs.cube_base[0]:x} {hs.cube_base[1] + hs.cube_span:x}",
          f"axi_quiet {hs.head} 0")
    t.add(f"ring_next {hs.head} {t.case.out / ring}")


def commit_valid(t, hs, cfg):
    """Write the valid set into the sixteen pending registers and commit it with every swap
    bit, which brings in the bank 0 tables written before the refusal."""
    t.add(f"print head {hs.head}: the valid set B in the pending registers, COMMIT "
          f"0x{COMMIT_MASK:X}")
    for name, value in hs.pending_values(cfg):
        t.write(name, value)
    for name, value in hs.pending_values(cfg):
        t.expect(name, value, PENDING_MASK[name])
    t.write("COMMIT", COMMIT_MASK)
    t.expect("COMMIT", COMMIT_MASK, COMMIT_MASK)
    t.expect("STATE", STATE_COMMIT_PENDING, STATE_COMMIT_PENDING)


def run_valid_frames(s, t, hs, cfg, frames, started):
    """Stream the frames under the valid set, the first of which takes it with its tables."""
    t.add(f"print head {hs.head}: {frames} frames under set B")
    t.add(f"ring_start {hs.head} {frames}")
    t.stream("g0", frames, cfg)
    t.poll("FRAMES_STARTED", started + 1, limit=30000)
    t.expect("STATE", 0, STATE_COMMIT_PENDING)
    t.expect("COMMIT", 0, COMMIT_MASK)
    t.expect("TBL_STATE", TBL_STATE_BANK0, TBL_STATE_ACTIVE)
    t.add(f"stream_wait {hs.head}")
    s.probe("steady_after_frames", "FRAMES_STARTED")
    t.add(f"ring_wait {hs.head}")


def finish_pair(case, s, steady, hs, plan, started, done, earlier=()):
    """Let the steady head end, check both heads' final counts and set up the record checks."""
    steady_frames = case.spec.get("steady_frames", 6)
    s.add(f"stream_wait {steady.head}", f"ring_wait {steady.head}")
    s.add("print one refusal on the head under test, none on the steady head")
    expect_refusal_counts(case, s, [hs])

    case.plan = [Batch(steady.head, "b0", steady_frames, steady.cfg,
                       f"ring_h{steady.head}_all.txt", 0)] + plan
    case.frames_started = {steady.head: steady_frames, hs.head: started}
    case.frames_done = {steady.head: steady_frames, hs.head: done}
    case.plan_checks.append(lambda: check_steady_throughout(case, steady, [hs], steady_frames,
                                                            earlier))


def restart_with_set_b(case, s, t, steady, hs, running, frames, first_ring):
    """Commit the valid set B to the stopped head, enable it, run its frames and check both
    heads, the first frame under set A kept in the ring file named by first_ring."""
    h = hs.head
    set_a, set_b = hs.sets["A"], hs.sets["B"]
    commit_valid(t, hs, set_b)
    t.enable(running)
    t.poll_head_state(HEAD_RUN, 20000)
    t.expect_sup("SAFETY_STATUS", 0, safety_bits(h) | (1 << (8 + h)))
    s.probe(f"steady_at_start_h{h}", "FRAMES_STARTED")
    run_valid_frames(s, t, hs, set_b, frames, 1)

    plan = [Batch(h, "a0", 1, set_a, f"ring_h{h}_{first_ring}.txt", 0, aborted=True),
            Batch(h, "g0", frames, set_b, f"ring_h{h}_good.txt", 0,
                  alternatives=[("set A", set_a),
                                ("set B with the bank 1 tables", mixed(set_b, set_a, TABLES))])]
    finish_pair(case, s, steady, hs, plan, 1 + frames, frames, [f"steady_at_refusal_h{h}"])


def flow_commit_refused_halted(case):
    """A failing commit written while the head is HALTED after a bus error must be refused as
    soon as its check completes, the head staying HALTED with its active set and banks. A soft
    reset and a valid set then start the head without a core reset."""
    s, t, steady, hs, running = start_pair(case)
    h = hs.head
    set_a, set_b = hs.sets["A"], hs.sets["B"]
    frames = case.spec.get("frames", 2)
    errors = [(address(lo), address(hi), resp) for lo, hi, resp in case.spec["fault_mem_errors"]]
    for lo, hi, _ in errors:
        if not hs.cube_base[0] <= lo <= hi < hs.cube_base[0] + hs.cube_span:
            raise ValueError(f"error range {lo:x}..{hi:x} is not inside head {h}'s cube buffer 0")

    # one frame into the faulty cube halts the head
    t.add(f"print head {h}: one frame under set A into a cube that answers SLVERR")
    t.ring(f"ring_h{h}_fault.txt", 1000000)
    for lo, hi, resp in errors:
        t.add(f"mem_error {lo:x} {hi:x} {resp}")
    t.stream("a0", 1, set_a)
    t.poll_head_state(HEAD_HALTED, 100000)
    t.add(f"stream_wait {h}", "wait 200", f"axi_quiet {h} 1")
    t.expect("STATUS", STATUS_FATAL | STATUS_DRAIN_DONE,
             STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_DRAIN_TIMEOUT | STATUS_CONFIG_ERROR)
    t.expect("STATE", HEAD_HALTED, 0x1FF)
    t.expect("TBL_STATE", TBL_STATE_BANK1_IDLE, TBL_STATE_MASK)
    t.expect_sup("SAFETY_STATUS", 1 << h, safety_bits(h) | safety_bits(steady.head))

    # the failing commit is refused in HALTED, with no frame start, before the next access
    commit_failing(t, case, hs, set_b)
    t.add(f"print head {h}: the failing commit refused while HALTED")
    expect_refused(s, t, HEAD_HALTED)
    t.expect_sup("HEAD_STATE", (HEAD_HALTED << (2 * h)) | (HEAD_RUN << (2 * steady.head)),
                 (3 << (2 * h)) | (3 << (2 * steady.head)))
    s.probe(f"steady_at_refusal_h{h}", "FRAMES_STARTED")

    # soft reset to IDLE, which keeps the refusal's outcome
    t.add(f"print head {h}: soft reset of the halted head")
    t.write("CONTROL", 1)
    t.poll_head_state(HEAD_IDLE, 100000)
    t.add("wait 200")
    expect_refused(s, t, HEAD_IDLE)
    t.add(f"apb_w {t.sup('SAFETY_STATUS'):x} {1 << h:x}")
    t.write("STATUS", STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_CONFIG_ERROR)
    t.expect("STATUS", 0, STATUS_UNEXPECTED)
    release_stopped_head(t, hs, f"ring_h{h}_good.txt")

    # restart under the valid set B
    restart_with_set_b(case, s, t, steady, hs, running, frames, "fault")
    return s.ops


def timed_write(t, cycle, mask):
    """Write HEAD_ENABLE at the first pclk edge after the given core cycle, with the bus
    already held. The ring hosts share the bus, so the script holds it to keep their reads
    from moving the write."""
    t.add(f"wait_until {cycle}")
    t.enable(mask)
    t.add("apb_unlock")


def drain_with_failing_commit(case, s, t, steady, hs, set_a, set_b):
    """Start a frame under set A, commit the failing set during it, and disable the head
    while the frame's first Doppler tile is in the engine. The first frame after core reset
    takes slot 0. The memory holds the head's tile reads, so the drain lasts long enough to
    read the head's state in it."""
    h = hs.head
    t.add(f"print head {h}: one frame under set A")
    t.ring(f"ring_h{h}_aborted.txt", 1000000)
    t.stream("a0", 1, set_a)
    t.poll("FRAMES_STARTED", 1, limit=30000)
    commit_failing(t, case, hs, set_b)
    t.expect("COMMIT", COMMIT_MASK, COMMIT_MASK)
    t.expect("STATE", STATE_COMMIT_PENDING, STATE_COMMIT_PENDING)
    t.add(f"stream_wait {h}", f"print head {h}: waiting for the frame's Doppler tiles")
    t.poll("STATE", SLOT_TRANSFORMING << 2, SLOT0_STATE, limit=100000)

    # in RUN only a frame start decides the commit
    cycle = case.spec.get("disable_cycle")
    if cycle is not None:
        t.add(f"wait_until {cycle - BUS_HOLD_CYCLES}", "apb_lock")
    t.expect("STATE", HEAD_RUN | STATE_COMMIT_PENDING | (SLOT_TRANSFORMING << 2),
             STATE_COMMIT_PENDING | STATE_HEAD | SLOT0_STATE)
    t.expect("CONFIG_ERRORS", 0)
    t.add(f"print head {h}: disabled with the failing commit pending and a Doppler tile in "
          f"flight")
    if cycle is None:
        t.enable(1 << steady.head)
    else:
        timed_write(t, cycle, 1 << steady.head)


def flow_commit_refused_after_drain(case):
    """A failing commit pending when a RUN head is disabled must stay pending while the head
    drains and be refused as soon as it reaches IDLE. A valid set then starts the head
    without a core reset."""
    s, t, steady, hs, running = start_pair(case)
    h = hs.head
    set_a, set_b = hs.sets["A"], hs.sets["B"]
    frames = case.spec.get("frames", 2)
    drain_with_failing_commit(case, s, t, steady, hs, set_a, set_b)

    # pending through the drain, refused on reaching IDLE
    t.expect("STATE", HEAD_DRAINING | STATE_COMMIT_PENDING, STATE_COMMIT_PENDING | STATE_HEAD)
    t.expect("CONFIG_ERRORS", 0)
    t.expect("STATUS", 0, STATUS_CONFIG_ERROR)
    t.expect("STATE", HEAD_DRAINING | STATE_COMMIT_PENDING, STATE_COMMIT_PENDING | STATE_HEAD)
    t.poll_head_state(HEAD_IDLE, 100000)
    t.add(f"print head {h}: the failing commit refused when the drain ended", f"axi_quiet {h} 1")
    expect_refused(s, t, HEAD_IDLE)
    t.expect("STATE", HEAD_IDLE, 0x1FF)
    t.expect("STATUS", STATUS_DRAIN_DONE, STATUS_DRAIN_DONE | STATUS_FATAL | STATUS_DRAIN_TIMEOUT)
    s.probe(f"steady_at_refusal_h{h}", "FRAMES_STARTED")
    t.write("STATUS", STATUS_DRAIN_DONE | STATUS_CONFIG_ERROR)
    t.expect("STATUS", 0, STATUS_UNEXPECTED)
    release_stopped_head(t, hs, f"ring_h{h}_good.txt")

    # restart under the valid set B
    restart_with_set_b(case, s, t, steady, hs, running, frames, "aborted")
    return s.ops


def flow_commit_refused_enable(case):
    """An enable written in the cycle in which a drained head refuses its failing commit counts
    no passing commit, so it starts the head with its active set A. The head then runs a frame
    under set A, takes a valid set B and runs a frame under it."""
    s, t, steady, hs, running = start_pair(case)
    h = hs.head
    set_a, set_b = hs.sets["A"], hs.sets["B"]
    drain_with_failing_commit(case, s, t, steady, hs, set_a, set_b)

    # the enable placed on the cycle in which the drain ends
    t.add(f"print head {h}: enable aimed at the cycle of the refusal",
          f"wait_until {case.spec['enable_cycle'] - BUS_HOLD_CYCLES}", "apb_lock")
    timed_write(t, case.spec["enable_cycle"], running)
    t.poll_head_state(HEAD_RUN, 20000)
    t.add(f"axi_quiet {h} 0")
    t.expect_sup("SAFETY_STATUS", 0, safety_bits(h) | (1 << (8 + h)))
    t.expect_sup("HEAD_ENABLE", running, 0xF)
    expect_refused(s, t, HEAD_RUN)
    s.probe(f"steady_at_start_h{h}", "FRAMES_STARTED")
    t.write("STATUS", STATUS_DRAIN_DONE | STATUS_CONFIG_ERROR)
    t.expect("STATUS", 0, STATUS_UNEXPECTED)
    t.add(f"cube_forget {hs.cube_base[0]:x} {hs.cube_base[1] + hs.cube_span:x}",
          f"ring_next {h} {case.out / f'ring_h{h}_good.txt'}")

    # a frame under the active set A and its bank 1 tables
    t.add(f"print head {h}: a frame under the active set A")
    t.add(f"ring_start {h} 2")
    t.stream("b0", 1, set_a)
    t.poll("FRAMES_STARTED", 2, limit=30000)
    t.expect("STATE", 0, STATE_COMMIT_PENDING)
    t.expect("TBL_STATE", TBL_STATE_BANK1, TBL_STATE_ACTIVE)
    t.add(f"stream_wait {h}")

    # then the valid set B with the bank 0 tables written before the refusal
    commit_valid(t, hs, set_b)
    t.stream("g0", 1, set_b)
    t.poll("FRAMES_STARTED", 3, limit=30000)
    t.expect("STATE", 0, STATE_COMMIT_PENDING)
    t.expect("TBL_STATE", TBL_STATE_BANK0, TBL_STATE_ACTIVE)
    t.add(f"stream_wait {h}")
    s.probe("steady_after_frames", "FRAMES_STARTED")
    t.add(f"ring_wait {h}")

    plan = [Batch(h, "a0", 1, set_a, f"ring_h{h}_aborted.txt", 0, aborted=True),
            Batch(h, "b0", 1, set_a, f"ring_h{h}_good.txt", 0,
                  alternatives=[("set B", set_b),
                                ("set A with the bank 0 tables", mixed(set_a, set_b, TABLES))]),
            Batch(h, "g0", 1, set_b, f"ring_h{h}_good.txt", 1,
                  alternatives=[("set A", set_a),
                                ("set B with the bank 1 tables", mixed(set_b, set_a, TABLES))])]
    finish_pair(case, s, steady, hs, plan, 3, 2)
    case.plan_checks.append(lambda: check_enable_met_refusal(case, h))
    return s.ops


def check_enable_met_refusal(case, head):
    """The enable must land in the cycle of the refusal, which only the checker's cover point
    c_enable_meets_refusal sees. Its count is read from this run's coverage data, so a run
    without coverage fails. The data folds the heads' checkers into one point, and no other
    head of the case refuses a commit (its CONFIG_ERRORS is checked)."""
    folder = os.environ.get("SFR_COVERAGE_DIR")
    if not folder:
        case.log("  enable timing: cannot be checked without coverage data (run_tests.py "
                 "--coverage), so the run fails")
        return 1
    path = Path(folder) / f"top_{case.name}.dat"
    if not path.exists():
        case.log(f"  enable timing: no coverage data {path}")
        return 1
    count = None
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"^C '.*\x01o\x02c_enable_meets_refusal\x01.*' (\d+)$", line)
        if match:
            count = (count or 0) + int(match.group(1))
    if count is None:
        case.log(f"  enable timing: no c_enable_meets_refusal point in {path}")
        return 1
    case.log(f"  enable timing: c_enable_meets_refusal of head {head} hit {count} times")
    return 0 if count > 0 else 1


def flow_enable_takes_set(case):
    """The enable that starts a head without an active set takes its checked pending set, so a
    job bucket write that would fail the set's check cannot refuse it at the first frame start.
    The bucket holds the head's first two frames until it is disabled, and a later commit is
    taken at a frame start. The steady heads stream throughout."""
    heads = {hs.head: hs for hs in case.heads}
    hs = heads[case.spec["head"]]
    steady = [heads[h] for h in case.spec["steady_heads"]]
    steady_frames = case.spec.get("steady_frames", 8)
    held = case.spec.get("held_frames", 2)
    frames = case.spec.get("frames", 8)
    depth, bucket = case.spec["job_depth"], case.spec["job_bucket"]
    h = hs.head
    set_a, set_b = hs.sets["A"], hs.sets["B"]
    tile, cell, marker = job_costs(set_a)
    if not bucket >> 31 & 1 or depth >= tile:
        raise ValueError(f"job bucket {bucket:#x} with depth {depth} does not hold a tile of "
                         f"{tile} bytes")
    scripts = []
    for other in steady:
        script = Script(case, other)
        script.ops = scripts[0].ops if scripts else script.ops
        scripts.append(script)
    s = scripts[0]
    t = Script(case, hs)
    t.ops = s.ops

    def probe_steady(tag):
        for script in scripts:
            script.probe(f"{tag}_h{script.h}", "FRAMES_STARTED")

    # start the steady heads
    s.add("print programming and starting the steady heads",
          f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    running = 0
    for other in steady:
        s.add(*other.program(case.regs))
        running |= 1 << other.head
    s.enable(running)
    for script in scripts:
        script.poll_head_state(HEAD_RUN, 20000)
        script.ring(f"ring_h{script.h}_all.txt", steady_frames)
        script.stream("b0", steady_frames, script.hs.cfg)
    s.poll("FRAMES_STARTED", 1, limit=30000)

    # program the head under test and wait for the check
    t.add(f"print head {h}: window, ring, IRQ_ENABLE, every table in bank 1, set A and COMMIT "
          f"0x{COMMIT_MASK:X}")
    t.add(*hs.program(case.regs))
    t.add("wait 100")
    t.expect("COMMIT", COMMIT_MASK, COMMIT_MASK)
    t.expect("STATE", HEAD_IDLE | STATE_COMMIT_PENDING, STATE_FIELDS)
    t.expect("CONFIG_ERRORS", 0)
    t.expect("TBL_STATE", TBL_STATE_RESET, TBL_STATE_MASK)

    # the enable takes the set and swaps every table to bank 1
    t.add(f"print head {h}: the enable takes the pending set")
    running |= 1 << h
    t.enable(running)
    t.poll_head_state(HEAD_RUN, 20000)
    t.expect_sup("SAFETY_STATUS", 0, 1 << (8 + h))
    t.expect_sup("HEAD_ENABLE", running, 0xF)
    t.expect("COMMIT", 0, COMMIT_MASK)
    t.expect("STATE", HEAD_RUN, STATE_FIELDS)
    t.expect("TBL_STATE", TBL_STATE_BANK1_IDLE, TBL_STATE_MASK)

    # a job bucket that the check would refuse, written after the enable
    t.add(f"print head {h}: job bucket {bucket:#010x} with depth {depth}, below the tile cost "
          f"of {tile} bytes (cell {cell}, marker {marker})")
    t.add(*case.regs.write_sup("JOB_DEPTH", h, depth))
    t.add(*case.regs.write_sup("JOB_BUCKET", h, bucket))
    t.expect_sup("JOB_DEPTH", depth, 0xFFFFFF, index=h)
    t.expect_sup("JOB_BUCKET", bucket, 0x8000FFFF, index=h)
    t.add("wait 100")
    t.expect("COMMIT", 0, COMMIT_MASK)
    t.expect("STATE", HEAD_RUN, STATE_FIELDS)
    t.expect("CONFIG_ERRORS", 0)
    t.expect("STATUS", 0, STATUS_CONFIG_ERROR)

    # two frames written to the cube and held at their first tile
    hold = case.spec.get("hold_cycles", 20000)
    t.add(f"print head {h}: {held} frames under set A, held by the bucket for {hold} cycles "
          f"after the last")
    t.ring(f"ring_h{h}_all.txt", held + frames)
    t.stream("held", held, set_a)
    t.poll("FRAMES_STARTED", held, limit=60000)
    t.add(f"stream_wait {h}", f"wait {hold}")
    held_state = HEAD_RUN | (SLOT_WRITTEN << 2) | (SLOT_WRITTEN << 5)
    t.expect("STATE", held_state, STATE_FIELDS)
    t.expect("FRAMES_STARTED", held)
    t.expect("FRAMES_DONE", 0)
    t.expect("DOPPLER_TIME", 0)
    t.expect("CONFIG_ERRORS", 0)
    t.expect("STATUS", 0, STATUS_UNEXPECTED | STATUS_DEADLINE)
    for cause in range(DROP_CAUSES):
        t.expect("DROP_COUNT", 0, index=cause)
    t.add(f"irq_expect {h} 0")
    probe_steady("steady_at_hold")

    # disable the bucket and commit set B with its tables in bank 0
    t.add(f"print head {h}: job bucket disabled, set B and its tables into bank 0")
    t.add(*case.regs.write_sup("JOB_BUCKET", h, 0))
    t.add(*hs.tables(case.regs, 0, set_b))
    commit_valid(t, hs, set_b)
    t.add(f"print head {h}: the held frames finish, and set B waits for a frame start")
    t.poll("FRAMES_DONE", held, limit=case.spec.get("release_limit", 60000))
    t.poll("STATE", HEAD_RUN | STATE_COMMIT_PENDING, STATE_FIELDS, limit=10000)
    t.expect("COMMIT", COMMIT_MASK, COMMIT_MASK)
    t.expect("CONFIG_ERRORS", 0)

    # frames at a fixed period, the first of which takes set B
    gap = case.spec["commit_frame_gap"]
    t.add(f"print head {h}: {frames} frames under set B, {gap} idle cycles after each")
    t.stream("g0", frames, set_b, pacing={"frame_gap": gap})
    t.poll("FRAMES_STARTED", held + 1, limit=30000)
    t.expect("COMMIT", 0, COMMIT_MASK)
    t.expect("STATE", 0, STATE_COMMIT_PENDING)
    t.expect("TBL_STATE", TBL_STATE_BANK0, TBL_STATE_ACTIVE)
    t.expect("CONFIG_ERRORS", 0)
    probe_steady("steady_at_take")
    t.add(f"stream_wait {h}", f"ring_wait {h}")
    probe_steady("steady_after_frames")
    t.expect("FRAMES_DONE", held + frames)
    for cause in range(DROP_CAUSES):
        t.expect("DROP_COUNT", 0, index=cause)
    t.add(f"irq_expect {h} 0")

    # let the steady heads end, then no refusal, drop or fault anywhere
    for script in scripts:
        script.add(f"stream_wait {script.h}", f"ring_wait {script.h}")
    s.add("print no refused commit, drop or fault on any head")
    for script in scripts + [t]:
        script.expect("CONFIG_ERRORS", 0)
        script.expect("STATUS", 0, STATUS_UNEXPECTED | STATUS_DEADLINE)
        script.expect_sup("HEAD_STATE", HEAD_RUN << (2 * script.h), 3 << (2 * script.h))
    s.expect_sup("SAFETY_STATUS", 0, 0x3FFF)

    case.plan = [Batch(other.head, "b0", steady_frames, other.cfg, f"ring_h{other.head}_all.txt", 0)
                 for other in steady]
    case.plan += [
        Batch(h, "held", held, set_a, f"ring_h{h}_all.txt", 0, alternatives=[("set B", set_b)]),
        Batch(h, "g0", frames, set_b, f"ring_h{h}_all.txt", held,
              alternatives=[("set A", set_a),
                            ("set B with the bank 1 tables", mixed(set_b, set_a, TABLES))]),
    ]
    case.frames_started = {other.head: steady_frames for other in steady}
    case.frames_started[h] = held + frames
    case.frames_done = dict(case.frames_started)
    for other in steady:
        case.plan_checks.append(
            lambda other=other: check_steady_throughout(
                case, other, [], steady_frames, ["steady_at_hold", "steady_at_take"],
                suffix=f"_h{other.head}"))
    case.plan_checks.append(lambda: report_frame_latency(case, h, held))
    return s.ops


def report_frame_latency(case, head, held):
    """Print the head's cycles from each frame end to its summary and between frame ends. The
    figures are measured only, the pass conditions being the counters and the ring."""
    latency = head_latency(case, head)
    if latency is None:
        return 1
    ends, summaries = latency
    if len(ends) != case.frames_started[head]:
        case.log(f"  latency: {len(ends)} frame ends of head {head}, expected "
                 f"{case.frames_started[head]}")
        return 1
    missing = [frame for frame in range(len(ends)) if frame not in summaries]
    if missing:
        case.log(f"  latency: no summary of head {head} frames {missing}")
        return 1
    cycles = [(summaries[frame] - end) // CLOCK_PS for frame, end in enumerate(ends)]
    periods = [(later - earlier) // CLOCK_PS for earlier, later in zip(ends[held:], ends[held + 1:])]
    case.log(f"  head {head} frame end to summary, held frames: "
             f"{', '.join(str(c) for c in cycles[:held])} cycles")
    case.log(f"  head {head} frame end to summary, later frames: "
             f"{', '.join(str(c) for c in cycles[held:])} cycles")
    case.log(f"  head {head} cycles between the later frame ends: "
             f"{', '.join(str(p) for p in periods)}")
    return 0

REFUSED_FLOWS = {
    "config_refused": flow_config_refused,
    "commit_refused_idle": flow_commit_refused_idle,
    "commit_refused_halted": flow_commit_refused_halted,
    "commit_refused_after_drain": flow_commit_refused_after_drain,
    "commit_refused_enable": flow_commit_refused_enable,
    "enable_takes_set": flow_enable_takes_set,
}
