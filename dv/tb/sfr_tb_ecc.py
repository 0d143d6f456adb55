"""Top-level SECDED flows: single and double errors injected into head and shared RAMs."""

from sfr_model.chain import process_frame
from sfr_tb_flows import Batch, Script, read_probes
from sfr_tb_four import RESP_DECERR, STATUS_LATE, on, read_trace, start_all
from sfr_tb_isolation import (CLOCK_PS, HEAD_HALTED, HEAD_RUN, STATUS_DRAIN_DONE,
                              STATUS_DRAIN_TIMEOUT, STATUS_DROPPED, STATUS_FATAL,
                              expect_good_head_clean)

# RAM groups of shared state (interface specification, SECDED), every other group a head's
SHARED_GROUPS = (3, 4, 5, 6, 8, 12, 14, 16, 17)

# ECC_STATUS bits
ECC_CORRECTED = 1 << 0
ECC_HEAD = 1 << 1
ECC_SHARED = 1 << 2
ECC_CAPTURED = 1 << 3
ECC_STATUS_MASK = 0xF

# ECC_FIRST fields
FIRST_RAM_SHIFT = 16
FIRST_RAM_MASK = 0x3F
FIRST_UNCORRECTABLE = 1 << 24
FIRST_HEAD_SHIFT = 25
FIRST_SHARED = 1 << 28

# ECC_INJECT bits
INJECT_ONE = 1 << 12
INJECT_TWO = 1 << 13
INJECT_READ = 1 << 14
INJECT_DATA_PAIR = 1 << 15
INJECT_DISARM = 0

# SAFETY_STATUS bits
SAFETY_ECC_SHARED = 1 << 12
SAFETY_ECC_CORRECTED = 1 << 13
SAFETY_MASK = 0x3FFF

STATUS_ECC_FATAL = 1 << 14
STATUS_ERRORS = STATUS_DROPPED | STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_DRAIN_TIMEOUT \
    | STATUS_ECC_FATAL


def is_shared(ram):
    return ram in SHARED_GROUPS


def first_fields(value):
    return {
        "address": value & 0xFFFF,
        "ram": (value >> FIRST_RAM_SHIFT) & FIRST_RAM_MASK,
        "uncorrectable": (value >> 24) & 1,
        "head": (value >> FIRST_HEAD_SHIFT) & 3,
        "shared": (value >> 28) & 1,
    }


def describe_first(value):
    f = first_fields(value)
    return (f"{value:08x} (RAM {f['ram']}, address {f['address']:#x}, head {f['head']}, "
            f"uncorrectable {f['uncorrectable']}, shared {f['shared']})")


def probe_sup(s, tag, name):
    s.add(f"apb_probe {tag} {s.sup(name):x}")


def probe_ecc(s, tag):
    for name in ("ECC_STATUS", "ECC_FIRST", "ECC_COUNT", "SAFETY_STATUS"):
        probe_sup(s, f"{tag}_{name.lower()}", name)


def inject_word(ram, head, bits):
    # a shared group arms every copy whatever the head field holds
    return ram | (head << 8) | bits


def inject_in_frame(s, hs, frame, ram, bits):
    """Arm the injection once the head's frame has started, so it lands inside the frame."""
    s.add(f"apb_poll {s.regs.head(hs.head, 'FRAMES_STARTED'):x} {frame + 1:x} ffffffff 200000")
    s.add(f"apb_w {s.sup('ECC_INJECT'):x} {inject_word(ram, hs.head, bits):x}")


class EccCheck:
    """Checks of the ECC registers, read from the probes after the simulation."""

    def __init__(self, case):
        self.case = case
        self.errors = 0
        self.probes = None

    def value(self, tag):
        if self.probes is None:
            self.probes = read_probes(self.case)["reg"]
        if tag not in self.probes:
            self.fail(f"no probe {tag}")
            return None
        return self.probes[tag]

    def fail(self, message):
        self.case.log(f"  ECC: {message}")
        self.errors += 1

    def equal(self, label, got, want, mask=0xFFFFFFFF):
        if got is None:
            return
        if got & mask != want & mask:
            self.fail(f"{label} reads {got:#010x}, expected {want & mask:#010x} under {mask:#010x}")
        else:
            self.case.log(f"  {label} reads {got:#010x} as expected")

    def first(self, tag, ram, head, uncorrectable):
        """ECC_FIRST of one capture: RAM index, the uncorrectable flag, the head of a head RAM
        and the shared flag of shared state. The word address is not predicted."""
        got = self.value(tag)
        if got is None:
            return
        want = {"ram": ram, "uncorrectable": int(uncorrectable), "shared": int(is_shared(ram))}
        if not is_shared(ram):
            want["head"] = head
        fields = first_fields(got)
        wrong = [k for k, v in want.items() if fields[k] != v]
        reserved = got & ~(0xFFFF | (FIRST_RAM_MASK << FIRST_RAM_SHIFT) | FIRST_UNCORRECTABLE
                           | (3 << FIRST_HEAD_SHIFT) | FIRST_SHARED)
        if wrong or reserved:
            self.fail(f"{tag} reads {describe_first(got)}, expected " + ", ".join(
                f"{k} {v}" for k, v in want.items()))
        else:
            self.case.log(f"  {tag}: {describe_first(got)} as expected")

    def count(self, label, before_tag, after_tag, corrected, uncorrected):
        """Each count either stays, or advances by at least one. One injection counts once per
        copy and per read of the word, so no upper bound is predicted."""
        before = self.value(before_tag)
        after = self.value(after_tag)
        if before is None or after is None:
            return
        moved = {"corrected": (after & 0xFFFF) - (before & 0xFFFF),
                 "uncorrectable": (after >> 16) - (before >> 16)}
        self.case.log(f"  {label}: ECC_COUNT {before:#010x} to {after:#010x}, corrected "
                      f"+{moved['corrected']}, uncorrectable +{moved['uncorrectable']}")
        for name, advances in (("corrected", corrected), ("uncorrectable", uncorrected)):
            if advances and moved[name] < 1:
                self.fail(f"{label}: the {name} count did not advance")
            if not advances and moved[name] != 0:
                self.fail(f"{label}: the {name} count moved by {moved[name]}, expected no change")


# single-bit errors during frames


def flow_ecc_single(case):
    """One head streams a frame per injection. Each injection flips one bit in a head RAM or in
    shared state while the frame runs, and the records must stay exact. A step without re-arming
    keeps the earlier capture."""
    hs = case.heads[0]
    s = start_all(case)
    s.add(f"apb_w {s.sup('SAFETY_IRQ_ENABLE'):x} {SAFETY_MASK:x}")
    steps = case.spec["injections"]
    ring = f"ring_h{hs.head}_all.txt"
    s.ring(ring, 0)
    probe_ecc(s, "reset")
    case.plan = []

    for i, step in enumerate(steps):
        ram = step["ram"]
        rearm = step.get("rearm", True)
        owner = "shared state" if is_shared(ram) else f"head {hs.head}"
        if i and rearm:
            s.add("print arming the capture again")
            s.add(f"apb_w {s.sup('ECC_STATUS'):x} {ECC_CAPTURED | ECC_CORRECTED:x}")
            s.expect_sup("ECC_STATUS", 0, ECC_STATUS_MASK)
            s.expect_sup("ECC_FIRST", 0)
        elif i:
            s.add("print leaving the capture as it is")
            s.add(f"apb_w {s.sup('ECC_STATUS'):x} {ECC_CORRECTED:x}")
            s.expect_sup("ECC_STATUS", ECC_CAPTURED, ECC_STATUS_MASK)
        probe_sup(s, f"s{i}_before_ecc_count", "ECC_COUNT")

        side = "read" if step.get("read") else "write"
        s.add(f"print frame {i}: one flipped bit in RAM {ram} ({owner}) on the next {side}")
        s.stream(f"e{i}", 1, hs.cfg)
        inject_in_frame(s, hs, i, ram, INJECT_ONE | (INJECT_READ if step.get("read") else 0))
        s.add(f"stream_wait {hs.head}", f"ring_start {hs.head} {i + 1}", f"ring_wait {hs.head}",
              "wait 200")
        # disarm the copies this frame did not reach, so they cannot fire in the next one
        s.add(f"apb_w {s.sup('ECC_INJECT'):x} {INJECT_DISARM:x}")
        probe_ecc(s, f"s{i}")
        s.expect_sup("ECC_STATUS", ECC_CORRECTED | ECC_CAPTURED, ECC_STATUS_MASK)
        s.expect_sup("SAFETY_STATUS", SAFETY_ECC_CORRECTED, SAFETY_MASK)
        s.add("irq_safety_expect 1")
        s.expect_sup("HEAD_STATE", HEAD_RUN << (2 * hs.head), 3 << (2 * hs.head))
        s.expect("STATUS", 0, STATUS_ERRORS)

        # the safety line follows SAFETY_STATUS, not ECC_STATUS
        s.add(f"apb_w {s.sup('SAFETY_STATUS'):x} {SAFETY_ECC_CORRECTED:x}")
        s.expect_sup("SAFETY_STATUS", 0, SAFETY_MASK)
        s.add("irq_safety_expect 0")
        case.plan.append(Batch(hs.head, f"e{i}", 1, hs.cfg, ring, i))

    case.frames_started = {hs.head: len(steps)}
    case.frames_done = {hs.head: len(steps)}
    case.drops_expected = {}
    case.plan_checks.append(lambda: check_single(case, hs, steps))
    return s.ops


def check_single(case, hs, steps):
    c = EccCheck(case)
    c.equal("ECC_STATUS after reset", c.value("reset_ecc_status"), 0)
    c.equal("ECC_FIRST after reset", c.value("reset_ecc_first"), 0)
    c.equal("ECC_COUNT after reset", c.value("reset_ecc_count"), 0)
    captured = None
    for i, step in enumerate(steps):
        ram = step["ram"]
        if step.get("rearm", True) or captured is None:
            c.first(f"s{i}_ecc_first", ram, hs.head, False)
            captured = c.value(f"s{i}_ecc_first")
        else:
            got = c.value(f"s{i}_ecc_first")
            if got is not None and captured is not None and got != captured:
                c.fail(f"step {i}: ECC_FIRST changed to {describe_first(got)} without re-arming, "
                       f"held {describe_first(captured)}")
            elif got is not None:
                case.log(f"  s{i}_ecc_first: still {describe_first(got)} without re-arming")
        c.count(f"step {i} (RAM {ram})", f"s{i}_before_ecc_count", f"s{i}_ecc_count", True, False)
    return c.errors


# double-bit error in one head's RAM, against a baseline


def flow_ecc_head(case):
    """Four heads run. In the faulted run two check bits of a word in one RAM of the faulty head
    are flipped during its first frame. The baseline writes ECC_INJECT with no flip bit set,
    which has no effect, so the two scripts differ only in that bit."""
    faulty = next(hs for hs in case.heads if hs.head == case.spec["faulty_head"])
    good = [hs for hs in case.heads if hs is not faulty]
    faulted = case.run == "fault"
    ram = case.spec["ram"]
    good_frames = case.spec["good_frames"]
    faulty_frames = case.spec.get("faulty_frames", 1)
    h = faulty.head
    s = start_all(case)
    t = on(case, s, faulty)
    s.add(f"apb_w {s.sup('SAFETY_IRQ_ENABLE'):x} {SAFETY_MASK:x}")

    for hs in good:
        on(case, s, hs).ring(f"ring_h{hs.head}_all.txt", good_frames)
    case.plan = [Batch(hs.head, "g", good_frames, hs.cfg, f"ring_h{hs.head}_all.txt", 0)
                 for hs in good]
    case.frames_started = {hs.head: good_frames for hs in case.heads}
    case.frames_done = {hs.head: good_frames for hs in case.heads}
    case.drops_expected = {}

    s.add("print streaming the other heads")
    for hs in good:
        on(case, s, hs).stream("g", good_frames, hs.cfg)
    if faulted:
        t.add(f"print head {h} frames, two flipped check bits in RAM {ram} during the first")
    else:
        t.add(f"print head {h} frames, ECC_INJECT written with no flip bit")
        t.ring(f"ring_h{h}_all.txt", faulty_frames)
        case.plan.append(Batch(h, "f", faulty_frames, faulty.cfg, f"ring_h{h}_all.txt", 0))
        case.frames_started[h] = faulty_frames
        case.frames_done[h] = faulty_frames
    t.stream("f", faulty_frames, faulty.cfg)
    inject_in_frame(t, faulty, 0, ram, INJECT_TWO if faulted else 0)
    if faulted:
        t.poll_head_state(HEAD_HALTED, 150000)

    s.add(*[f"stream_wait {hs.head}" for hs in good])
    s.add(*[f"ring_wait {hs.head}" for hs in good])
    t.add(f"stream_wait {h}")
    if not faulted:
        t.add(f"ring_wait {h}")

    s.add("print checking that the other heads saw nothing of it")
    for hs in good:
        expect_good_head_clean(on(case, s, hs), hs)
        on(case, s, hs).expect("STATUS", 0, STATUS_ECC_FATAL)
        s.add(f"irq_expect {hs.head} 0")
    probe_ecc(s, "end")
    t.probe("frames_done", "FRAMES_DONE")
    if faulted:
        # head-fatal: abort, drain, halt, with the ECC cause in STATUS bit 14
        t.add("wait 200", f"axi_quiet {h} 1")
        t.expect_sup("HEAD_STATE", HEAD_HALTED << (2 * h), 3 << (2 * h))
        t.expect("STATE", HEAD_HALTED, 0xFF)
        t.expect_sup("SAFETY_STATUS", 1 << h, SAFETY_MASK)
        t.expect("STATUS", STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_ECC_FATAL,
                 STATUS_FATAL | STATUS_DRAIN_DONE | STATUS_DRAIN_TIMEOUT | STATUS_ECC_FATAL)
        t.expect_sup("ECC_STATUS", ECC_HEAD | ECC_CAPTURED, ECC_STATUS_MASK)
        t.add(f"irq_expect {h} 1", "irq_safety_expect 1")

        # collect what the aborted frame left in the ring once the head is quiet
        aborted_ring = f"ring_h{h}_aborted.txt"
        t.add(f"ring {h} {faulty.ring_base:x} {faulty.ring_log2} {case.out / aborted_ring}",
              f"ring_start {h} 1", "wait 3000", f"ring_stop {h}")
        case.plan.append(Batch(h, "f", 1, faulty.cfg, aborted_ring, 0, aborted=True))
        case.unchecked_heads = {h}
        # later frame starts find the head draining (cause 6) or halted (not counted)
        for cause in range(6):
            t.add(f"apb_r {t.addr('DROP_COUNT', cause):x} 0 ffffffff")
    else:
        t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * h), 3 << (2 * h))
        t.expect("STATUS", 0, STATUS_ERRORS)
        t.add(f"irq_expect {h} 0", "irq_safety_expect 0")
    case.plan_checks.append(lambda: check_head(case, faulty, ram, faulted))
    return s.ops


def check_head(case, faulty, ram, faulted):
    c = EccCheck(case)
    if not faulted:
        # ECC_INJECT without a flip bit has no effect
        for name in ("status", "first", "count"):
            c.equal(f"baseline ECC_{name.upper()}", c.value(f"end_ecc_{name}"), 0)
        c.equal("baseline SAFETY_STATUS", c.value("end_safety_status"), 0, SAFETY_MASK)
        return c.errors
    c.first("end_ecc_first", ram, faulty.head, True)
    count = c.value("end_ecc_count")
    if count is not None:
        case.log(f"  ECC_COUNT {count:#010x}: corrected {count & 0xFFFF}, uncorrectable "
                 f"{count >> 16}")
        if count & 0xFFFF or not count >> 16:
            c.fail("expected no corrected error and at least one uncorrectable error")
    done = c.value("frames_done")
    if done is not None:
        case.log(f"  head {faulty.head}: FRAMES_DONE {done}")
    return c.errors


# double-bit errors in shared state


def flow_ecc_shared(case):
    """Every head streams one frame per injection. Each injection flips two check bits of a word
    in one shared RAM while the frames run. The safety line is raised, no head stops, and since
    a two-bit injection leaves the data as written, every record stays exact."""
    s = start_all(case)
    s.add(f"apb_w {s.sup('SAFETY_IRQ_ENABLE'):x} {SAFETY_MASK:x}")
    steps = case.spec["injections"]
    trigger = case.heads[0]
    case.plan = []
    for hs in case.heads:
        on(case, s, hs).ring(f"ring_h{hs.head}_all.txt", 0)
    probe_ecc(s, "reset")

    for i, step in enumerate(steps):
        ram = step["ram"]
        if i:
            s.add("print arming the capture again")
            s.add(f"apb_w {s.sup('ECC_STATUS'):x} {ECC_CAPTURED | ECC_SHARED:x}")
            s.expect_sup("ECC_STATUS", 0, ECC_STATUS_MASK)
            s.expect_sup("ECC_FIRST", 0)
        probe_sup(s, f"s{i}_before_ecc_count", "ECC_COUNT")
        s.add(f"print frame {i} of every head: two flipped check bits in shared RAM {ram}")
        for hs in case.heads:
            on(case, s, hs).stream(f"e{i}", 1, hs.cfg)
        inject_in_frame(s, trigger, i, ram, INJECT_TWO)
        s.add(*[f"stream_wait {hs.head}" for hs in case.heads])
        for hs in case.heads:
            s.add(f"ring_start {hs.head} {i + 1}", f"ring_wait {hs.head}")
        s.add("wait 200")
        probe_ecc(s, f"s{i}")
        s.expect_sup("ECC_STATUS", ECC_SHARED | ECC_CAPTURED, ECC_STATUS_MASK)
        s.expect_sup("SAFETY_STATUS", SAFETY_ECC_SHARED, SAFETY_MASK)
        s.add("irq_safety_expect 1")
        for hs in case.heads:
            t = on(case, s, hs)
            t.expect_sup("HEAD_STATE", HEAD_RUN << (2 * hs.head), 3 << (2 * hs.head))
            t.expect("STATUS", 0, STATUS_ERRORS)
            s.add(f"irq_expect {hs.head} 0")
        s.add(f"apb_w {s.sup('SAFETY_STATUS'):x} {SAFETY_ECC_SHARED:x}")
        s.expect_sup("SAFETY_STATUS", 0, SAFETY_MASK)
        s.add("irq_safety_expect 0")
        for hs in case.heads:
            case.plan.append(Batch(hs.head, f"e{i}", 1, hs.cfg, f"ring_h{hs.head}_all.txt", i))

    case.frames_started = {hs.head: len(steps) for hs in case.heads}
    case.frames_done = dict(case.frames_started)
    case.drops_expected = {}
    case.plan_checks.append(lambda: check_shared(case, steps))
    return s.ops


def check_shared(case, steps):
    c = EccCheck(case)
    c.equal("ECC_COUNT after reset", c.value("reset_ecc_count"), 0)
    for i, step in enumerate(steps):
        c.first(f"s{i}_ecc_first", step["ram"], None, True)
        c.count(f"step {i} (RAM {step['ram']})", f"s{i}_before_ecc_count", f"s{i}_ecc_count",
                False, True)
    return c.errors


# double errors in the data bits of the write-data queues


def flow_ecc_framing(case):
    """One head streams frames in pairs. Before the first frame of a pair, a two-bit flip of
    data bits is armed on the next read of the cube writer's segment queue or of point
    output's beat buffer. The beat leaves as read inside a burst of its own length,
    the AXI and cube checkers stay quiet, the safety line rises, the head keeps running and the
    second frame of the pair is exact."""
    hs = case.heads[0]
    h = hs.head
    s = start_all(case)
    s.add(f"apb_w {s.sup('SAFETY_IRQ_ENABLE'):x} {SAFETY_MASK:x}")
    steps = case.spec["injections"]
    ring = f"ring_h{h}_all.txt"
    s.ring(ring, 0)
    probe_ecc(s, "reset")
    case.plan = []
    frames = []

    for i, step in enumerate(steps):
        ram = step["ram"]
        hit = 2 * i
        if i:
            s.add("print arming the capture again")
            s.add(f"apb_w {s.sup('ECC_STATUS'):x} {ECC_CAPTURED | ECC_SHARED:x}")
            s.expect_sup("ECC_STATUS", 0, ECC_STATUS_MASK)
        probe_sup(s, f"s{i}_before_ecc_count", "ECC_COUNT")
        s.add(f"print frame {hit}: two flipped data bits on the next read of shared RAM {ram}")
        s.add(f"apb_w {s.sup('ECC_INJECT'):x} "
              f"{inject_word(ram, h, INJECT_TWO | INJECT_READ | INJECT_DATA_PAIR):x}")
        s.stream(f"e{hit}", 1, hs.cfg)
        s.add(f"stream_wait {h}", f"ring_start {h} {hit + 1}", f"ring_wait {h}", "wait 200")
        probe_ecc(s, f"s{i}")
        s.expect_sup("ECC_STATUS", ECC_SHARED | ECC_CAPTURED, ECC_STATUS_MASK)
        s.expect_sup("SAFETY_STATUS", SAFETY_ECC_SHARED, SAFETY_MASK)
        s.add("irq_safety_expect 1")
        s.expect_sup("HEAD_STATE", HEAD_RUN << (2 * h), 3 << (2 * h))
        s.expect("STATUS", 0, STATUS_ERRORS)
        s.add(f"irq_expect {h} 0")
        s.add(f"apb_w {s.sup('SAFETY_STATUS'):x} {SAFETY_ECC_SHARED:x}")
        s.expect_sup("SAFETY_STATUS", 0, SAFETY_MASK)
        s.add("irq_safety_expect 0")
        s.add(f"apb_w {s.sup('ECC_INJECT'):x} {INJECT_DISARM:x}")

        s.add(f"print frame {hit + 1}: no injection, exact records expected")
        s.stream(f"e{hit + 1}", 1, hs.cfg)
        s.add(f"stream_wait {h}", f"ring_start {h} {hit + 2}", f"ring_wait {h}", "wait 200")
        probe_sup(s, f"s{i}_after_ecc_count", "ECC_COUNT")
        frames += [(f"e{hit}", ram), (f"e{hit + 1}", None)]

    case.frames_started = {h: len(frames)}
    case.frames_done = {h: len(frames)}
    case.drops_expected = {}
    case.plan_checks.append(lambda: check_framing(case, hs, steps, frames, ring))
    return s.ops


def split_frames(entries):
    """Cut ring entries after each summary record."""
    frames, current = [], []
    for word in entries:
        current.append(word)
        if word & 3 == 2:
            frames.append(current)
            current = []
    return frames, current


def check_framing(case, hs, steps, frames, ring):
    c = EccCheck(case)
    beats_to_frames, read_beats, read_ring, expected_entries, compare_entries = case.helpers
    for i, step in enumerate(steps):
        c.first(f"s{i}_ecc_first", step["ram"], None, True)
        before = c.value(f"s{i}_before_ecc_count")
        after = c.value(f"s{i}_ecc_count")
        clean = c.value(f"s{i}_after_ecc_count")
        if None not in (before, after, clean):
            case.log(f"  step {i} (RAM {step['ram']}): ECC_COUNT {before:#010x} to {after:#010x}, "
                     f"then {clean:#010x} after the clean frame")
            # one read-side flip of a one-copy group counts exactly once
            if after - before != 1 << 16:
                c.fail(f"step {i}: ECC_COUNT moved by {after - before:#x}, expected one "
                       f"uncorrectable read")
            if clean != after:
                c.fail(f"step {i}: ECC_COUNT moved during the clean frame")

    got, rest = split_frames(read_ring(case.out / ring))
    if rest or len(got) != len(frames):
        c.fail(f"ring holds {len(got)} frames and {len(rest)} entries after the last summary, "
               f"expected {len(frames)} frames")
    for f, ((name, ram), entries) in enumerate(zip(frames, got)):
        start = sum(len(g) for g in got[:f])
        logged, left = beats_to_frames(read_beats(case.out / f"beats_h{hs.head}_{name}.txt"), hs.cfg)
        if len(logged) != 1 or left:
            c.fail(f"frame {f}: {len(logged)} frames logged and {left} beats left over")
            continue
        res = process_frame(logged[0][0], logged[0][1], hs.cfg, head=hs.head, frame=f)
        want = expected_entries([res], 1 << hs.ring_log2, True)
        if ram is None:
            c.errors += compare_entries(f"frame {f} (clean)", entries, want)
            continue
        differ = sum(1 for a, b in zip(entries, want) if a != b) + abs(len(entries) - len(want))
        case.log(f"  frame {f} (RAM {ram}): {differ} of {len(want)} entries differ from the model")
        # The flip hits the first beat of the frame, in its lower half, which holds the
        # frame's first entry when that entry starts at an even ring index
        if ram == 16:
            first_even = start % 2 == 0
            if len(entries) != len(want) or differ != int(first_even) \
                    or (first_even and entries[0] == want[0]):
                c.fail(f"frame {f}: starts at ring entry {start}, so exactly "
                       f"{int(first_even)} entry (its first) must differ, {differ} do")
            else:
                case.log(f"  frame {f}: starts at ring entry {start}, the entries differ as "
                         f"expected")
    return c.errors



# bus error on the first gathers after reset

TB_FIRST_EDGE_PS = 1176
CLIENT_DOPPLER = 1
CLIENT_ANGLE = 2
AXI_B = 3
BEAT_BYTES = 32
BURST_BEATS = 16
PAGE_BYTES = 4096
STATUS_FRAME_DONE = 1 << 0


def first_tile(hs):
    """First and last byte of tile 0 of cube buffer 0."""
    cfg = hs.cfg
    first = hs.cube_base[0]
    return first, first + cfg.tile_rows * cfg.n_chirps * cfg.num_rx * 4 - 1


def vc_beats(cfg):
    """32-byte beats of one tile's VC region."""
    return -(-cfg.tile_rows * cfg.dprime * cfg.n_vc * 4 // BEAT_BYTES)


def flow_ecc_gather_abort(case):
    """The faulty head's first gathers after reset are answered with DECERR, so the head aborts
    while its later items may still be issuing bursts into gather slots that no beat has written.
    No read of such a word may count or report an ECC event: the ECC registers, SAFETY_STATUS
    bits 12 and 13 and the safety line stay clear. The head drains and halts, and the other
    heads' records match the model."""
    faulty = next(hs for hs in case.heads if hs.head == case.spec["faulty_head"])
    good = [hs for hs in case.heads if hs is not faulty]
    h = faulty.head
    good_frames = case.spec["good_frames"]
    writebacks = vc_beats(faulty.cfg) // BURST_BEATS
    low, high = first_tile(faulty)
    s = start_all(case)
    t = on(case, s, faulty)

    # Enable only the ECC bits on the safety line, so that the head's own fatal bit leaves it low.
    # Both bits are sticky, so reading them clear at the end shows that the line never rose.
    s.add(f"apb_w {s.sup('SAFETY_IRQ_ENABLE'):x} {SAFETY_ECC_SHARED | SAFETY_ECC_CORRECTED:x}")
    probe_ecc(s, "reset")
    s.add("axi_mark")

    # Place the error once tile 0 is written back, so the head's first gather read meets it
    t.add(f"print head {h} frame, DECERR on tile 0 after its write-back")
    t.stream("f", 1, faulty.cfg)
    t.add(f"axi_wait {h} {CLIENT_DOPPLER} {AXI_B} {writebacks}",
          f"mem_error {low:x} {high:x} {RESP_DECERR}",
          f"print DECERR placed over {low:x} to {high:x}")

    # Start the other heads once the fault is armed, so their items never use the fresh slots
    s.add("print streaming the other heads")
    for hs in good:
        g = on(case, s, hs)
        g.ring(f"ring_h{hs.head}_all.txt", good_frames)
        g.stream("g", good_frames, hs.cfg)

    # Wait for the faulty head to halt
    t.poll_head_state(HEAD_HALTED, 200000)
    t.add(f"stream_wait {h}", "wait 200", f"axi_quiet {h} 1")
    t.expect_sup("HEAD_STATE", HEAD_HALTED << (2 * h), 3 << (2 * h))
    t.expect("STATE", HEAD_HALTED, 0xFF)
    t.expect("STATUS", STATUS_FATAL | STATUS_DRAIN_DONE,
             STATUS_ERRORS | STATUS_LATE | STATUS_FRAME_DONE)
    t.expect("FRAMES_DONE", 0)
    for cause in range(7):
        t.add(f"apb_r {t.addr('DROP_COUNT', cause):x} 0 ffffffff")
    t.expect_sup("SAFETY_STATUS", 1 << h, SAFETY_MASK)
    t.add(f"irq_expect {h} 1", "irq_safety_expect 0")
    probe_ecc(s, "halted")

    # Collect the aborted frame's records once the head is quiet
    aborted_ring = f"ring_h{h}_aborted.txt"
    t.add(f"ring {h} {faulty.ring_base:x} {faulty.ring_log2} {case.out / aborted_ring}",
          f"ring_start {h} 1", "wait 3000", f"ring_stop {h}")

    # Let the other heads finish
    s.add(*[f"stream_wait {hs.head}" for hs in good])
    s.add(*[f"ring_wait {hs.head}" for hs in good])
    s.add("print checking the other heads and the safety registers")
    for hs in good:
        g = on(case, s, hs)
        expect_good_head_clean(g, hs)
        g.expect("STATUS", 0, STATUS_ECC_FATAL)
        s.add(f"irq_expect {hs.head} 0")
    t.expect_sup("SAFETY_STATUS", 1 << h, SAFETY_MASK)
    s.add("irq_safety_expect 0")
    probe_ecc(s, "end")

    case.plan = [Batch(hs.head, "g", good_frames, hs.cfg, f"ring_h{hs.head}_all.txt", 0)
                 for hs in good]
    case.plan.append(Batch(h, "f", 1, faulty.cfg, aborted_ring, 0, aborted=True))
    case.frames_started = {hs.head: good_frames for hs in good}
    case.frames_done = dict(case.frames_started)
    case.unchecked_heads = {h}
    case.plan_checks.append(lambda: check_gather_abort(case, faulty, writebacks, low, high))
    return s.ops


def placement_cycle(case):
    """Cycle of the clock edge at which the script placed the error, from its print."""
    path = case.out / "sim.log"
    for line in path.read_text().splitlines() if path.exists() else []:
        if "TB: DECERR placed" in line:
            return (int(line.split()[0]) - TB_FIRST_EDGE_PS) // CLOCK_PS
    return None


def read_requests(case):
    """Every AR of the run with its cycle, ID, address and length, from the AXI trace and the
    memory's read log, which list the same requests in the same order."""
    path = case.out / "ar.txt"
    events = read_trace(case)
    if events is None or not path.exists():
        raise ValueError("no AXI trace or read log")
    trace = [e for e in events if e[0] == "ar"]
    logged = [line.split() for line in path.read_text().splitlines() if line.strip()]
    if len(trace) != len(logged):
        raise ValueError(f"{len(trace)} reads in the trace and {len(logged)} in the read log")
    reads = []
    for (_, cycle, ident, length), fields in zip(trace, logged):
        client, head, addr, logged_length = int(fields[0]), int(fields[1]), int(fields[2], 16), \
            int(fields[3])
        if ident != (client << 2 | head) or length != logged_length:
            raise ValueError(f"read at cycle {cycle} differs between the trace and the read log")
        reads.append((cycle, client, head, addr, length))
    return reads


def cell_bursts(cfg, base, cell):
    """Bursts that gather one cell: its channels' beats cut at 16 beats and at 4 KB."""
    rows = cfg.tile_rows
    r, d = cell.range_bin, cell.dprime
    first = base + (r // rows) * rows * cfg.n_chirps * cfg.num_rx * 4 \
        + ((r % rows) * cfg.dprime + d) * cfg.n_vc * 4
    start = first // BEAT_BYTES * BEAT_BYTES
    end = first + cfg.n_vc * 4
    bursts = []
    while start < end:
        beats = min(BURST_BEATS, -(-(end - start) // BEAT_BYTES),
                    (PAGE_BYTES - start % PAGE_BYTES) // BEAT_BYTES)
        bursts.append(start)
        start += beats * BEAT_BYTES
    return bursts


def check_gather_abort(case, faulty, writebacks, low, high):
    """The ECC registers after the halt and at the end, then the stimulus itself: tile 0's
    write-back is the first writebacks bursts of the head's Doppler engine, the error was placed
    before the head's first gather read, which lies in the error range, and no Doppler read of
    the head reached the range after it. The gathers issued per item are printed."""
    c = EccCheck(case)
    for tag in ("halted", "end"):
        c.equal(f"ECC_STATUS at {tag}", c.value(f"{tag}_ecc_status"), 0, ECC_STATUS_MASK)
        c.equal(f"ECC_FIRST at {tag}", c.value(f"{tag}_ecc_first"), 0)
        c.equal(f"ECC_COUNT at {tag}", c.value(f"{tag}_ecc_count"), 0)
        c.equal(f"SAFETY_STATUS at {tag}", c.value(f"{tag}_safety_status"), 1 << faulty.head,
                SAFETY_MASK)
    errors = c.errors
    h = faulty.head
    cfg = faulty.cfg

    # Check that tile 0's write-back ends with the head's writebacks-th Doppler write
    events = read_trace(case)
    if events is None:
        case.log("  stimulus: no AXI trace")
        return errors + 1
    writes = [e[3] + 1 for e in events if e[0] == "aw" and e[2] == (CLIENT_DOPPLER << 2 | h)]
    beats = sum(writes[:writebacks])
    case.log(f"  head {h}: its first {writebacks} Doppler writes carry {beats} beats, tile 0's VC "
             f"region is {vc_beats(cfg)}")
    if beats != vc_beats(cfg):
        errors += 1

    # Check the first gather read against the error
    placed = placement_cycle(case)
    if placed is None:
        case.log("  stimulus: no placement of the error in the run log")
        return errors + 1
    reads = read_requests(case)
    gathers = [r for r in reads if r[1] == CLIENT_ANGLE and r[2] == h]
    early = [r for r in gathers if r[0] <= placed]
    late_doppler = [r for r in reads if r[1] == CLIENT_DOPPLER and r[2] == h and r[0] >= placed
                    and r[3] <= high and r[3] + (r[4] + 1) * BEAT_BYTES > low]
    case.log(f"  error placed at cycle {placed}, head {h}'s first gather read at cycle "
             f"{gathers[0][0] if gathers else None}, {len(gathers)} gather reads in all")
    if early or not gathers or not low <= gathers[0][3] <= high:
        case.log("  stimulus: the head's first gather read does not meet the error")
        errors += 1
    if late_doppler:
        case.log(f"  stimulus: {len(late_doppler)} Doppler reads of head {h} reach the error range")
        errors += 1

    # Print the bursts issued per item, in gather order
    beats_to_frames, read_beats = case.helpers[:2]
    logged, _ = beats_to_frames(read_beats(case.out / f"beats_h{h}_f.txt"), cfg)
    if not logged:
        case.log("  stimulus: no whole frame of the faulty head logged")
        return errors + 1
    res = process_frame(logged[0][0], logged[0][1], cfg, head=h, frame=0)
    issued = {r[3] for r in gathers}
    for n, cell in enumerate(res.cells[:8]):
        bursts = cell_bursts(cfg, faulty.cube_base[0], cell)
        done = sum(1 for b in bursts if b in issued)
        case.log(f"  item {n} (r={cell.range_bin}, d'={cell.dprime}): {done} of {len(bursts)} "
                 f"bursts issued")
    return errors


ECC_FLOWS = {
    "ecc_framing": flow_ecc_framing,
    "ecc_single": flow_ecc_single,
    "ecc_head": flow_ecc_head,
    "ecc_shared": flow_ecc_shared,
    "ecc_gather_abort": flow_ecc_gather_abort,
}
