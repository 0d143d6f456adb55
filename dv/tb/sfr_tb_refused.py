"""Refused commit of an invalid set while another head runs."""

from sfr_tb_flows import STATE_COMMIT_PENDING, Batch, Script, mixed, with_settings

STATUS_CONFIG_ERROR = 1 << 2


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


REFUSED_FLOWS = {
    "config_refused": flow_config_refused,
}
