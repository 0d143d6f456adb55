"""Top-level flows for FFT saturation, four-head reconfiguration and order-statistic CFAR."""

from sfr_model.chain import process_frame
from sfr_model.records import REC_SUMMARY, unpack

from sfr_tb_flows import PENDING_MASK, Batch, Script, mixed, read_probes, with_settings

HEAD_RUN = 1
SAT_MASK = 0x7FF
STATUS_RANGE_SAT = 1 << 4
STATUS_DOPPLER_SAT = 1 << 5
STATUS_ANGLE_SAT = 1 << 6
STATUS_SAT = STATUS_RANGE_SAT | STATUS_DOPPLER_SAT | STATUS_ANGLE_SAT
OUTPUT_ROUNDING = 1 << 10


def stream_scene(case, hs, name, frames, cfg, **overrides):
    """Stream op of one scene of a head, with pacing or amplitude keys overridden."""
    scene = case.out / f"scene_h{hs.head}_{name}.txt"
    scene.write_text(hs.scene_text(frames, cfg, stream=overrides))
    return f"stream {hs.head} {scene} {case.out / f'beats_h{hs.head}_{name}.txt'}"


def start_heads(case, heads):
    """Program and start the given heads together."""
    s = Script(case, heads[0])
    s.add("print programming " + ", ".join(f"head {hs.head}" for hs in heads),
          f"apb_r {s.sup('ID'):x} 53465201 ffffffff")
    mask = 0
    for hs in heads:
        s.add(*hs.program(case.regs))
        mask |= 1 << hs.head
    s.enable(mask)
    for hs in heads:
        s.add(f"apb_poll {s.sup('HEAD_STATE'):x} {HEAD_RUN << (2 * hs.head):x} "
              f"{3 << (2 * hs.head):x} 20000")
    return s


def model_batch(case, batch):
    """Model results of a batch from its beat log, or None when the log is missing."""
    from sfr_tb_case import beats_to_frames, read_beats
    path = case.out / f"beats_h{batch.head}_{batch.name}.txt"
    if not path.exists():
        return None
    frames, _ = beats_to_frames(read_beats(path), batch.cfg)
    return [process_frame(re, im, batch.cfg, head=batch.head, frame=batch.frame_base + i)
            for i, (re, im) in enumerate(frames)]


# saturation


def flow_saturation(case):
    """A full-scale frame per head, then a quiet one, with the sticky flags read after each."""
    heads = case.heads
    s = start_heads(case, heads)
    case.plan = []
    for hs in heads:
        t = Script(case, hs)
        t.ring(f"ring_h{hs.head}_all.txt", 1)
        s.add(*t.ops)

    # a full-scale frame on every head
    s.add("print streaming one full-scale frame per head")
    for hs in heads:
        s.add(stream_scene(case, hs, "loud", 1, hs.cfg))
    for hs in heads:
        s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}")
    probe_flags(case, s, "loud")

    # clear the flags and see them read zero
    s.add("print clearing the sticky flags")
    for hs in heads:
        t = Script(case, hs)
        for name in ("RANGE_SAT", "DOPPLER_SAT", "ANGLE_SAT"):
            t.write(name, SAT_MASK)
            t.expect(name, 0, SAT_MASK)
        t.write("STATUS", STATUS_SAT)
        t.expect("STATUS", 0, STATUS_SAT)
        s.add(*t.ops)

    # a quiet frame must leave them clear
    s.add("print streaming one quiet frame per head")
    for hs in heads:
        s.add(f"ring_start {hs.head} 2")
        s.add(stream_scene(case, hs, "quiet", 1, hs.cfg,
                           amplitude=hs.spec["quiet_amplitude"]))
    for hs in heads:
        s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}")
    probe_flags(case, s, "quiet")

    for hs in heads:
        ring = f"ring_h{hs.head}_all.txt"
        case.plan.append(Batch(hs.head, "loud", 1, hs.cfg, ring, 0))
        case.plan.append(Batch(hs.head, "quiet", 1, hs.cfg, ring, 1))
    case.frames_started = {hs.head: 2 for hs in heads}
    case.frames_done = dict(case.frames_started)
    case.plan_checks.append(lambda: check_saturation(case))
    return s.ops


def probe_flags(case, s, tag):
    for hs in case.heads:
        t = Script(case, hs)
        for name in ("RANGE_SAT", "DOPPLER_SAT", "ANGLE_SAT", "STATUS"):
            t.probe(f"{tag}_h{hs.head}_{name}", name)
        s.add(*t.ops)


def check_saturation(case):
    """Sticky flags and STATUS events equal the model's stage masks, and each head
    reaches the last stage it names."""
    probes = read_probes(case)["reg"]
    errors = 0
    for hs in case.heads:
        corner = hs.spec["corner"]
        for tag in ("loud", "quiet"):
            batch = next(b for b in case.plan if b.head == hs.head and b.name == tag)
            results = model_batch(case, batch)
            if not results:
                case.log(f"  head {hs.head} {tag}: no frame to model")
                errors += 1
                continue
            want = {"RANGE_SAT": 0, "DOPPLER_SAT": 0, "ANGLE_SAT": 0}
            for res in results:
                want["RANGE_SAT"] |= res.sat_range
                want["DOPPLER_SAT"] |= res.sat_doppler
                want["ANGLE_SAT"] |= res.sat_angle
            status = ((STATUS_RANGE_SAT if want["RANGE_SAT"] else 0)
                      | (STATUS_DOPPLER_SAT if want["DOPPLER_SAT"] else 0)
                      | (STATUS_ANGLE_SAT if want["ANGLE_SAT"] else 0))
            for name, value in list(want.items()) + [("STATUS", status)]:
                got = probes.get(f"{tag}_h{hs.head}_{name}")
                mask = STATUS_SAT if name == "STATUS" else SAT_MASK
                if got is None:
                    case.log(f"  head {hs.head} {tag}: no {name} probe")
                    errors += 1
                elif got & mask != value:
                    case.log(f"  head {hs.head} {tag}: {name} = {got & mask:#05x}, "
                             f"model {value:#05x}")
                    errors += 1
                else:
                    case.log(f"  head {hs.head} {tag}: {name} = {value:#05x} as the model")

            # the loud frame must reach the named corner and nothing else
            if tag == "loud":
                log2 = hs.cfg.range_log2 if corner == "range" else hs.cfg.chirp_log2
                hit = want["RANGE_SAT"] if corner == "range" else want["DOPPLER_SAT"]
                other = want["DOPPLER_SAT"] if corner == "range" else want["RANGE_SAT"]
                last = 1 << (log2 - 1)
                if hit != last | OUTPUT_ROUNDING or other or want["ANGLE_SAT"]:
                    case.log(f"  head {hs.head}: the scene does not saturate the {corner} FFT's "
                             f"last stage alone (model masks {want})")
                    errors += 1
            elif any(want.values()):
                case.log(f"  head {hs.head}: the quiet frame saturates in the model")
                errors += 1

        # the summaries carry the flag of their own frame
        ring = case.out / f"ring_h{hs.head}_all.txt"
        lines = ring.read_text().split() if ring.exists() else []
        flags = [unpack(int(word, 16))["saturated"] for word in lines
                 if unpack(int(word, 16))["type"] == REC_SUMMARY]
        if flags != [1, 0]:
            case.log(f"  head {hs.head}: summary saturated flags {flags}, expected [1, 0]")
            errors += 1
        else:
            case.log(f"  head {hs.head}: summary saturated flags {flags}")
    return errors


# reconfiguration of one head among four


TABLE_NAMES = ("range_window", "doppler_window", "calib", "geometry")
SHAPE = ("range_log2", "chirp_log2", "num_rx", "num_tx", "band_log2", "tx_band")
# settings by the pending register that holds them
REGISTERS = {
    "FRONT": ("dc_enable",),
    "SCALE_RD": ("range_scale", "doppler_scale"),
    "SCALE_ANGLE": ("az_scale", "el_scale", "nci_shift"),
    "CFAR": ("cfar_dims", "range_os", "doppler_os", "range_guard", "range_train_log2",
             "doppler_guard", "doppler_train_log2", "range_rank", "doppler_rank"),
    "CFAR_ALPHA": ("range_alpha", "doppler_alpha"),
    "ANGLE": ("az_log2", "el_log2"),
    "POINT_LIMIT": ("point_limit",),
}
STATE_COMMIT_PENDING = 0x100


def shape(cfg):
    return tuple(tuple(getattr(cfg, name)) if name == "tx_band" else getattr(cfg, name)
                 for name in SHAPE)


def changed_tables(old, new):
    return [i for i, name in enumerate(TABLE_NAMES)
            if list(getattr(old, name)) != list(getattr(new, name))]


def valid_ranks(cfg):
    """A mix the configuration check would refuse cannot reach a frame."""
    return all(not os or 1 <= rank <= 2 << train
               for os, rank, train in ((cfg.range_os, cfg.range_rank, cfg.range_train_log2),
                                       (cfg.doppler_os, cfg.doppler_rank, cfg.doppler_train_log2)))


def ignored(cfg):
    """Settings that the set's CFAR does not read."""
    names = set()
    if not cfg.range_os or cfg.cfar_dims == 2:
        names.add("range_rank")
    if not cfg.doppler_os or cfg.cfar_dims == 1:
        names.add("doppler_rank")
    return names


def changed_fields(cfg, other, names):
    return [name for name in names
            if getattr(cfg, name) != getattr(other, name) and name not in ignored(cfg)]


def mixes(cfg, other, label, fields=False):
    """cfg with one changed register or table of other at a time, where the frame shape
    allows, and with fields also one changed field of a register at a time. Fields that cfg
    does not read are left out, because a mix in them cannot show."""
    if shape(cfg) != shape(other):
        return []
    result = []
    for register, names in REGISTERS.items():
        changed = changed_fields(cfg, other, names)
        if changed:
            mix = with_settings(cfg, other, changed)
            if valid_ranks(mix):
                result.append((f"{label} with the {label_of(other)} {register} "
                               f"({', '.join(changed)})", mix))
        if fields and len(changed) > 1:
            for name in changed:
                mix = with_settings(cfg, other, [name])
                if valid_ranks(mix):
                    result.append((f"{label} with the {label_of(other)} {name} alone", mix))
    for index in changed_tables(cfg, other):
        result.append((f"{label} with the {label_of(other)} {TABLE_NAMES[index]} table",
                       mixed(cfg, other, (TABLE_NAMES[index],))))
    return result


def label_of(cfg):
    return getattr(cfg, "set_name", "other")


def flow_reconfig_heads(case):
    """Use case 4 on four heads: head 0 goes through a sequence of sets, one change at a
    time, each committed while the previous set's last frame is in flight."""
    hs, others = case.heads[0], case.heads[1:]
    baseline = case.variant == "baseline"
    sequence = case.spec["sequence"]
    other_frames = case.spec["other_frames"]
    sets = []
    for step in sequence:
        cfg = hs.sets[sequence[0]["set"] if baseline else step["set"]]
        cfg.set_name = f"set {step['set']}" if not baseline else "set A"
        sets.append(cfg)
    total = sum(step["frames"] for step in sequence)

    s = start_heads(case, case.heads)
    s.ring("ring_h0_all.txt", total)
    for other in others:
        t = Script(case, other)
        t.ring(f"ring_h{other.head}_all.txt", other_frames)
        s.add(*t.ops)
    s.add("print streaming steady scenes on heads " + ", ".join(str(o.head) for o in others))
    for other in others:
        s.add(stream_scene(case, other, "b0", other_frames, other.cfg))

    # one batch per set, each committed during the previous set's last frame
    active = [1, 1, 1, 1]
    started = 0
    case.plan = []
    switches = []
    for i, (step, cfg) in enumerate(zip(sequence, sets)):
        if i and not baseline:
            previous = sets[i - 1]
            s.poll("FRAMES_STARTED", started)
            s.add(f"print committing set {step['set']} during the last frame of "
                  f"{label_of(previous)}")
            s.add(*hs.pending(case.regs, cfg))
            tables = changed_tables(previous, cfg)
            commit = 1
            for index in tables:
                active[index] ^= 1
                s.add(*hs.tables(case.regs, active[index], cfg, which=(index,)))
                commit |= 1 << (4 + index)
            s.write("COMMIT", commit)
            s.expect("STATE", STATE_COMMIT_PENDING, STATE_COMMIT_PENDING)
            if case.spec.get("refuse_mixes"):
                refuse_mixes(s, hs, previous, cfg)
        if i:
            s.add(f"stream_wait {hs.head}")
        s.add(f"print head 0 streams {step['frames']} frames under {label_of(cfg)}")
        s.stream(f"s{i}", step["frames"], cfg)
        if i:
            s.poll("FRAMES_STARTED", started + 1)
            s.probe(f"switch{i}", "STATE")
            for other in others:
                t = Script(case, other)
                t.probe(f"switch{i}_h{other.head}", "FRAMES_STARTED")
                s.add(*t.ops)
            switches.append(i)
            if not baseline:
                s.expect("STATE", 0, STATE_COMMIT_PENDING)
                s.expect("TBL_STATE", sum(bank << index for index, bank in enumerate(active)), 0xF)

        # every other set of the same shape, and the neighbours' changes one at a time
        alternatives = []
        if not baseline:
            seen = {id(cfg)}
            for other_cfg in sets:
                if id(other_cfg) not in seen and shape(other_cfg) == shape(cfg):
                    seen.add(id(other_cfg))
                    alternatives.append((label_of(other_cfg), other_cfg))
            for neighbour in (i - 1, i + 1):
                if 0 <= neighbour < len(sets):
                    alternatives += mixes(cfg, sets[neighbour], label_of(cfg),
                                          case.spec.get("field_mixes", False))
        case.plan.append(Batch(hs.head, f"s{i}", step["frames"], cfg, "ring_h0_all.txt",
                               started, alternatives=alternatives))
        started += step["frames"]

    s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}")
    for other in others:
        s.add(f"stream_wait {other.head}", f"ring_wait {other.head}")
        case.plan.append(Batch(other.head, "b0", other_frames, other.cfg,
                               f"ring_h{other.head}_all.txt", 0))
    case.frames_started = {hs.head: total, **{o.head: other_frames for o in others}}
    case.frames_done = dict(case.frames_started)
    case.plan_checks.append(lambda: check_switches(case, switches, others, other_frames))
    return s.ops


def refuse_mixes(s, hs, previous, cfg):
    """While the commit is pending, a write of a changed register with one field old and the
    others new must be refused, and the register must keep the committed value."""
    committed = dict(hs.pending_values(cfg))
    for register, names in REGISTERS.items():
        changed = changed_fields(cfg, previous, names)
        if len(changed) < 2:
            continue
        for name in changed:
            mixed_value = dict(hs.pending_values(with_settings(cfg, previous, [name])))[register]
            s.add(f"print a {register} write with {name} old and the other fields new, refused")
            s.write(register, mixed_value, refused=True)
        s.expect(register, committed[register], PENDING_MASK[register])


def check_switches(case, switches, others, other_frames):
    """At every switch the previous frame still holds its slot and the other heads stream."""
    probes = read_probes(case)["reg"]
    errors = 0
    for i in switches:
        state = probes.get(f"switch{i}")
        counts = [probes.get(f"switch{i}_h{o.head}") for o in others]
        if state is None or None in counts:
            case.log(f"  switch {i}: probes missing")
            errors += 1
            continue
        slots = [(state >> 2) & 7, (state >> 5) & 7]
        case.log(f"  switch {i}: head 0 slots {slots[0]} and {slots[1]}, other heads have "
                 f"started {counts} of {other_frames} frames")
        if 0 in slots and case.variant != "baseline":
            case.log(f"  switch {i}: the previous frame had finished, so no frame was in flight")
            errors += 1
        if any(c < 1 or c >= other_frames for c in counts):
            case.log(f"  switch {i}: another head was not streaming")
            errors += 1
    return errors


def run_baseline(case_class, case, binary):
    """Run the case again with head 0 kept on its first set and require every other head's
    stimulus and ring to be bit-identical."""
    base = case_class(case.path, case.build, case.seed, variant="baseline")
    case.log(f"{case.name}: baseline run with head 0 kept on its first set")
    sim_ok = base.simulate(binary)
    try:
        errors = base.check()
    except (ValueError, KeyError, IndexError, StopIteration) as exc:
        case.log(f"{base.name}: comparison could not run: {exc}")
        errors = 1
    for other in case.heads[1:]:
        beats = [(run.out / f"beats_h{other.head}_b0.txt") for run in (case, base)]
        rings = [(run.out / f"ring_h{other.head}_all.txt") for run in (case, base)]
        if not all(p.exists() for p in beats + rings):
            case.log(f"  head {other.head}: beat log or ring missing in one of the runs")
            errors += 1
            continue
        if beats[0].read_text() != beats[1].read_text():
            case.log(f"  head {other.head}: its stimulus differs between the runs, so the "
                     "comparison cannot be made")
            errors += 1
            continue
        got, want = (p.read_text().split() for p in rings)
        if got != want or not got:
            case.log(f"  head {other.head}: ring differs from the baseline run "
                     f"({len(got)} entries against {len(want)})")
            errors += 1
        else:
            case.log(f"  head {other.head}: {len(got)} ring entries bit-identical to the "
                     "baseline run")
    return sim_ok and errors == 0


# order-statistic CFAR


def ca_in_place_of_os(cfg):
    """The same set with cell averaging in every dimension."""
    ca = with_settings(cfg, cfg, ())
    ca.range_os = 0
    ca.doppler_os = 0
    return ca


def flow_os_cfar(case):
    """Every head streams its scene under its own mix of CA and OS."""
    heads = case.heads
    s = start_heads(case, heads)
    case.plan = []
    for hs in heads:
        t = Script(case, hs)
        t.ring(f"ring_h{hs.head}_all.txt", hs.spec["frames"])
        s.add(*t.ops)
    s.add("print streaming every head")
    for hs in heads:
        s.add(stream_scene(case, hs, "b0", hs.spec["frames"], hs.cfg))
        alternatives = []
        if hs.cfg.range_os or hs.cfg.doppler_os:
            alternatives.append(("CA in place of OS", ca_in_place_of_os(hs.cfg)))
        case.plan.append(Batch(hs.head, "b0", hs.spec["frames"], hs.cfg,
                               f"ring_h{hs.head}_all.txt", 0, alternatives=alternatives))
    for hs in heads:
        s.add(f"stream_wait {hs.head}", f"ring_wait {hs.head}")
    case.frames_started = {hs.head: hs.spec["frames"] for hs in heads}
    case.frames_done = dict(case.frames_started)
    case.plan_checks.append(lambda: check_os_cells(case))
    return s.ops


def check_os_cells(case):
    """The named cells are detected in every frame, and the masked ones only with OS."""
    errors = 0
    for batch in case.plan:
        hs = next(x for x in case.heads if x.head == batch.head)
        results = model_batch(case, batch)
        if not results:
            case.log(f"  head {hs.head}: no frame to model")
            errors += 1
            continue
        ca = ca_in_place_of_os(batch.cfg)
        for res in results:
            found = {(c.range_bin, c.doppler) for c in res.cells}
            for r, d in hs.spec.get("detect", []):
                if (r, d) not in found:
                    case.log(f"  head {hs.head} frame {res.frame}: no detection at range bin {r}, "
                             f"Doppler bin {d}")
                    errors += 1
            masked = [tuple(cell) for cell in hs.spec.get("masked", [])]
            if masked:
                samples = model_samples(case, batch)[res.frame - batch.frame_base]
                ca_found = {(c.range_bin, c.doppler)
                            for c in process_frame(*samples, ca).cells}
                for cell in masked:
                    if cell not in found or cell in ca_found:
                        case.log(f"  head {hs.head} frame {res.frame}: cell {cell} is not found "
                                 f"by OS alone (OS {cell in found}, CA {cell in ca_found})")
                        errors += 1
            named = len(hs.spec.get("detect", [])) + len(masked)
            case.log(f"  head {hs.head} frame {res.frame}: {named} named cells as the case says")
    return errors


def model_samples(case, batch):
    from sfr_tb_case import beats_to_frames, read_beats
    frames, _ = beats_to_frames(read_beats(case.out / f"beats_h{batch.head}_{batch.name}.txt"),
                                batch.cfg)
    return frames


CORNER_FLOWS = {
    "os_cfar": flow_os_cfar,
    "reconfig_heads": flow_reconfig_heads,
    "saturation": flow_saturation,
}
