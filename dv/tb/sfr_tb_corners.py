"""Top-level flows for FFT saturation, four-head reconfiguration and order-statistic CFAR."""

import copy

from sfr_model.chain import process_frame

from sfr_tb_flows import Batch, Script, check_overlap, mixed, read_probes, with_settings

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
    return errors


CORNER_FLOWS = {
    "saturation": flow_saturation,
}
