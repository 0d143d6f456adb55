"""Top-level flows for the slot-ownership cases: a frame-end marker before the last fence,
a second frame during the first frame's last writes, and both slots busy at a frame start."""

from sfr_tb_flows import Batch, Script, read_probes

SLOT_FREE = 0
SLOT_FILLING = 1
SLOT_WRITTEN = 2
SLOT_TRANSFORMING = 3
DROP_NO_SLOT = 6
CLIENT_DOPPLER = 1


def slot_states(state):
    return [(state >> 2) & 7, (state >> 5) & 7]


def start_head(case, hs):
    s = Script(case, hs)
    s.add("print programming the head", f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    s.add(*hs.program(case.regs))
    s.enable(1 << hs.head)
    s.poll_head_state(1, 20000)
    return s


def flow_marker_fence(case):
    """A frame whose last tile holds no target, with the Doppler write responses held back,
    so that the frame-end marker reaches the angle engine before the last tile's fence."""
    hs = case.heads[0]
    frames = case.spec.get("frames", 2)
    s = start_head(case, hs)
    last_tile = (hs.cfg.n // hs.cfg.tile_rows - 1) * hs.cfg.tile_rows
    far = [t["range"] for t in hs.spec.get("targets", []) if t["range"] >= last_tile - 2]
    if far or hs.cfg.n // hs.cfg.tile_rows < 2:
        raise ValueError("the scene needs two tiles or more and no target near the last tile")
    s.ring("ring_h0.txt", frames)
    s.add("print streaming with slow Doppler write responses")
    s.stream("b0", frames, hs.cfg)
    s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}")
    case.plan = [Batch(hs.head, "b0", frames, hs.cfg, "ring_h0.txt", 0)]
    case.frames_started = {hs.head: frames}
    case.frames_done = {hs.head: frames}
    return s.ops


def flow_second_frame(case):
    """The next frame starts, with another N_rx, while the responses of the first frame's
    last segments are still outstanding."""
    hs = case.heads[0]
    s = start_head(case, hs)
    set_a, set_b = hs.sets["A"], hs.sets["B"]
    if set_a.num_rx == set_b.num_rx:
        raise ValueError("the two sets must differ in N_rx")
    s.ring("ring_h0.txt", 2)
    s.add("print streaming the first frame")
    s.stream("b0", 1, set_a)
    s.poll("FRAMES_STARTED", 1)
    s.add("print committing the second set during the first frame")
    s.add(*hs.pending(case.regs, set_b))
    s.add(*hs.tables(case.regs, 0, set_b, which=(2, 3)))
    s.write("COMMIT", 0xC1)
    s.add(f"stream_wait {hs.head}")
    s.stream("b1", 1, set_b)
    s.poll("FRAMES_STARTED", 2, limit=20000)
    s.probe("second_start", "STATE")
    s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}")
    case.plan = [Batch(hs.head, "b0", 1, set_a, "ring_h0.txt", 0),
                 Batch(hs.head, "b1", 1, set_b, "ring_h0.txt", 1)]
    case.frames_started = {hs.head: 2}
    case.frames_done = {hs.head: 2}
    case.plan_checks.append(lambda: check_first_still_filling(case))
    return s.ops


def check_first_still_filling(case):
    """The first frame's slot must still be FILLING when the second frame has started."""
    state = read_probes(case)["reg"].get("second_start")
    if state is None:
        case.log("  overlap: no STATE probe at the second frame start")
        return 1
    slots = slot_states(state)
    case.log(f"  slots at the second frame start: {slots[0]} and {slots[1]}")
    if slots.count(SLOT_FILLING) != 2:
        case.log("  overlap: the first frame was no longer FILLING, so its last writes were done")
        return 1
    return 0


def flow_both_slots(case):
    """Back-to-back frames on a slow Doppler engine: the second frame is written while the
    first still has tiles left, and the third finds no free slot and is dropped whole. A
    frame sent once the first has finished uses the freed slot."""
    hs = case.heads[0]
    s = start_head(case, hs)
    s.ring("ring_h0.txt", 3)
    s.add("print streaming three frames back to back")
    s.stream("b0", 3, hs.cfg)
    s.add(f"apb_poll {s.addr('DROP_COUNT', DROP_NO_SLOT):x} 1 ffffffff 2000000")
    s.probe("third_start", "STATE")
    s.add(f"stream_wait {hs.head}")
    s.poll("FRAMES_DONE", 1, limit=2000000)
    s.add("print streaming a frame into the freed slot")
    s.stream("b1", 1, hs.cfg)
    s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}")
    case.plan = [Batch(hs.head, "b0", 2, hs.cfg, "ring_h0.txt", 0, logged=3),
                 Batch(hs.head, "b1", 1, hs.cfg, "ring_h0.txt", 3)]
    case.frames_started = {hs.head: 3}
    case.frames_done = {hs.head: 3}
    case.drops_expected = {hs.head: {DROP_NO_SLOT: 1}}
    case.plan_checks.append(lambda: check_third_start(case))
    case.plan_checks.append(lambda: check_tile_order(case, hs, [0, 1, 0]))
    return s.ops


def check_third_start(case):
    """At the drop, one slot is written and waits while the other transforms."""
    state = read_probes(case)["reg"].get("third_start")
    if state is None:
        case.log("  no STATE probe at the third frame's drop")
        return 1
    slots = slot_states(state)
    case.log(f"  slots after the third frame's drop: {slots[0]} and {slots[1]}")
    if sorted(slots) != [SLOT_WRITTEN, SLOT_TRANSFORMING]:
        case.log("  expected one slot WRITTEN and the other TRANSFORMING")
        return 1
    return 0


def check_tile_order(case, hs, buffers):
    """Doppler reads of the head come in one run per frame, in the given cube buffers."""
    path = case.out / "ar.txt"
    if not path.exists():
        case.log("  no read log")
        return 1
    runs = []
    for line in path.read_text().splitlines():
        client, head, addr, _, _ = line.split()
        if int(client) != CLIENT_DOPPLER or int(head) != hs.head:
            continue
        addr = int(addr, 16)
        index = [i for i, base in enumerate(hs.cube_base) if base <= addr < base + hs.cube_span]
        if len(index) != 1:
            case.log(f"  Doppler read at {addr:#x} outside both cube buffers")
            return 1
        if not runs or runs[-1] != index[0]:
            runs.append(index[0])
    case.log(f"  Doppler reads by cube buffer, in runs: {runs}")
    if runs != buffers:
        case.log(f"  expected the runs {buffers}, one per frame, with no tile of a later frame "
                 "before the last tile of an earlier one")
        return 1
    return 0


OWNERSHIP_FLOWS = {
    "marker_fence": flow_marker_fence,
    "second_frame": flow_second_frame,
    "both_slots": flow_both_slots,
}
