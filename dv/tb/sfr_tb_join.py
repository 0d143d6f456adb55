"""Top-level flow of a second head joining a lone member of the rounds."""

from sfr_tb_flows import Batch, Script
from sfr_tb_four import IRQ_EVENTS, on
from sfr_tb_isolation import HEAD_RUN, STATUS_DRAIN_DONE, STATUS_DROPPED, STATUS_FATAL


def flow_join(case):
    """The lone head runs alone from the case's enable cycle, and the joining head is enabled
    at the case's join cycle, in both runs. The lone head's job bucket holds its second tile of
    a frame from the start until one write disables it, and only the cycle of that write
    differs: early in the faulted run, so both tiles go into one lone turn, which overdraws and
    leaves a debt when the other head joins, and inside the joining head's first turn in the
    baseline, so the lone turn takes one tile and leaves none."""
    lone = next(hs for hs in case.heads if hs.head == case.spec["faulty_head"])
    joining = [hs for hs in case.heads if hs is not lone]
    s = Script(case, lone)
    s.add("print programming both heads", f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    for hs in case.heads:
        s.add(*hs.program(case.regs))
    for hs in case.heads:
        on(case, s, hs).write("IRQ_ENABLE", IRQ_EVENTS)
    s.add(f"apb_w {s.sup('SAFETY_IRQ_ENABLE'):x} fff")

    # the lone head starts alone
    s.add(f"wait_until {case.spec['enable_cycle']}")
    s.enable(1 << lone.head)
    s.poll_head_state(HEAD_RUN, 20000)
    frames = case.spec["faulty_frames"]
    s.ring(f"ring_h{lone.head}_all.txt", frames)
    s.add(f"print head {lone.head} streaming alone")
    s.stream("f", frames, lone.cfg)

    # the release and the join, in cycle order
    bucket = case.regs.sup("JOB_BUCKET", lone.head)
    release = case.spec[f"{case.run}_release_cycle"]
    join = case.spec["join_cycle"]
    mask = sum(1 << hs.head for hs in case.heads)
    steps = [(release, [f"print releasing head {lone.head}'s job bucket",
                        f"apb_w {bucket:x} 0"]),
             (join, [f"print head {', '.join(str(hs.head) for hs in joining)} joining",
                     f"apb_w {s.sup('HEAD_ENABLE'):x} {mask:x}"])]
    good_frames = case.spec["good_frames"]
    for cycle, ops in sorted(steps):
        s.add(f"wait_until {cycle}", *ops)
        if cycle == join:
            for hs in joining:
                t = on(case, s, hs)
                t.poll_head_state(HEAD_RUN, 20000)
                t.ring(f"ring_h{hs.head}_all.txt", good_frames)
                t.stream("g", good_frames, hs.cfg)

    s.add(*[f"stream_wait {hs.head}" for hs in case.heads])
    s.add(*[f"ring_wait {hs.head}" for hs in case.heads])
    s.add("print checking that both heads ran clean")
    for hs in case.heads:
        t = on(case, s, hs)
        t.expect("STATUS", 0, STATUS_DROPPED | STATUS_FATAL | STATUS_DRAIN_DONE)
        t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * hs.head), 3 << (2 * hs.head))

    case.plan = [Batch(lone.head, "f", frames, lone.cfg, f"ring_h{lone.head}_all.txt", 0)]
    case.plan += [Batch(hs.head, "g", good_frames, hs.cfg, f"ring_h{hs.head}_all.txt", 0)
                  for hs in joining]
    case.frames_started = {lone.head: frames, **{hs.head: good_frames for hs in joining}}
    case.frames_done = dict(case.frames_started)
    case.drops_expected = {}
    return s.ops


JOIN_FLOWS = {
    "join": flow_join,
}
