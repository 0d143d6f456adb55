"""Refused commit of an invalid set while another head runs."""

from sfr_tb_flows import (COMMIT_MASK, PENDING_MASK, STATE_COMMIT_PENDING, STATUS_UNEXPECTED,
                          Batch, Script, mixed, read_probes, with_settings)
from sfr_tb_isolation import HEAD_IDLE, HEAD_RUN, STATUS_DRAIN_DONE

STATUS_CONFIG_ERROR = 1 << 2

# The check takes four cycles, so at most ten reads at 100-cycle spacing are ample
COMMIT_POLL_CYCLES = 1000

# TBL_STATE: every table in bank 0 and bank 0 busy after core reset, bank 1 active after a
# commit with every swap bit (the bank-busy bits then depend on frames in flight)
TBL_STATE_RESET = 0x0F00
TBL_STATE_MASK = 0xFF0F
TBL_STATE_BANK1 = 0x000F
TBL_STATE_ACTIVE = 0x000F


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

        # stream frames, the first of which takes the set and every bank 1 table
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
    for hs in refused:
        t = Script(case, hs)
        t.ops = s.ops
        t.expect("CONFIG_ERRORS", 1)
        t.expect("STATUS", 0, STATUS_UNEXPECTED)
        t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * hs.head), 3 << (2 * hs.head))
    s.expect("CONFIG_ERRORS", 0)
    s.expect("STATUS", 0, STATUS_UNEXPECTED)
    s.expect_sup("SAFETY_STATUS", 0, 0x3FFF)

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


def check_steady_throughout(case, steady, refused, steady_frames):
    """The steady head must be inside its scene when each refused head starts and after the
    refused heads' frames, or the case does not show it running beside them."""
    probes = read_probes(case)["reg"]
    errors = 0
    tags = [f"steady_at_start_h{hs.head}" for hs in refused] + ["steady_after_frames"]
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


REFUSED_FLOWS = {
    "config_refused": flow_config_refused,
    "commit_refused_idle": flow_commit_refused_idle,
}
