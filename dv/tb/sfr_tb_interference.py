"""Top-level interference flows: foreign chirps, mitigation on and off, noise floor."""

import math

import numpy as np

from sfr_model.chain import process_frame
from sfr_model.ingest import IngestState
from sfr_model.records import describe, unpack
from sfr_tb_flows import Script

STATUS_INTF_WIDE = 1 << 13
HEAD_RUN = 1


def start_heads(case, heads):
    """Program every head of the case, start them together and wait for RUN."""
    s = Script(case, heads[0])
    s.add("print programming", f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    mask = 0
    for hs in heads:
        s.add(*hs.program(case.regs))
        mask |= 1 << hs.head
    s.enable(mask)
    for hs in heads:
        s.add(f"apb_poll {s.sup('HEAD_STATE'):x} {HEAD_RUN << (2 * hs.head):x} "
              f"{3 << (2 * hs.head):x} 20000")
    return s


def stream_all(case, s, heads, frames):
    """Stream every head's scene at once and wait for all summaries."""
    for hs in heads:
        t = Script(case, hs)
        t.ops = s.ops
        t.ring(f"ring_h{hs.head}_all.txt", frames)
        t.stream("b0", frames, hs.cfg)
    s.add(*[f"stream_wait {hs.head}" for hs in heads])
    s.add(*[f"ring_wait {hs.head}" for hs in heads])
    for hs in heads:
        s.add(f"apb_dump {case.regs.head(hs.head, 'STATUS'):x}",
              f"apb_dump {case.regs.head(hs.head, 'INTF_WIDE'):x}")


def flow_interference(case):
    """Use case 5: one scene clean, with a foreign chirp unmitigated, and mitigated."""
    roles = case.spec["roles"]
    by_head = {hs.head: hs for hs in case.heads}
    heads = [by_head[roles[name]] for name in ("clean", "off", "on")]
    frames = case.spec.get("frames", 2)
    s = start_heads(case, heads)
    s.add("print streaming the clean scene, the foreign chirp unmitigated and mitigated")
    s.add(f"cube_log {case.out / 'cube_writes.txt'}")
    stream_all(case, s, heads, frames)
    case.plan = []
    case.frames_started = {hs.head: frames for hs in heads}
    case.frames_done = dict(case.frames_started)
    case.plan_checks.append(lambda: check_interference(case, heads, frames))
    return s.ops


def flow_interference_boundary(case):
    """Bursts across chirp boundaries and wide bursts, mitigated, over several frames."""
    frames = case.spec.get("frames", 2)
    s = start_heads(case, case.heads)
    s.add("print streaming bursts across chirp boundaries")
    s.add(f"cube_log {case.out / 'cube_writes.txt'}")
    stream_all(case, s, case.heads, frames)
    case.plan = []
    case.frames_started = {hs.head: frames for hs in case.heads}
    case.frames_done = dict(case.frames_started)
    case.plan_checks.append(lambda: check_boundary(case, case.heads, frames))
    return s.ops


# model and measurements


def model_head(case, hs, frames):
    """Run the model over a head's accepted frames with its ingest state carried along."""
    from sfr_tb_case import beats_to_frames, read_beats
    path = case.out / f"beats_h{hs.head}_b0.txt"
    if not path.exists():
        case.log(f"  head {hs.head}: no beat log")
        return None, None
    samples, rest = beats_to_frames(read_beats(path), hs.cfg)
    if len(samples) != frames or rest:
        case.log(f"  head {hs.head}: {len(samples)} whole frames logged and {rest} beats left "
                 f"over, expected {frames} frames")
        return None, None
    state = IngestState()
    results = []
    for i, (re, im) in enumerate(samples):
        res = process_frame(re, im, hs.cfg, head=hs.head, frame=i, ingest=state)
        intf = res.interference
        case.log(f"  head {hs.head} frame {i}: {len(res.cells)} points, "
                 f"{int((intf.span_start >= 0).sum())} own spans, "
                 f"{int((intf.carry_in > 0).sum())} carry spans, {res.intf_wide} wide")
        results.append(res)
    return samples, results


def compare_ring(case, hs, results):
    from sfr_tb_case import read_ring
    want = []
    for res in results:
        want += res.records + [res.summary]
    got = read_ring(case.out / f"ring_h{hs.head}_all.txt")
    errors = 0
    for i in range(max(len(got), len(want))):
        g = got[i] if i < len(got) else None
        w = want[i] if i < len(want) else None
        if g != w:
            errors += 1
            if errors <= 8:
                case.log(f"  head {hs.head} ring entry {i}:")
                case.log(f"    got      {describe(g) if g is not None else 'nothing'}")
                case.log(f"    expected {describe(w) if w is not None else 'nothing'}")
    if errors:
        case.log(f"  head {hs.head} ring: {errors} of {max(len(got), len(want))} entries differ")
    else:
        case.log(f"  head {hs.head} ring: {len(got)} entries match the model exactly")
    return errors


def read_cube(case, hs):
    """Range samples the cube writer wrote for a head, as {(buffer, c, r, rx): [words in order]}."""
    cfg = hs.cfg
    rows = cfg.tile_rows
    tile_bytes = rows * cfg.n_chirps * cfg.num_rx * 4
    cube = {}
    path = case.out / "cube_writes.txt"
    if not path.exists():
        return None
    with open(path) as f:
        for line in f:
            addr, strb, data = (int(v, 16) for v in line.split())
            if not hs.window_base <= addr < hs.window_base + 2 * hs.cube_span:
                continue
            for word in range(8):
                if not (strb >> (4 * word)) & 0xF:
                    continue
                offset = addr + 4 * word - hs.window_base
                buffer, inside = divmod(offset, hs.cube_span)
                tile, rest = divmod(inside, tile_bytes)
                index = rest // 4
                rx = index % cfg.num_rx
                c, row = divmod(index // cfg.num_rx, rows)
                key = (buffer, c, tile * rows + row, rx)
                cube.setdefault(key, []).append((data >> (32 * word)) & 0xFFFFFFFF)
    return cube


def cube_frames(case, hs, results):
    """Match the cube writes to frames and return the design's range data per frame.

    A frame takes a free slot, so the n-th write of an address in buffer b belongs to
    the n-th frame that used b. Each such group must equal one frame's model cube.
    """
    cfg = hs.cfg
    cube = read_cube(case, hs)
    if cube is None:
        case.log("  no cube write log")
        return None, 1
    shape = (cfg.n_chirps, cfg.n, cfg.num_rx)
    expected = []
    for res in results:
        x_re, x_im = res.cube
        words = (x_re & 0xFFFF) | ((x_im & 0xFFFF) << 16)
        expected.append(np.transpose(words, (0, 2, 1)))
    groups = {}
    for (buffer, c, r, rx), values in cube.items():
        for nth, word in enumerate(values):
            groups.setdefault((buffer, nth), np.full(shape, -1, dtype=np.int64))[c, r, rx] = word
    design = [None] * len(results)
    errors = 0
    for key in sorted(groups):
        got = groups[key]
        scores = [int(np.sum(got == want)) for want in expected]
        best = int(np.argmax(scores))
        missing = int(np.sum(got < 0))
        differ = got.size - scores[best] - missing
        if design[best] is not None or missing or differ:
            case.log(f"  head {hs.head} cube buffer {key[0]} write {key[1]}: closest to frame {best}, "
                     f"{differ} range samples differ, {missing} missing")
            errors += 1
        design[best] = got
    if any(d is None for d in design):
        case.log(f"  head {hs.head} cube: {sum(d is None for d in design)} frames never written")
        return None, errors + 1
    if errors == 0:
        case.log(f"  head {hs.head} cube: range data of {len(design)} frames equals the model's")
    return design, errors


def noise_floor_db(design, cfg, targets, exclude):
    """Median range-spectrum power over target-free bins of every chirp and channel, in dB."""
    n = cfg.n
    near = set()
    for t in targets:
        centre = int(round(t["range"]))
        near |= {(centre + d) % n for d in range(-exclude, exclude + 1)}
    bins = [r for r in range(1, n) if r not in near]
    powers = []
    for words in design:
        re = (words & 0xFFFF).astype(np.int64)
        im = ((words >> 16) & 0xFFFF).astype(np.int64)
        re = np.where(re >= 32768, re - 65536, re)
        im = np.where(im >= 32768, im - 65536, im)
        power = re.astype(np.float64) ** 2 + im.astype(np.float64) ** 2
        powers.append(power[:, bins, :].ravel())
    return 10 * math.log10(max(float(np.median(np.concatenate(powers))), 1e-12)), len(bins)


def read_registers(case):
    path = case.out / "registers.txt"
    values = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip():
                a, v = line.split()
                values[int(a, 16)] = int(v, 16)
    return values


def check_wide_registers(case, hs, results, values):
    """STATUS bit 13 and INTF_WIDE against the model's wide channel-chirps."""
    wide = sum(res.intf_wide for res in results)
    status = values.get(case.regs.head(hs.head, "STATUS"))
    counter = values.get(case.regs.head(hs.head, "INTF_WIDE"))
    if status is None or counter is None:
        case.log(f"  head {hs.head}: STATUS or INTF_WIDE not read")
        return 1
    errors = 0
    if bool(status & STATUS_INTF_WIDE) != (wide > 0):
        case.log(f"  head {hs.head}: STATUS = {status:#x}, wide bit expected {int(wide > 0)}")
        errors += 1
    if counter != wide:
        case.log(f"  head {hs.head}: INTF_WIDE = {counter}, expected {wide}")
        errors += 1
    if errors == 0:
        case.log(f"  head {hs.head}: STATUS wide bit {int(wide > 0)} and INTF_WIDE {counter} as modelled")
    return errors


def targets_reported(case, hs, results):
    """Every target cell of the scene is among the head's records in every frame."""
    from sfr_tb_case import read_ring
    points = [unpack(w) for w in read_ring(case.out / f"ring_h{hs.head}_all.txt") if w & 3 == 1]
    errors = 0
    for res in results:
        for t in hs.spec.get("targets", []):
            r = int(round(t["range"])) % hs.cfg.n
            dop = int(round(t["doppler"])) % hs.cfg.n_chirps
            if not any(p["frame"] == res.frame and p["range_bin"] == r and p["doppler"] == dop
                       for p in points):
                case.log(f"  head {hs.head} frame {res.frame}: no record at target r={r} doppler={dop}")
                errors += 1
    if errors == 0:
        case.log(f"  head {hs.head}: every target reported in every frame")
    return errors


def check_same_scene(case, heads, samples, trains, cfg):
    """The three heads got the same scene apart from the foreign chirp.

    The unmitigated and mitigated heads must have identical samples, and the clean head
    may differ from them only while a foreign chirp's beat is inside the band.
    """
    clean, off, on = (samples[hs.head] for hs in heads)
    errors = 0
    for i in range(len(off)):
        if not (np.array_equal(off[i][0], on[i][0]) and np.array_equal(off[i][1], on[i][1])):
            case.log(f"  frame {i}: the unmitigated and mitigated heads got different samples")
            errors += 1
        t = np.arange(cfg.n_chirps)[:, None] * cfg.n + np.arange(cfg.n)[None, :]
        inside = np.zeros(t.shape, dtype=bool)
        for train in trains:
            if train.get("frame", -1) not in (-1, i):
                continue
            for k in range(train.get("count", 1)):
                centre = train["time"] + k * train.get("period", 1e12)
                inside |= np.abs(t - centre) < 0.5 / train["sweep"] + 1
        differ = (clean[i][0] != off[i][0]) | (clean[i][1] != off[i][1])
        stray = int(np.sum(differ & ~inside[:, None, :]))
        if stray:
            case.log(f"  frame {i}: {stray} samples of the clean head differ outside the foreign chirps")
            errors += 1
    if errors == 0:
        case.log("  scenes: the same targets and noise on all three heads, foreign chirp only on two")
    return errors


def check_interference(case, heads, frames):
    clean, off, on = heads
    errors = 0
    samples = {}
    results = {}
    designs = {}
    for hs in heads:
        samples[hs.head], results[hs.head] = model_head(case, hs, frames)
        if results[hs.head] is None:
            return errors + 1
        errors += compare_ring(case, hs, results[hs.head])
        designs[hs.head], cube_errors = cube_frames(case, hs, results[hs.head])
        errors += cube_errors
    values = read_registers(case)
    for hs in heads:
        errors += check_wide_registers(case, hs, results[hs.head], values)
    errors += check_same_scene(case, heads, samples, on.spec.get("foreign", []), on.cfg)

    # the baseline has nothing flagged, so it is the clean scene with or without mitigation
    if any(res.interference.flagged.max() > 0 for res in results[clean.head]):
        case.log("  the clean scene has flagged samples, so it is no baseline")
        errors += 1
    if not any((res.interference.span_start >= 0).any() for res in results[on.head]):
        case.log("  the mitigated head has no interference span, so the case tests nothing")
        errors += 1

    # noise floor, measured on the range data the design wrote
    if any(designs[hs.head] is None for hs in heads):
        case.log("  noise floor: range data missing")
        return errors + 1
    exclude = case.spec.get("floor_exclude_bins", 4)
    targets = on.spec.get("targets", [])
    floors = {}
    for name, hs in zip(("clean", "off", "on"), heads):
        floors[name], count = noise_floor_db(designs[hs.head], hs.cfg, targets, exclude)
        case.log(f"  noise floor {name} (head {hs.head}): {floors[name]:.2f} dB over {count} "
                 f"target-free bins")
    limit = case.spec.get("floor_limit_db", 3.0)
    margin = case.spec.get("unmitigated_margin_db", 10.0)
    rise_on = floors["on"] - floors["clean"]
    rise_off = floors["off"] - floors["clean"]
    case.log(f"use case 5 noise floor: mitigated {rise_on:+.2f} dB (limit {limit:.1f} dB), "
             f"unmitigated {rise_off:+.2f} dB (at least {margin:.1f} dB expected)")
    if abs(rise_on) > limit:
        errors += 1
    if rise_off < margin:
        case.log("  the unmitigated floor is not clearly higher, so the case does not show "
                 "the mitigation at work")
        errors += 1
    errors += targets_reported(case, on, results[on.head])
    return errors


def check_boundary(case, heads, frames):
    errors = 0
    for hs in heads:
        _, results = model_head(case, hs, frames)
        if results is None:
            return errors + 1
        errors += compare_ring(case, hs, results)
        _, cube_errors = cube_frames(case, hs, results)
        errors += cube_errors
        errors += check_wide_registers(case, hs, results, read_registers(case))
        errors += targets_reported(case, hs, results)

        # the scene must give what the case is for
        carries = sum(int((res.interference.carry_in > 0).sum()) for res in results)
        ends = sum(int((res.interference.span_end == hs.cfg.n - 1).sum()) for res in results)
        first_chirp = sum(int(res.interference.span_start[0].max() >= 0) for res in results[1:])
        wide = sum(res.intf_wide for res in results)
        case.log(f"  head {hs.head}: {ends} spans reach a chirp end, {carries} carry spans, "
                 f"{first_chirp} later frames with a span in chirp 0, {wide} wide")
        if not hs.cfg.intf_enable or carries == 0 or ends == 0 or wide == 0 or first_chirp == 0:
            case.log(f"  head {hs.head}: the scene misses a boundary burst, a wide burst or a "
                     f"burst in chirp 0 of a later frame")
            errors += 1
    return errors


INTERFERENCE_FLOWS = {
    "interference": flow_interference,
    "interference_boundary": flow_interference_boundary,
}
