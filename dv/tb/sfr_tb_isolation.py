"""Top-level isolation flows: one head faulted or flooding while another runs."""

from sfr_tb_flows import Batch, Script

CLOCK_PS = 2352

# transceiver fault kinds and the drop cause each one must give
FAULTS = {
    "chirp_start": (1, 0),
    "short_chirp": (2, 1),
    "link_error": (3, 3),
    "stall": (4, 4),
}

HEAD_IDLE = 0
HEAD_RUN = 1
HEAD_HALTED = 3
STATUS_DROPPED = 1 << 1
STATUS_DRAIN_DONE = 1 << 9
STATUS_FATAL = 1 << 10
STATUS_DRAIN_TIMEOUT = 1 << 11
STATUS_HEAD_FAULTS = STATUS_DROPPED | STATUS_DRAIN_DONE | STATUS_FATAL | STATUS_DRAIN_TIMEOUT


def safety_bits(head):
    """Fatal and drain-timeout bits of one head in SAFETY_STATUS."""
    return (1 << head) | (1 << (4 + head))


def address(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def start_both(case, good, faulty, enable_faulty=True):
    """Program both heads and start them, the faulty head only when asked."""
    s = Script(case, good)
    s.add("print programming both heads", f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    s.add(*good.program(case.regs))
    s.add(*faulty.program(case.regs))
    mask = (1 << good.head) | ((1 << faulty.head) if enable_faulty else 0)
    s.enable(mask)
    s.poll_head_state(HEAD_RUN, 20000)
    if enable_faulty:
        s.add(f"apb_poll {s.sup('HEAD_STATE'):x} {HEAD_RUN << (2 * faulty.head):x} "
              f"{3 << (2 * faulty.head):x} 20000")
    return s


def expect_good_head_clean(s, good):
    """The running head saw no drop, no fatal error and no drain."""
    s.expect("STATUS", 0, STATUS_HEAD_FAULTS)
    s.expect_sup("SAFETY_STATUS", 0, safety_bits(good.head))
    s.expect_sup("HEAD_STATE", HEAD_RUN << (2 * good.head), 3 << (2 * good.head))


def flow_isolation_markers(case):
    """Stream faults on the faulty head, frame by frame, while the good head runs."""
    good, faulty = case.heads[0], case.heads[1]
    s = start_both(case, good, faulty)
    t = Script(case, faulty)
    t.ops = s.ops
    good_frames = case.spec.get("good_frames", 6)
    sequence = case.spec["faulty_sequence"]
    kept = [i for i, item in enumerate(sequence)
            if not item.get("fault") or not item.get("dropped", True)]

    s.ring("ring_h0_all.txt", good_frames)
    t.ring("ring_h1_all.txt", 0)
    s.add("print streaming the good head")
    s.stream("b0", good_frames, good.cfg)

    drops = {}
    case.plan = [Batch(good.head, "b0", good_frames, good.cfg, "ring_h0_all.txt", 0)]
    for i, item in enumerate(sequence):
        name = f"f{i}"
        fault = item.get("fault")
        scene = case.out / f"scene_h{faulty.head}_{name}.txt"
        if fault:
            kind, cause = FAULTS[fault]
            t.add(f"print head {faulty.head} frame {i}: {fault} {item.get('value', '')} at beat "
                  f"{item['beat']}")
            scene.write_text(faulty.scene_text(1, faulty.cfg,
                                               fault=(0, kind, item["beat"], item.get("value", 0))))
        else:
            t.add(f"print head {faulty.head} frame {i}: good")
            scene.write_text(faulty.scene_text(1, faulty.cfg))
        t.add(f"stream {faulty.head} {scene} {case.out / f'beats_h{faulty.head}_{name}.txt'}",
              f"stream_wait {faulty.head}")
        if i in kept:
            case.plan.append(Batch(faulty.head, name, 1, faulty.cfg, "ring_h1_all.txt", i))
            t.add(f"ring_start {faulty.head} {kept.index(i) + 1}", f"ring_wait {faulty.head}")
            continue
        drops[cause] = drops.get(cause, 0) + 1

        # The dropped frame's range writes are never read, so the next frame in the slot may
        # write them again. Release the cube check once both slots are free.
        t.poll("STATE", HEAD_RUN, 0x1FF, 20000)
        t.add(f"cube_forget {faulty.cube_base[0]:x} {faulty.cube_base[1] + faulty.cube_span:x}")

        # count the drop under its own cause at once, and no other
        t.add(f"apb_poll {t.addr('DROP_COUNT', cause):x} {drops[cause]:x} ffffffff 20000")
        for other in range(7):
            t.add(f"apb_r {t.addr('DROP_COUNT', other):x} {drops.get(other, 0):x} ffffffff")
        t.expect("STATUS", STATUS_DROPPED, STATUS_DROPPED | STATUS_FATAL)
        t.write("STATUS", STATUS_DROPPED)

    s.add(f"stream_wait {good.head}", f"ring_wait {good.head}", f"ring_wait {faulty.head}")
    s.add("print checking that the good head saw nothing of the faults")
    expect_good_head_clean(s, good)
    t.expect("STATUS", 0, STATUS_FATAL | STATUS_DRAIN_DONE)
    t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * faulty.head), 3 << (2 * faulty.head))

    case.frames_started = {good.head: good_frames, faulty.head: len(sequence)}
    case.frames_done = {good.head: good_frames, faulty.head: len(kept)}
    case.drops_expected = {faulty.head: drops}
    return s.ops


def flow_isolation_slverr(case):
    """SLVERR inside the faulty head's cube: fatal, drained, halted, then restarted."""
    good, faulty = case.heads[0], case.heads[1]
    s = start_both(case, good, faulty)
    t = Script(case, faulty)
    t.ops = s.ops
    good_frames = case.spec.get("good_frames", 4)
    errors = [(address(lo), address(hi), resp) for lo, hi, resp in case.spec["fault_mem_errors"]]
    for lo, hi, _ in errors:
        inside = faulty.cube_base[0] <= lo <= hi < faulty.cube_base[0] + faulty.cube_span
        if not inside:
            raise ValueError(f"error range {lo:x}..{hi:x} is not inside head {faulty.head}'s "
                             f"cube buffer 0")

    s.ring("ring_h0_all.txt", good_frames)
    t.ring("ring_h1_fault.txt", 1000000)
    for lo, hi, resp in errors:
        s.add(f"mem_error {lo:x} {hi:x} {resp}")
    s.add("print streaming the good head and one frame into the faulty cube")
    s.stream("b0", good_frames, good.cfg)
    t.stream("a0", 1, faulty.cfg)

    # the bus error makes the head fatal, and it drains into HALTED
    t.poll_head_state(HEAD_HALTED, 100000)
    t.add(f"stream_wait {faulty.head}", "wait 200")
    t.add(f"axi_quiet {faulty.head} 1")
    t.expect_sup("SAFETY_STATUS", 1 << faulty.head, safety_bits(faulty.head) | safety_bits(good.head))
    t.expect("STATUS", STATUS_FATAL | STATUS_DRAIN_DONE,
             STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_DRAIN_TIMEOUT)
    t.expect("STATE", HEAD_HALTED, 0xFF)
    s.add("print good head after the other head's fatal error")
    expect_good_head_clean(s, good)

    # software restarts the faulty head with the error injection removed
    t.add("print soft reset of the halted head, then a good frame")
    t.write("CONTROL", 1)
    t.poll_head_state(HEAD_IDLE, 100000)
    t.add(f"apb_w {t.sup('SAFETY_STATUS'):x} {1 << faulty.head:x}")
    t.expect_sup("SAFETY_STATUS", 0, safety_bits(faulty.head))
    t.write("STATUS", STATUS_FATAL | STATUS_DRAIN_DONE)
    t.expect("STATUS", 0, STATUS_FATAL | STATUS_DRAIN_DONE)
    t.add("mem_error_clear",
          f"cube_forget {faulty.cube_base[0]:x} {faulty.cube_base[1] + faulty.cube_span:x}")
    t.add(f"ring_next {faulty.head} {case.out / 'ring_h1_good.txt'}", f"ring_start {faulty.head} 1")
    t.add(f"axi_quiet {faulty.head} 0")
    t.enable((1 << good.head) | (1 << faulty.head))
    t.poll_head_state(HEAD_RUN, 20000)
    t.stream("g0", 1, faulty.cfg)
    t.add(f"stream_wait {faulty.head}", f"ring_wait {faulty.head}")
    s.add(f"stream_wait {good.head}", f"ring_wait {good.head}")
    s.add("print checking that the good head saw nothing of the fault")
    expect_good_head_clean(s, good)

    case.plan = [
        Batch(good.head, "b0", good_frames, good.cfg, "ring_h0_all.txt", 0),
        Batch(faulty.head, "a0", 1, faulty.cfg, "ring_h1_fault.txt", 0, aborted=True),
        Batch(faulty.head, "g0", 1, faulty.cfg, "ring_h1_good.txt", 0),
    ]
    case.frames_started = {good.head: good_frames, faulty.head: 2}
    case.frames_done = {good.head: good_frames, faulty.head: 1}
    case.drops_expected = {}
    return s.ops


def flow_isolation_flood(case):
    """The faulty head streams back to back into a ring nobody reads. The good head's frames
    are timed alone first and then during the flood."""
    good, faulty = case.heads[0], case.heads[1]
    s = start_both(case, good, faulty, enable_faulty=False)
    t = Script(case, faulty)
    t.ops = s.ops
    alone = case.spec.get("alone_frames", 2)
    flooded = case.spec.get("flooded_frames", 2)
    flood = case.spec.get("flood", {"rate_msps": 0, "gap_percent": 0, "frame_gap": 0})

    s.add("print good head alone")
    s.ring("ring_h0_alone.txt", alone)
    s.stream("alone", alone, good.cfg)
    s.add(f"stream_wait {good.head}", f"ring_wait {good.head}")

    # start the flood, let it fill the faulty head's ring and buffers, then time the good head
    t.add("print faulty head flooding with its ring never read")
    t.enable((1 << good.head) | (1 << faulty.head))
    t.poll_head_state(HEAD_RUN, 20000)
    # the flooding head's dropped frames leave unread range data that later frames rewrite
    t.add(f"cube_ignore {faulty.cube_base[0]:x} {faulty.cube_base[1] + faulty.cube_span:x}")
    scene = case.out / f"scene_h{faulty.head}_flood.txt"
    scene.write_text(faulty.scene_text(case.spec.get("flood_frames", 60), faulty.cfg, stream=flood))
    t.add(f"stream {faulty.head} {scene} {case.out / f'beats_h{faulty.head}_flood.txt'}")
    t.add(f"wait {case.spec.get('flood_lead_cycles', 20000)}")
    s.add("print good head during the flood")
    s.add(f"ring_next {good.head} {case.out / 'ring_h0_flooded.txt'}", f"ring_start {good.head} {flooded}")
    s.stream("flooded", flooded, good.cfg)
    s.add(f"stream_wait {good.head}", f"ring_wait {good.head}")
    t.add(f"stream_abort {faulty.head}")
    s.add("print checking that the good head saw nothing of the flood")
    expect_good_head_clean(s, good)
    for name in ("FRAMES_STARTED", "FRAMES_DONE", "RING_DROPS", "SUMMARY_DROPS", "STATE"):
        t.add(f"apb_probe flood_{name.lower()} {t.addr(name):x}")
    for cause in range(7):
        t.add(f"apb_probe flood_drop{cause} {t.addr('DROP_COUNT', cause):x}")

    case.plan = [
        Batch(good.head, "alone", alone, good.cfg, "ring_h0_alone.txt", 0),
        Batch(good.head, "flooded", flooded, good.cfg, "ring_h0_flooded.txt", alone),
    ]
    case.frames_started = {good.head: alone + flooded}
    case.frames_done = {good.head: alone + flooded}
    case.drops_expected = {}
    case.unchecked_heads = {faulty.head}
    case.plan_checks.append(lambda: check_flood_latency(case, good.head, alone, flooded))
    return s.ops


def read_latency(case):
    """Frame end times and summary times per head from the testbench's latency log."""
    ends = {}
    summaries = {}
    path = case.out / "latency.txt"
    if not path.exists():
        return None
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields[0] == "end" and len(fields) == 3:
            ends.setdefault(int(fields[1]), []).append(int(fields[2]))
        elif fields[0] == "summary" and len(fields) == 4:
            summaries.setdefault(int(fields[1]), {})[int(fields[2])] = int(fields[3])
        else:
            raise ValueError(f"unparsed latency line: {line}")
    return ends, summaries


def head_latency(case, head):
    """One head's frame end times and its summary times by frame, or None without a log."""
    log = read_latency(case)
    if log is None:
        case.log("  latency: no latency log")
        return None
    ends, summaries = log
    return ends.get(head, []), summaries.get(head, {})


def check_flood_latency(case, head, alone, flooded):
    """Print the good head's latency from frame end to summary, alone and during the flood."""
    latency = head_latency(case, head)
    if latency is None:
        return 1
    ends, summaries = latency
    if len(ends) != alone + flooded:
        case.log(f"  latency: {len(ends)} frame ends of head {head}, expected {alone + flooded}")
        return 1
    cycles = []
    for frame, end in enumerate(ends):
        if frame not in summaries:
            case.log(f"  latency: no summary of head {head} frame {frame}")
            return 1
        cycles.append((summaries[frame] - end) / CLOCK_PS)
    before = cycles[:alone]
    during = cycles[alone:]
    case.log(f"  latency of head {head} alone: {', '.join(f'{c:.0f}' for c in before)} cycles")
    case.log(f"  latency of head {head} during the flood: {', '.join(f'{c:.0f}' for c in during)} "
             f"cycles")
    worst_before = max(before)
    worst_during = max(during)
    growth = 100.0 * (worst_during - worst_before) / worst_before
    verdict = "within" if growth <= 5.0 else "above"
    case.log(f"  latency growth of the worst frame: {growth:+.1f} % ({verdict} the requirement's "
             f"5 %, measured only and not a pass condition)")
    probes = {}
    path = case.out / "probes.txt"
    for line in path.read_text().splitlines() if path.exists() else []:
        fields = line.split()
        if fields and fields[0] == "reg" and fields[1].startswith("flood_"):
            probes[fields[1][len("flood_"):]] = int(fields[3], 16)
    case.log("  flooding head: " + ", ".join(f"{k} {v:#x}" if k == "state" else f"{k} {v}"
                                              for k, v in probes.items()))
    return check_flood_accounting(case, probes)


def check_flood_accounting(case, probes):
    """Every frame start of the flooding head is either accepted or dropped with cause 6."""
    path = case.out / f"beats_h{case.heads[1].head}_flood.txt"
    if not path.exists() or "frames_started" not in probes or "drop6" not in probes:
        case.log("  flood accounting: no beat log or counter probes of the flooding head")
        return 1
    starts = 0
    with open(path) as f:
        for line in f:
            starts += int(line.split()[0], 16) & 1
    counted = probes["frames_started"] + probes["drop6"]
    case.log(f"  flooding head: {starts} frame starts sent, {probes['frames_started']} accepted "
             f"and {probes['drop6']} refused for want of a slot")
    if counted != starts:
        case.log(f"  flood accounting: {starts - counted} frame starts neither accepted nor "
                 f"dropped with cause 6")
        return 1
    return 0


ISOLATION_FLOWS = {
    "isolation_markers": flow_isolation_markers,
    "isolation_stall": flow_isolation_markers,
    "isolation_slverr": flow_isolation_slverr,
    "isolation_flood": flow_isolation_flood,
}
