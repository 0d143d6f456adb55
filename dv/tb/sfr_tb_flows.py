"""Top-level flows for configuration sets, table banks, the APB reset and head soft resets."""

import copy
from dataclasses import dataclass, field

from sfr_model.chain import process_frame, range_stage
from sfr_model.records import describe

STATE_COMMIT_PENDING = 0x100
COMMIT_MASK = 0xF1
TBL_SEL_MASK = 0x3FF7
DRAIN_DONE = 1 << 9
DROP_LINK = 3
# frame dropped, configuration error, drain done, fatal, drain timeout
STATUS_UNEXPECTED = (1 << 1) | (1 << 2) | (1 << 9) | (1 << 10) | (1 << 11)

AXI_KINDS = ("ar", "r", "aw", "b")
AXI_CLIENTS = ("cube", "doppler", "angle", "output")


def bits(*ranges):
    mask = 0
    for high, low in ranges:
        mask |= ((1 << (high - low + 1)) - 1) << low
    return mask


# stored fields of the pending registers (interface specification, Head page)
PENDING_MASK = {
    "GEOMETRY": bits((3, 0), (7, 4), (12, 8), (19, 16), (22, 20)),
    "TX_BAND_LO": bits((31, 0)),
    "TX_BAND_HI": bits((15, 0)),
    "FRONT": bits((0, 0), (1, 1), (7, 4), (31, 16)),
    "INTF_THRESHOLD": bits((15, 0), (23, 16), (31, 24)),
    "SCALE_RD": bits((9, 0), (24, 16)),
    "SCALE_ANGLE": bits((5, 0), (11, 8), (19, 16)),
    "CFAR": bits((1, 0), (2, 2), (3, 3), (6, 4), (10, 8), (14, 12), (18, 16), (25, 20), (31, 26)),
    "CFAR_ALPHA": bits((31, 0)),
    "ANGLE": bits((2, 0), (6, 4)),
    "POINT_LIMIT": bits((12, 0)),
    "DEADLINE": bits((31, 0)),
    "CUBE0_LO": bits((31, 0)),
    "CUBE0_HI": bits((7, 0)),
    "CUBE1_LO": bits((31, 0)),
    "CUBE1_HI": bits((7, 0)),
}


def lowest_bit(mask):
    return mask & -mask


@dataclass
class Batch:
    """Frames of one head sent from one scene, and how the check treats them."""
    head: int
    name: str
    frames: int
    cfg: object
    ring: str
    frame_base: int = 0
    aborted: bool = False
    alternatives: list = field(default_factory=list)
    logged: int = 0


def mixed(base, tables_from, tables):
    """A copy of a set whose named tables come from another set."""
    cfg = copy.deepcopy(base)
    for name in tables:
        setattr(cfg, name, copy.deepcopy(getattr(tables_from, name)))
    return cfg


def with_settings(base, settings_from, names):
    cfg = copy.deepcopy(base)
    for name in names:
        setattr(cfg, name, getattr(settings_from, name))
    return cfg


class Script:
    """APB script steps of one head, with register names from the C header."""

    def __init__(self, case, hs):
        self.case = case
        self.hs = hs
        self.h = hs.head
        self.regs = case.regs
        self.ops = []

    def addr(self, name, index=None):
        return self.regs.head(self.h, name, index)

    def sup(self, name, index=None):
        return self.regs.sup(name, index)

    def add(self, *ops):
        self.ops.extend(ops)

    def write(self, name, value, refused=False):
        op = "apb_we" if refused else "apb_w"
        self.add(f"{op} {self.addr(name):x} {value & 0xFFFFFFFF:x}")

    def expect(self, name, value, mask=0xFFFFFFFF, index=None):
        self.add(f"apb_r {self.addr(name, index):x} {value & mask:x} {mask:x}")

    def expect_sup(self, name, value, mask=0xFFFFFFFF, index=None):
        self.add(f"apb_r {self.sup(name, index):x} {value & mask:x} {mask:x}")

    def poll(self, name, value, mask=0xFFFFFFFF, limit=200000):
        self.add(f"apb_poll {self.addr(name):x} {value:x} {mask:x} {limit}")

    def poll_head_state(self, state, limit=200000):
        self.add(f"apb_poll {self.sup('HEAD_STATE'):x} {state << (2 * self.h):x} "
                 f"{3 << (2 * self.h):x} {limit}")

    def probe(self, tag, name):
        self.add(f"apb_probe {tag} {self.addr(name):x}")

    def enable(self, mask):
        self.add(f"apb_w {self.sup('HEAD_ENABLE'):x} {mask:x}")

    def ring(self, path, target):
        hs = self.hs
        self.add(f"ring {self.h} {hs.ring_base:x} {hs.ring_log2} {self.case.out / path}",
                 f"ring_start {self.h} {target}")

    def stream(self, name, frames, cfg, targets=None, link_error_beat=None, pacing=None):
        scene = self.case.out / f"scene_h{self.h}_{name}.txt"
        scene.write_text(self.hs.scene_text(frames, cfg, targets, link_error_beat,
                                            stream=pacing))
        self.add(f"stream {self.h} {scene} {self.case.out / f'beats_h{self.h}_{name}.txt'}")


def job_costs(cfg):
    """Byte costs of a set's Doppler tile, angle cell and frame-end marker in the job bucket."""
    tile = 32 * (cfg.tile_rows * cfg.n_chirps * cfg.num_rx // 8
                 + -(-cfg.tile_rows * cfg.dprime * cfg.num_tx * cfg.num_rx // 8))
    cell = 32 * -(-(4 * cfg.num_tx * cfg.num_rx + 28) // 32) + 16
    return tile, cell, 16


# flows


def flow_commit_lock(case):
    """Commit lock: pending registers and TBL_DATA refused from COMMIT until the set is taken."""
    hs = case.heads[0]
    s = Script(case, hs)
    set_a, set_b, set_c = hs.sets["A"], hs.sets["B"], hs.sets["C"]
    ring = "ring_h0_all.txt"
    s.add("print programming set A and committing it with every swap bit",
          f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    s.add(*hs.program(case.regs))

    # refused while the first commit waits for the enable
    s.add("print every pending register and TBL_DATA refused while set A is pending")
    s.expect("COMMIT", 0xF1, COMMIT_MASK)
    s.expect("STATE", STATE_COMMIT_PENDING, STATE_COMMIT_PENDING)
    s.write("TBL_SEL", 2 | (1 << 2))
    for name, value in hs.pending_values(set_a):
        s.write(name, value ^ lowest_bit(PENDING_MASK[name]), refused=True)
    s.write("TBL_DATA", 0x5A5A5A5A, refused=True)
    s.expect("TBL_SEL", 2 | (1 << 2), TBL_SEL_MASK)
    for name, value in hs.pending_values(set_a):
        s.expect(name, value, PENDING_MASK[name])

    # the enable takes set A, as the head has no active set
    s.add("print starting the head")
    s.enable(1 << hs.head)
    s.poll_head_state(1, 20000)
    s.ring(ring, 3)
    s.stream("b0", 1, set_a)
    s.poll("FRAMES_STARTED", 1)
    s.expect("STATE", 0, STATE_COMMIT_PENDING)
    s.expect("COMMIT", 0, COMMIT_MASK)

    # writes are taken again, then set B is committed
    s.add("print writing and committing set B")
    for name, value in hs.pending_values(set_b):
        s.write(name, value)
    for name, value in hs.pending_values(set_b):
        s.expect(name, value, PENDING_MASK[name])
    s.write("TBL_SEL", 2)
    s.write("TBL_DATA", 0x40000000)
    s.expect("TBL_SEL", 2 | (1 << 4), TBL_SEL_MASK)
    s.write("COMMIT", 0x01)
    s.expect("COMMIT", 0x01, COMMIT_MASK)
    s.expect("STATE", STATE_COMMIT_PENDING, STATE_COMMIT_PENDING)

    # set C is refused while B waits, and no frame start can come before the next scene
    s.add("print set C refused while set B is pending")
    for name, value in hs.pending_values(set_c):
        s.write(name, value, refused=True)
    s.write("TBL_DATA", 0x40000000, refused=True)
    s.expect("TBL_SEL", 2 | (1 << 4), TBL_SEL_MASK)
    for name, value in hs.pending_values(set_b):
        s.expect(name, value, PENDING_MASK[name])
    s.add(f"stream_wait {hs.head}")
    s.expect("STATE", STATE_COMMIT_PENDING, STATE_COMMIT_PENDING)

    # the next frame start takes set B, and set C is then written but never committed
    s.add("print streaming under set B, then writing set C without a commit")
    s.stream("b1", 2, set_b)
    s.poll("FRAMES_STARTED", 2)
    s.expect("STATE", 0, STATE_COMMIT_PENDING)
    for name, value in hs.pending_values(set_c):
        s.write(name, value)
    for name, value in hs.pending_values(set_c):
        s.expect(name, value, PENDING_MASK[name])
    s.write("TBL_DATA", 0x40000000)
    s.expect("TBL_SEL", 2 | (2 << 4), TBL_SEL_MASK)
    s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}")

    case.plan = [
        Batch(hs.head, "b0", 1, set_a, ring, 0, alternatives=[("set B", set_b)]),
        Batch(hs.head, "b1", 2, set_b, ring, 1,
              alternatives=[("set A", set_a), ("set C", set_c)]),
    ]
    case.frames_started = {hs.head: 3}
    case.frames_done = {hs.head: 3}
    return s.ops


def start_in_bank1(s, ring, frames):
    """Program the head's set A with every table in bank 1, commit it with every swap bit,
    start the head and its ring host."""
    s.add("print programming set A into bank 1 of every table and committing every swap",
          f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    s.add(*s.hs.program(s.case.regs))
    s.expect("TBL_STATE", 0x0F00, 0xFF0F)
    s.enable(1 << s.h)
    s.poll_head_state(1, 20000)
    s.ring(ring, frames)


def flow_table_swap(case):
    """Per-table swap: a commit without swap bits keeps every bank, a swap bit moves one table."""
    hs = case.heads[0]
    s = Script(case, hs)
    set_a, bank0, set_b = hs.sets["A"], hs.sets["T0"], hs.sets["B"]
    tables = ("range_window", "doppler_window", "calib", "geometry")
    b_bank0 = mixed(set_b, bank0, tables)
    b_calib0 = mixed(set_b, bank0, ("calib",))
    ring = "ring_h0_all.txt"

    start_in_bank1(s, ring, 3)
    s.stream("b0", 1, set_a)
    s.poll("FRAMES_STARTED", 1)

    # bank 1 is active everywhere, bank 0 is free
    s.add("print bank 1 active and refusing writes, bank 0 free")
    s.expect("TBL_STATE", 0xF00F, 0xFF0F)
    for table in range(4):
        s.write("TBL_SEL", table | (1 << 2))
        s.write("TBL_DATA", 0, refused=True)
        s.expect("TBL_SEL", table | (1 << 2), TBL_SEL_MASK)
    s.add(*hs.tables(case.regs, 0, bank0))
    s.expect("TBL_SEL", 3 | (bank0.n_vc << 4), TBL_SEL_MASK)

    # change two settings and commit with no swap bit
    s.add("print committing a new NCI shift and CFAR threshold with no swap bit")
    values = dict(hs.pending_values(set_b))
    for name in ("SCALE_ANGLE", "CFAR_ALPHA"):
        s.write(name, values[name])
    s.write("COMMIT", 0x01)
    s.expect("COMMIT", 0x01, COMMIT_MASK)
    s.add(f"stream_wait {hs.head}")
    s.stream("b1", 1, set_b)
    s.poll("FRAMES_STARTED", 2)
    s.expect("STATE", 0, STATE_COMMIT_PENDING)
    s.expect("TBL_STATE", 0xF00F, 0xFF0F)

    # swap the calibration table alone
    s.add("print committing with the calibration swap bit alone")
    s.write("COMMIT", 0x41)
    s.expect("COMMIT", 0x41, COMMIT_MASK)
    s.add(f"stream_wait {hs.head}")
    s.stream("b2", 1, b_calib0)
    s.poll("FRAMES_STARTED", 3)

    # bank 1 calibration is inactive but still used by the previous frame
    s.add("print bank 1 calibration busy while the previous frame is in flight")
    s.expect("TBL_STATE", 0xF40B, 0xFF0F)
    s.write("TBL_SEL", 2 | (1 << 2))
    s.write("TBL_DATA", 0, refused=True)
    s.expect("TBL_SEL", 2 | (1 << 2), TBL_SEL_MASK)
    s.probe("after_busy_write", "STATE")
    s.write("TBL_SEL", 2)
    s.write("TBL_DATA", 0, refused=True)
    s.expect("TBL_SEL", 2, TBL_SEL_MASK)
    s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}", "wait 2000")

    # bank 1 calibration is free once no frame uses it
    s.add("print bank 1 calibration free after the frames")
    s.expect("TBL_STATE", 0xB40B, 0xFF0F)
    s.write("TBL_SEL", 2 | (1 << 2))
    s.write("TBL_DATA", 0)
    s.expect("TBL_SEL", 2 | (1 << 2) | (1 << 4), TBL_SEL_MASK)

    case.plan = [
        Batch(hs.head, "b0", 1, set_a, ring, 0,
              alternatives=[("set A with the bank 0 tables", mixed(set_a, bank0, tables))]),
        Batch(hs.head, "b1", 1, set_b, ring, 1,
              alternatives=[("set B with the bank 0 tables", b_bank0), ("set A", set_a)]),
        Batch(hs.head, "b2", 1, b_calib0, ring, 2,
              alternatives=[("set B with every bank 1 table", set_b),
                            ("set B with every bank 0 table", b_bank0)]),
    ]
    case.frames_started = {hs.head: 3}
    case.frames_done = {hs.head: 3}
    case.plan_checks.append(lambda: check_in_flight(case, hs.head))
    return s.ops


def check_in_flight(case, head):
    """The refused write to bank 1 needs the frame before the swap still in flight after it."""
    state = read_probes(case)["reg"].get("after_busy_write")
    if state is None:
        case.log("  in flight: no STATE probe after the write to the bank in use")
        return 1
    slots = [(state >> 2) & 7, (state >> 5) & 7]
    case.log(f"  head {head} slots after the write to the bank in use: {slots[0]} and {slots[1]}")
    if 0 in slots:
        case.log("  in flight: a slot was free after the write, so the bank may have been free")
        return 1
    return 0


def flow_reconfig(case):
    """Use case 4: one head changes sizes, threshold and calibration between frames."""
    hs, other = case.heads[0], case.heads[1]
    s = Script(case, hs)
    t = Script(case, other)
    t.ops = s.ops
    set_a, set_b = hs.sets["A"], hs.sets["B"]
    old_frames = case.spec.get("old_frames", 3)
    new_frames = case.spec.get("new_frames", 3)
    other_frames = case.spec.get("other_frames", 3)
    settings = ("nci_shift", "range_alpha", "doppler_alpha")

    s.add("print programming both heads", f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    s.add(*hs.program(case.regs))
    s.add(*other.program(case.regs))
    s.enable((1 << hs.head) | (1 << other.head))
    s.poll_head_state(1, 20000)
    t.poll_head_state(1, 20000)
    s.ring("ring_h0_all.txt", old_frames + new_frames)
    t.ring("ring_h1_all.txt", other_frames)
    s.add("print streaming the old set on head 0 and a steady scene on head 1")
    t.stream("b0", other_frames, other.cfg)
    s.stream("b0", old_frames, set_a)

    # commit the new set while the last old frame streams
    s.poll("FRAMES_STARTED", old_frames)
    s.add("print committing the new set during the last old frame")
    s.add(*hs.pending(case.regs, set_b))
    s.add(*hs.tables(case.regs, 0, set_b, which=(0, 2)))
    s.write("COMMIT", 0x51)
    s.probe("commit_sent", "STATE")
    s.expect("STATE", STATE_COMMIT_PENDING, STATE_COMMIT_PENDING)
    s.add(f"stream_wait {hs.head}")
    s.stream("b1", new_frames, set_b)
    s.poll("FRAMES_STARTED", old_frames + 1)
    s.probe("switch", "STATE")
    s.expect("STATE", 0, STATE_COMMIT_PENDING)
    s.expect("TBL_STATE", 0xA50A, 0xAF0F)
    s.add(f"stream_wait {hs.head}", f"stream_wait {other.head}", f"ring_wait {hs.head}",
          f"ring_wait {other.head}")

    old_mixes = [("the old set with the new shift and thresholds", with_settings(set_a, set_b, settings)),
                 ("the old set with the new calibration", mixed(set_a, set_b, ("calib",))),
                 ("the old set with the new range window", mixed(set_a, set_b, ("range_window",)))]
    new_mixes = [("the new set with the old shift and thresholds", with_settings(set_b, set_a, settings)),
                 ("the new set with the old calibration", mixed(set_b, set_a, ("calib",)))]
    case.plan = [
        Batch(hs.head, "b0", old_frames, set_a, "ring_h0_all.txt", 0, alternatives=old_mixes),
        Batch(hs.head, "b1", new_frames, set_b, "ring_h0_all.txt", old_frames,
              alternatives=new_mixes),
        Batch(other.head, "b0", other_frames, other.cfg, "ring_h1_all.txt", 0),
    ]
    case.frames_started = {hs.head: old_frames + new_frames, other.head: other_frames}
    case.frames_done = dict(case.frames_started)
    case.plan_checks.append(lambda: check_overlap(case, hs.head))
    return s.ops


def check_overlap(case, head):
    """The last old frame must still be in flight when the first new frame starts."""
    probes = read_probes(case)
    state = probes["reg"].get("switch")
    if state is None:
        case.log("  overlap: no STATE probe at the switch")
        return 1
    slots = [(state >> 2) & 7, (state >> 5) & 7]
    case.log(f"  head {head} slots at the first new frame start: {slots[0]} and {slots[1]}")
    if 0 in slots:
        case.log("  overlap: the old frame had finished before the new set started, "
                 "so the scene does not test a switch with a frame in flight")
        return 1
    return 0


def expect_one_write_counted(s, position):
    """After a reset in mid-access: the TBL_DATA writes so far counted once each, nothing was
    invented, and the next write counts once. Returns the next table position."""
    s.expect("TBL_SEL", 2 | (position << 4), TBL_SEL_MASK)
    s.expect_sup("HEAD_STATE", 1, 0xFF)
    s.expect("STATE", 0, STATE_COMMIT_PENDING)
    s.expect("COMMIT", 0, COMMIT_MASK)
    s.expect("STATUS", 0, STATUS_UNEXPECTED)
    s.write("TBL_DATA", 0x40000000 + position)
    position += 1
    s.expect("TBL_SEL", 2 | (position << 4), TBL_SEL_MASK)
    return position


def start_frames(s, case, hs, frames):
    """Program the head, enable it and stream its frames into one ring, until the first has
    started."""
    s.add("print programming", f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    s.add(*hs.program(case.regs))
    s.enable(1 << hs.head)
    s.poll_head_state(1, 20000)
    s.ring("ring_h0_all.txt", frames)
    s.stream("b0", frames, hs.cfg)
    s.poll("FRAMES_STARTED", 1)


def flow_apb_reset_odd(case):
    """APB reset alone right after a TBL_DATA write, with both toggle parities."""
    hs = case.heads[0]
    s = Script(case, hs)
    frames = case.spec.get("frames", 3)
    start_frames(s, case, hs, frames)

    # each round ends on a table write, then resets the APB domain with the bus held
    position = 0
    for parity, cycles in ((0, 4), (1, 6)):
        s.add(f"print APB reset after a TBL_DATA write, request toggle {1 - parity}",
              "apb_lock")
        if position == 0:
            s.write("TBL_SEL", 2)
        s.add(f"apb_parity {parity}")
        s.write("TBL_DATA", 0x40000000 + position)
        position += 1
        s.add(f"apb_reset_first {cycles}")
        position = expect_one_write_counted(s, position)
        s.add("apb_unlock", f"wait {case.spec.get('round_gap', 4000)}")
    s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}")
    s.expect("STATUS", 0, STATUS_UNEXPECTED)

    case.plan = [Batch(hs.head, "b0", frames, hs.cfg, "ring_h0_all.txt", 0)]
    case.frames_started = {hs.head: frames}
    case.frames_done = {hs.head: frames}
    return s.ops


def flow_window_banks(case):
    """Range window banks of a reduced build: bank 0 written while bank 1 is active changes no
    frame until a commit with the range window's swap bit brings it in. Entries at and above
    the build's RANGE_FFT_SIZE are written too. The specification gives the table 1,024
    entries and says that entries at and above N are never read, and it refuses a TBL_DATA
    write only to a busy bank or while COMMIT is pending, so these writes complete normally,
    advance the entry address and must change no frame."""
    hs = case.heads[0]
    s = Script(case, hs)
    set_a, set_b = hs.sets["A"], hs.sets["B"]
    n = set_a.n
    spare = case.spec["spare_entries"]
    ring = "ring_all.txt"
    if set_a.range_window == set_b.range_window:
        raise ValueError("coefficients B must differ from coefficients A")

    # set A in bank 1 of every table, every swap bit
    start_in_bank1(s, ring, 3)
    s.add(f"cube_log {case.out / 'cube_b0.txt'}")
    s.stream("b0", 1, set_a)
    s.poll("FRAMES_STARTED", 1)
    s.expect("TBL_STATE", 0xF00F, 0xFF0F)
    s.add(f"stream_wait {hs.head}")
    s.poll("FRAMES_DONE", 1)

    # coefficients B into the free bank 0 of the range window
    s.add(f"print writing {n} range window coefficients B into bank 0 while bank 1 is active")
    s.expect("TBL_STATE", 0xF00F, 0xFF0F)
    s.write("TBL_SEL", 0)
    for word in set_b.range_window:
        s.write("TBL_DATA", word & 0xFFFF)
    s.expect("TBL_SEL", n << 4, TBL_SEL_MASK)
    s.expect("TBL_STATE", 0xF00F, 0xFF0F)
    s.expect("COMMIT", 0, COMMIT_MASK)

    # a frame with no commit keeps coefficients A
    s.add("print streaming a frame with no commit")
    s.add(f"cube_log {case.out / 'cube_b1.txt'}")
    s.stream("b1", 1, set_a)
    s.poll("FRAMES_STARTED", 2)
    s.expect("TBL_STATE", 0xF00F, 0xFF0F)
    s.add(f"stream_wait {hs.head}")
    s.poll("FRAMES_DONE", 2)

    # entries that the build does not hold, then the swap of the range window alone
    s.add("print writing bank 0 entries at and above the build's range FFT size")
    for group, first in enumerate(spare):
        s.write("TBL_SEL", first << 4)
        for k in range(4):
            s.write("TBL_DATA", (0x8000, 0x0000, 0xC000, 0x0001)[(group + k) % 4])
        if first + 4 < 1024:
            s.expect("TBL_SEL", (first + 4) << 4, TBL_SEL_MASK)
    s.add("print committing with the range window swap bit alone")
    s.write("COMMIT", 0x11)
    s.expect("COMMIT", 0x11, COMMIT_MASK)
    s.add(f"cube_log {case.out / 'cube_b2.txt'}")
    s.stream("b2", 1, set_b)
    s.poll("FRAMES_STARTED", 3)
    s.expect("STATE", 0, STATE_COMMIT_PENDING)
    s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}", "wait 2000")
    s.expect("TBL_STATE", 0xE10E, 0xFF0F)
    s.expect("STATUS", 0, STATUS_UNEXPECTED)

    case.plan = [
        Batch(hs.head, "b0", 1, set_a, ring, 0, alternatives=[("coefficients B", set_b)]),
        Batch(hs.head, "b1", 1, set_a, ring, 1, alternatives=[("coefficients B", set_b)]),
        Batch(hs.head, "b2", 1, set_b, ring, 2, alternatives=[("coefficients A", set_a)]),
    ]
    case.frames_started = {hs.head: 3}
    case.frames_done = {hs.head: 3}
    for batch in case.plan:
        case.plan_checks.append(lambda batch=batch: check_cube_range(case, hs, batch))
    return s.ops


def read_cube_words(path):
    """Cube words written by the cube writer, by byte address, the last write of each."""
    words = {}
    with open(path) as f:
        for line in f:
            addr, strb, data = line.split()
            addr, strb, data = int(addr, 16), int(strb, 16), int(data, 16)
            for w in range(8):
                if (strb >> (4 * w)) & 0xF:
                    words[addr + 4 * w] = (data >> (32 * w)) & 0xFFFFFFFF
    return words


def range_words(cfg, re, im, base):
    """Range data of one frame as the specification's memory layout places it."""
    x_re, x_im, _ = range_stage(re, im, cfg)
    rows = cfg.tile_rows
    tile_bytes = rows * cfg.n_chirps * cfg.num_rx * 4
    words = {}
    for c in range(cfg.n_chirps):
        for rx in range(cfg.num_rx):
            for r in range(cfg.n):
                addr = base + (r // rows) * tile_bytes + ((c * rows + r % rows) * cfg.num_rx + rx) * 4
                words[addr] = (int(x_re[c, rx, r]) & 0xFFFF) | ((int(x_im[c, rx, r]) & 0xFFFF) << 16)
    return words


def check_cube_range(case, hs, batch):
    """Every range sample of the batch's frame in the cube against the model, in the buffer
    that the frame wrote, and the alternative's coefficients must give other samples."""
    beats_to_frames, read_beats = case.helpers[:2]
    label = f"head {hs.head} {batch.name} cube"
    path = case.out / f"cube_{batch.name}.txt"
    if not path.exists():
        case.log(f"  {label}: no cube write log")
        return 1
    got = read_cube_words(path)
    frames, _ = beats_to_frames(read_beats(case.out / f"beats_h{hs.head}_{batch.name}.txt"),
                                batch.cfg)
    if len(frames) != 1:
        case.log(f"  {label}: {len(frames)} frames logged, expected 1")
        return 1
    re, im = frames[0]
    span = hs.cube_span
    used = [sum(1 for a in got if base <= a < base + span) for base in hs.cube_base]
    base = hs.cube_base[used.index(max(used))]
    want = range_words(batch.cfg, re, im, base)
    missing = sum(1 for a in want if a not in got)
    differ = [a for a in want if a in got and got[a] != want[a]]
    errors = 0
    if missing or differ:
        case.log(f"  {label}: {len(differ)} of {len(want)} range samples differ from the model "
                 f"and {missing} were not written (buffer {base:#x})")
        for a in differ[:4]:
            case.log(f"    address {a:#x}: got {got[a]:08x}, expected {want[a]:08x}")
        errors += 1
    else:
        case.log(f"  {label}: all {len(want)} range samples match the model (buffer {base:#x})")
    for name, alt in batch.alternatives:
        other = range_words(alt, re, im, base)
        unlike = sum(1 for a in want if other[a] != want[a])
        alike = sum(1 for a in other if got.get(a) == other[a])
        case.log(f"  {label}: {name} gives {unlike} other range samples, and {alike} written "
                 f"samples are those of {name}")
        if unlike == 0:
            case.log(f"  {label}: {name} gives the same cube, so the case cannot tell them apart")
            errors += 1
    return errors


def flow_apb_reset_first_cycle(case):
    """APB reset released at offsets inside the pclk cycle whose edge put the setup phase of a
    write or a read on the bus, while the head runs. Then core resets asserted while a write
    waits, each released inside the cycle of the next setup phase."""
    hs = case.heads[0]
    s = Script(case, hs)
    frames = case.spec.get("frames", 3)
    hold = case.spec.get("reset_cycles", 4)
    max_wait = case.spec["first_access_max_wait"]
    core_wait = case.spec["core_reset_max_wait"]
    table_data = s.addr("TBL_DATA")
    table_sel = s.addr("TBL_SEL")
    geometry = s.addr("GEOMETRY")
    sup_id = s.sup("ID")

    start_frames(s, case, hs, frames)

    # calibration bank 0 is free once the first frame has taken bank 1
    s.write("TBL_SEL", 2)
    position = 0
    for index, offset in enumerate(case.spec["release_offsets_ps"]):
        for kind in ("write", "read"):
            parity = (index + (kind == "read")) % 2
            s.add(f"print APB reset with the setup phase of a {kind} in the release cycle, "
                  f"request toggle {parity}", "apb_lock", f"apb_parity {parity}")
            if kind == "write":
                s.add(f"reset_access apb {hold} {offset} 1 {table_data:x} "
                      f"{0x40000000 + position:x} 0 {max_wait}")
                position += 1
            else:
                s.add(f"reset_access apb {hold} {offset} 0 {table_sel:x} "
                      f"{2 | (position << 4):x} {TBL_SEL_MASK:x} {max_wait}")

            position = expect_one_write_counted(s, position)
            s.add("apb_unlock", f"wait {case.spec.get('round_gap', 1500)}")
    s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}")
    s.expect("STATUS", 0, STATUS_UNEXPECTED)
    s.expect("FRAMES_STARTED", frames)
    s.expect("FRAMES_DONE", frames)
    for cause in range(7):
        s.add(f"apb_r {s.addr('DROP_COUNT', cause):x} 0 ffffffff")

    # core resets while a write waits, each access in reset ending in PSLVERR within the bound
    for index, (delay, offset) in enumerate(case.spec["core_resets_ps"]):
        value = 0x12345 + index
        selected = 2 | (1 << 2) | ((16 * index) << 4)
        s.add(f"core_reset_in_access {delay} 1 {geometry:x} {value:x} {core_wait}",
              f"apb_access 0 {sup_id:x} 0 0 1 {core_wait}",
              f"apb_access 1 {geometry:x} {value + 1:x} 0 1 {core_wait}")

        # the first access after the release: bank 1 is free after a core reset
        s.add(f"reset_access core {hold} {offset} 1 {table_sel:x} {selected:x} 0 {max_wait}")
        s.expect("TBL_SEL", selected, TBL_SEL_MASK)
        s.expect_sup("ID", 0x53465201)
        s.expect("GEOMETRY", 0)
        s.expect_sup("HEAD_STATE", 0, 0xFF)
        s.write("TBL_DATA", 0x40000000)
        s.expect("TBL_SEL", selected + (1 << 4), TBL_SEL_MASK)

    case.plan = [Batch(hs.head, "b0", frames, hs.cfg, "ring_h0_all.txt", 0)]
    case.frames_started = {hs.head: frames}
    case.frames_done = {hs.head: frames}
    # the core resets clear the counters that the final dump reads, so they are read above
    case.unchecked_heads = {hs.head}
    return s.ops


def tile_beats(cfg):
    return cfg.tile_rows * cfg.n_chirps * cfg.num_rx * 4 // 32


def flow_soft_reset(case):
    """Head soft reset at points of a multi-tile frame, each followed by a good frame."""
    hs = case.heads[0]
    s = Script(case, hs)
    cfg = hs.cfg
    points = case.spec["reset_points"]
    cube_low = hs.cube_base[0]
    cube_high = hs.cube_base[1] + hs.cube_span
    case.log(f"{case.name}: {cfg.n // cfg.tile_rows} tiles of {tile_beats(cfg)} read beats")

    s.add("print programming", f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    s.add(*hs.program(case.regs))
    s.enable(1 << hs.head)
    s.poll_head_state(1, 20000)
    s.ring("ring_h0_start.txt", 1)
    case.plan = []
    started = 0
    link_drops = 0
    for i, point in enumerate(points):
        name = point["name"]
        client = AXI_CLIENTS.index(point["client"])
        kind = AXI_KINDS.index(point["kind"])
        count = point.get("count", 0) + point.get("tiles", 0) * tile_beats(cfg)

        # a frame that the soft reset cuts
        s.add(f"print soft reset {name}: after {count} {point['client']} {point['kind']} "
              f"handshakes and {point.get('delay', 0)} cycles")
        s.add(f"ring_next {hs.head} {case.out / f'ring_h0_a{i}.txt'}", f"ring_start {hs.head} 1000000")
        s.add("axi_mark")
        s.stream(f"a{i}", 1, cfg)
        s.add(f"axi_wait {hs.head} {client} {kind} {count}")
        if point.get("delay", 0):
            s.add(f"wait {point['delay']}")
        s.add(f"apb_w_timed {name} {hs.head} {s.addr('CONTROL'):x} 1")
        if point.get("cut_stream"):
            s.add(f"stream_abort {hs.head}")

        # drain, then nothing of the head may move until it is started again
        s.poll_head_state(0, 100000)
        s.add(f"axi_quiet {hs.head} 1")
        s.expect("STATUS", DRAIN_DONE, DRAIN_DONE | (1 << 10) | (1 << 11))
        s.expect("STATE", 0, 0x1FF)
        s.expect_sup("SAFETY_STATUS", 0, 0x111 << hs.head)
        s.write("STATUS", DRAIN_DONE)
        s.expect("STATUS", 0, DRAIN_DONE)
        s.add(f"stream_wait {hs.head}", "wait 500")
        s.add(f"cube_forget {cube_low:x} {cube_high:x}")

        # frames that ingest drops until the slot's epoch is back where the cut tile had it
        s.add(f"ring_next {hs.head} {case.out / f'ring_h0_g{i}.txt'}", f"ring_start {hs.head} 1")
        s.add(f"axi_quiet {hs.head} 0")
        s.enable(1 << hs.head)
        s.poll_head_state(1, 20000)
        drops = point.get("drops_after", 0)
        if drops:
            s.add(f"print {drops} frames dropped on a link error in slot 0")
        for k in range(drops):
            s.stream(f"d{i}_{k}", 1, cfg, link_error_beat=point.get("link_error_beat", 8))
            s.add(f"apb_poll {s.addr('DROP_COUNT', DROP_LINK):x} {link_drops + k + 1:x} "
                  f"ffffffff 20000")
            s.add(f"stream_abort {hs.head}")
            s.poll("STATE", 0x001, 0x1FF, 20000)
        link_drops += drops

        # a good frame in the reused slot
        s.stream(f"g{i}", 1, cfg)
        s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}")
        case.plan.append(Batch(hs.head, f"a{i}", 1, cfg, f"ring_h0_a{i}.txt", 0, aborted=True))
        case.plan.append(Batch(hs.head, f"g{i}", 1, cfg, f"ring_h0_g{i}.txt", drops))
        started += 2 + drops
    s.add(f"ring_next {hs.head} {case.out / 'ring_h0_end.txt'}")
    case.frames_started = {hs.head: started}
    case.drops_expected = {hs.head: {DROP_LINK: link_drops}}
    case.frames_done = {hs.head: len(points)}
    case.plan_checks.append(lambda: check_reset_points(case, points))
    return s.ops


def check_reset_points(case, points):
    """Report where each soft reset landed and require one in the tile write-back window."""
    probes = read_probes(case)["axi"]
    cfg = case.heads[0].cfg
    beats = tile_beats(cfg)
    errors = 0
    in_window = 0
    for point in points:
        issue = probes.get(f"{point['name']}_issue")
        done = probes.get(f"{point['name']}_done")
        if issue is None or done is None:
            case.log(f"  reset {point['name']}: no traffic probe")
            errors += 1
            continue
        reads_issue = issue[4 * 1 + 1]
        reads_done = done[4 * 1 + 1]
        writebacks = done[4 * 1 + 2]
        gathers = done[4 * 2 + 0]
        cube_writes = done[4 * 0 + 2]
        case.log(f"  reset {point['name']}: cube write bursts {cube_writes}, Doppler read beats "
                 f"{reads_issue}..{reads_done} of {beats} per tile, Doppler write bursts "
                 f"{writebacks}, angle gathers {gathers}")
        if reads_issue >= beats and writebacks == 0:
            in_window += 1
    if in_window == 0:
        case.log("  no soft reset landed after a tile's last read beat and before its write-back")
        errors += 1
    else:
        case.log(f"  {in_window} soft resets landed between tile 0's last read beat and its "
                 f"write-back")
    return errors


# results


def read_probes(case):
    probes = {"reg": {}, "axi": {}}
    path = case.out / "probes.txt"
    if not path.exists():
        return probes
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "reg" and len(fields) == 4:
            probes["reg"][fields[1]] = int(fields[3], 16)
        elif fields[0] == "axi" and len(fields) == 2 + 4 * len(AXI_CLIENTS):
            probes["axi"][fields[1]] = [int(v) for v in fields[2:]]
        else:
            raise ValueError(f"unparsed probe line: {line}")
    return probes


def check_plan(case, helpers):
    """Compare every batch with the model under its own set, and prove the sets differ."""
    beats_to_frames, read_beats, read_ring, expected_entries, compare_entries = helpers
    errors = 0
    expected = {}
    for batch in case.plan:
        hs = next(x for x in case.heads if x.head == batch.head)
        label = f"head {batch.head} {batch.name}"
        beats_path = case.out / f"beats_h{batch.head}_{batch.name}.txt"
        if not beats_path.exists():
            case.log(f"  {label}: no beat log")
            errors += 1
            continue
        frames, rest = beats_to_frames(read_beats(beats_path), batch.cfg)
        if batch.aborted:
            errors += check_aborted(case, batch, frames, read_ring(case.out / batch.ring))
            continue
        # frames dropped whole at their start are logged but give no records
        logged = batch.logged or batch.frames
        if len(frames) != logged or rest:
            case.log(f"  {label}: {len(frames)} whole frames logged and {rest} beats left over, "
                     f"expected {logged} frames")
            errors += 1
        frames = frames[:batch.frames]
        results = []
        for i, (re, im) in enumerate(frames):
            res = process_frame(re, im, batch.cfg, head=batch.head, frame=batch.frame_base + i)
            results.append(res)
            case.log(f"  {label} frame {res.frame}: {len(res.cells)} points, excess {res.excess}")
        want = expected_entries(results, 1 << hs.ring_log2, True)
        expected.setdefault(batch.ring, []).extend(want)

        # a frame under another set must give other records, or the check proves nothing
        for name, alt in batch.alternatives:
            other = []
            for i, (re, im) in enumerate(frames):
                res = process_frame(re, im, alt, head=batch.head, frame=batch.frame_base + i)
                other.append(res)
            other_entries = expected_entries(other, 1 << hs.ring_log2, True)
            differ = sum(1 for a, b in zip(want, other_entries) if a != b) \
                + abs(len(want) - len(other_entries))
            if differ == 0:
                case.log(f"  {label}: {name} gives the same records, so the case cannot tell them apart")
                errors += 1
            else:
                case.log(f"  {label}: {name} gives {len(other_entries)} entries, {differ} "
                         f"unlike the {len(want)} expected")
    for ring, want in expected.items():
        got = read_ring(case.out / ring)
        errors += compare_entries(ring, got, want)
    errors += check_plan_counters(case)
    case.helpers = helpers
    for check in case.plan_checks:
        errors += check()
    return errors


def check_aborted(case, batch, frames, got):
    """An aborted frame writes no summary, and its records are a prefix of the model's."""
    label = f"head {batch.head} {batch.name}"
    summaries = [w for w in got if w & 3 == 2]
    points = [w for w in got if w & 3 == 1]
    errors = 0
    if summaries or len(points) != len(got):
        case.log(f"  {label}: aborted frame wrote {len(summaries)} summaries and "
                 f"{len(got) - len(points) - len(summaries)} other entries")
        for word in got:
            case.log(f"    {describe(word)}")
        errors += 1
    if not frames:
        if points:
            case.log(f"  {label}: {len(points)} records from a frame cut before its end")
            errors += 1
        else:
            case.log(f"  {label}: frame cut before its end, no records")
        return errors
    res = process_frame(frames[0][0], frames[0][1], batch.cfg, head=batch.head,
                        frame=batch.frame_base)
    if points != res.records[:len(points)]:
        case.log(f"  {label}: the aborted frame's records are not a prefix of the model's")
        for word in points[:8]:
            case.log(f"    got {describe(word)}")
        errors += 1
    else:
        case.log(f"  {label}: aborted frame wrote {len(points)} of its {len(res.records)} records")
    return errors


def check_plan_counters(case):
    path = case.out / "registers.txt"
    if not path.exists():
        case.log("  no register dump")
        return 1
    values = {}
    for line in path.read_text().splitlines():
        if line.strip():
            a, v = line.split()
            values[int(a, 16)] = int(v, 16)
    errors = 0
    drops = getattr(case, "drops_expected", {})
    unchecked = getattr(case, "unchecked_heads", set())
    for hs in case.heads:
        if hs.head in unchecked:
            case.log(f"  head {hs.head}: counters not checked, the case leaves them open")
            continue
        for cause in range(7):
            want = drops.get(hs.head, {}).get(cause, 0)
            v = values.get(case.regs.head(hs.head, "DROP_COUNT", cause))
            if v != want:
                case.log(f"  head {hs.head}: DROP_COUNT[{cause}] = {v}, expected {want}")
                errors += 1
        for name, want in (("FRAMES_STARTED", case.frames_started[hs.head]),
                           ("FRAMES_DONE", case.frames_done[hs.head])):
            v = values.get(case.regs.head(hs.head, name))
            if v != want:
                case.log(f"  head {hs.head}: {name} = {v}, expected {want}")
                errors += 1
    if errors == 0:
        case.log("  counters: frames started, done and dropped as sent")
    return errors


def register_checks(s, regs, table, build, page, name, index, kind, reset, fields, full):
    """Reset value, access type and refusals of one register, from the specification's table."""
    address = page(name, index)
    reset = build if reset == "build" else int(reset, 16)
    fields = int(fields, 16)
    s.add(f"apb_r {address:x} {reset:x} ffffffff")
    if not full:
        return
    if kind == "RO":
        s.add(f"apb_w {address:x} ffffffff", f"apb_r {address:x} {reset:x} ffffffff")
    elif kind == "RW":
        s.add(f"apb_w {address:x} ffffffff", f"apb_r {address:x} {fields:x} {fields:x}",
              f"apb_w {address:x} 0", f"apb_r {address:x} 0 ffffffff",
              f"apb_w {address:x} {reset:x}", f"apb_r {address:x} {reset:x} ffffffff")
    elif kind == "W1C":
        s.add(f"apb_w {address:x} ffffffff", f"apb_r {address:x} 0 ffffffff")
    elif kind in ("WO", "WO-RESET", "W1S-COMMIT", "RW-START", "W1S-LOCK"):
        # writing zero is the one write without a side effect
        s.add(f"apb_w {address:x} 0", f"apb_r {address:x} 0 ffffffff")
    elif kind == "WO-TABLE":
        # the active bank is busy after reset, so the refused write is checked with the tables
        pass
    elif kind == "RW-RING":
        s.add(f"apb_w {address:x} 10", f"apb_r {address:x} 10 {fields:x}",
              f"apb_we {address:x} 11", f"apb_we {address:x} 5", f"apb_r {address:x} 10 {fields:x}",
              f"apb_w {address:x} 6", f"apb_r {address:x} 6 {fields:x}",
              f"apb_we {address:x} 0", f"apb_r {address:x} 6 {fields:x}")
    else:
        raise ValueError(f"register {name}: unknown type {kind}")


def flow_registers(case):
    """Every register of the specification's table: reset value, access type, PSLVERR; ECC injection; one frame."""
    hs = case.heads[0]
    s = Script(case, hs)
    regs = case.regs
    frames = case.spec.get("frames", 1)
    build = case.spec["build_word"]
    table = case.spec["register_table"]
    heads = build & 0xF
    # the full access checks run on one head page, reset values on every page
    full_head = 1

    def sup_r(name, index, value, mask=0xFFFFFFFF):
        s.add(f"apb_r {regs.sup(name, index):x} {value & mask:x} {mask:x}")

    def sup_w(name, index, value, refused=False):
        op = "apb_we" if refused else "apb_w"
        s.add(f"{op} {regs.sup(name, index):x} {value & 0xFFFFFFFF:x}")

    s.add("print supervisor page: reset values and access types")
    for name, index, kind, reset, fields in table["supervisor"]:
        register_checks(s, regs, table, build, regs.sup, name, index, kind, reset, fields, True)

    s.add("print head pages: reset values and access types")
    for h in range(heads):
        for name, index, kind, reset, fields in table["head"]:
            register_checks(s, regs, table, build, lambda n, i, h=h: regs.head(h, n, i),
                            name, index, kind, reset, fields, h == full_head)

    s.add("print refused accesses")
    for offset in table["unmapped_supervisor"]:
        s.add(f"apb_re {int(offset, 16):x}", f"apb_we {int(offset, 16):x} ffffffff")
    for offset in table["unmapped_head"]:
        address = regs.head(full_head, "GEOMETRY") + int(offset, 16)
        s.add(f"apb_re {address:x}", f"apb_we {address:x} ffffffff")
    for h in range(heads, 7):
        address = regs.head(h, "GEOMETRY")
        s.add(f"apb_re {address:x}", f"apb_we {address:x} 0", f"apb_re {address + 0xFFC:x}")
    # the active bank of every table is busy, the other bank takes writes
    page = lambda n: regs.head(full_head, n)
    s.add(f"apb_we {page('TBL_DATA'):x} 1234",
          f"apb_w {page('TBL_SEL'):x} {(1 << 2) | (3 << 4) | 3:x}", f"apb_w {page('TBL_DATA'):x} 0",
          f"apb_r {page('TBL_SEL'):x} {(1 << 2) | (4 << 4) | 3:x} ffffffff",
          f"apb_w {page('TBL_SEL'):x} 0")

    s.add("print reset values and read-back")
    for h in range(4):
        sup_r("WEIGHT", h, 0x00010101)
    sup_w("WEIGHT", 2, 0x00030201)
    sup_r("WEIGHT", 2, 0x00030201)
    sup_w("WIN_BASE_LO", 3, 0x12345000)
    sup_w("WIN_SIZE_HI", 3, 0x1AB)
    sup_r("WIN_BASE_LO", 3, 0x12345000)
    sup_r("WIN_SIZE_HI", 3, 0xAB)
    s.add(f"apb_re {regs.sup('ID') + 0x1F0:x}", "apb_re 5000")

    s.add("print head page and enables")
    s.add(*hs.program(regs))
    s.enable(1 << hs.head)
    s.poll_head_state(1, 20000)
    s.expect_sup("HEAD_ENABLE", 1 << hs.head, 0xF)
    sup_w("WIN_BASE_LO", hs.head, 0, refused=True)
    s.add(f"apb_we {regs.head(hs.head, 'RING_SIZE'):x} {hs.ring_log2:x}")
    s.add(f"apb_we {regs.head(1, 'RING_SIZE'):x} 5")
    s.add(f"apb_w {regs.head(1, 'RING_SIZE'):x} 7")
    s.add(f"apb_r {regs.head(1, 'RING_SIZE'):x} 7 1f")
    # head 2 has no set, so its enable is refused and reported
    s.enable((1 << hs.head) | (1 << 2))
    s.expect_sup("HEAD_STATE", 1 << (2 * hs.head), 0xFF)
    s.expect_sup("SAFETY_STATUS", 1 << 10, 1 << 10)
    s.add(f"apb_w {regs.sup('SAFETY_STATUS'):x} {1 << 10:x}")
    s.expect_sup("SAFETY_STATUS", 0, 1 << 10)

    # one flipped bit in the first word of every chirp-buffer bank of the head, of
    # the head's record staging and of the shared beat buffer: each corrected and
    # counted once, and the records stay exact
    s.add("print single-bit ECC injection in the chirp buffers and point output")
    ram_cube_chirp, ram_output_stage, ram_output_beat = 2, 15, 16
    # eight chirp-buffer banks per head, one per 32-bit sample of a 256-bit beat
    banks = 8
    for ram in (ram_cube_chirp, ram_output_stage, ram_output_beat):
        s.add(f"apb_w {regs.sup('ECC_INJECT'):x} {ram | (hs.head << 8) | (1 << 12):x}")
    corrected = banks + 2

    s.add("print one frame with changed weights")
    s.ring("ring_h0_all.txt", frames)
    s.stream("b0", frames, hs.cfg)
    s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}")

    s.add("print ECC status after the frame")
    s.expect_sup("ECC_STATUS", 0x9)
    s.expect_sup("ECC_COUNT", corrected)
    s.expect_sup("ECC_FIRST", ram_cube_chirp << 16 | hs.head << 25, 0x173F0000)
    s.expect_sup("SAFETY_STATUS", 1 << 13, 0x3FFF)
    s.expect_sup("HEAD_STATE", 1 << (2 * hs.head), 0xFF)
    s.expect("STATUS", 0, 1 << 14 | 1 << 10)
    s.add(f"apb_w {regs.sup('ECC_STATUS'):x} f", f"apb_w {regs.sup('SAFETY_STATUS'):x} {1 << 13:x}")
    s.expect_sup("ECC_STATUS", 0)
    s.expect_sup("ECC_FIRST", 0)
    s.expect_sup("ECC_COUNT", corrected)
    s.expect_sup("SAFETY_STATUS", 0, 0x3FFF)

    s.add("print window lock")
    sup_w("WINDOW_LOCK", None, 1)
    sup_r("WINDOW_LOCK", None, 1)
    sup_w("WINDOW_LOCK", None, 0)
    sup_r("WINDOW_LOCK", None, 1)
    sup_w("WIN_BASE_LO", 3, 0x5000, refused=True)
    sup_r("WIN_BASE_LO", 3, 0x12345000)

    case.plan = [Batch(hs.head, "b0", frames, hs.cfg, "ring_h0_all.txt", 0)]
    case.frames_started = {hs.head: frames}
    case.frames_done = {hs.head: frames}
    return s.ops


FLOWS = {
    "commit_lock": flow_commit_lock,
    "table_swap": flow_table_swap,
    "reconfig": flow_reconfig,
    "apb_reset_odd": flow_apb_reset_odd,
    "apb_reset_first_cycle": flow_apb_reset_first_cycle,
    "window_banks": flow_window_banks,
    "soft_reset": flow_soft_reset,
    "registers": flow_registers,
}
