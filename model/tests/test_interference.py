"""Interference detection and tapered zeroing: directed rules and a literal transcription."""

import copy
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sfr_model.chain import float_frame, process_frame, range_stage  # noqa: E402
from sfr_model.config import HeadConfig, geometry_word  # noqa: E402
from sfr_model.ingest import TAPER_ROM, IngestState, interference  # noqa: E402
from sfr_model.records import unpack  # noqa: E402
from sfr_model.scene import foreign_chirps, quantize, synthesize  # noqa: E402

passed = 0
failed = 0


def check(name, ok, detail=""):
    global passed, failed
    if ok:
        passed += 1
    else:
        failed += 1
    print(f"{'PASS' if ok else 'FAIL'} {name} {detail}", flush=True)


def literal_weights(sample_re, sample_im, cfg, level, valid):
    """The specification's rules one sample at a time, with plain Python integers."""
    n_chirps, n_rx, n = sample_re.shape
    rom = [math.floor(16384 * (1 - math.cos(math.pi * j / 64)) + 0.5) for j in range(64)]
    weights = np.zeros(sample_re.shape, dtype=np.int64)
    wide = 0
    carry = [0] * n_rx
    for c in range(n_chirps):
        for r in range(n_rx):
            a = [abs(int(sample_re[c, r, i])) + abs(int(sample_im[c, r, i])) for i in range(n)]
            flags = []
            if cfg.intf_enable and valid[r]:
                limit = min((level[r] * cfg.intf_threshold) >> 8, 65536)
                flags = [i for i in range(n) if a[i] > limit]
            level[r] = (sum(a) + n // 2) >> cfg.range_log2
            valid[r] = True
            carry_in = carry[r] if c > 0 else 0
            carry[r] = 0
            spans = []
            if cfg.intf_enable and flags:
                s = max(flags[0] - cfg.intf_guard, 0)
                e = min(flags[-1] + cfg.intf_guard, n - 1)
                spans.append(("own", s, e))
                if flags[-1] + cfg.intf_guard - (n - 1) > 0:
                    carry[r] = flags[-1] + cfg.intf_guard - (n - 1)
                if (e - s + 1) * 256 > cfg.intf_wide * n:
                    wide += 1
            if cfg.intf_enable and carry_in > 0:
                spans.append(("carry", 0, carry_in - 1))
            reach = 1 << cfg.intf_taper_log2
            for i in range(n):
                dists = []
                for kind, s, e in spans:
                    if kind == "own":
                        dists.append(max(s - i, i - e, 0))
                    else:
                        dists.append(max(i - carry_in + 1, 0))
                if not dists or min(dists) >= reach:
                    weights[c, r, i] = 32768
                else:
                    weights[c, r, i] = rom[min(dists) * (1 << (6 - cfg.intf_taper_log2))]
    return weights, wide


def burst_frame(rng, cfg, bursts):
    """Noise of a few LSB with bursts (chirp, rx, first, length, amplitude) of full-scale noise."""
    shape = (cfg.n_chirps, cfg.num_rx, cfg.n)
    re = rng.integers(-40, 41, shape)
    im = rng.integers(-40, 41, shape)
    for c, r, first, length, amp in bursts:
        length = min(length, cfg.n - first)
        re[c, r, first:first + length] = rng.integers(-amp, amp + 1, length)
        im[c, r, first:first + length] = rng.integers(-amp, amp + 1, length)
    return re, im


def small_config(**changes):
    cfg = HeadConfig(range_log2=6, chirp_log2=5, num_rx=2, num_tx=1, band_log2=1, tx_band=[0],
                     intf_enable=1, intf_threshold=3 * 256, intf_guard=3, intf_taper_log2=2,
                     intf_wide=40)
    for key, value in changes.items():
        setattr(cfg, key, value)
    return cfg


def test_rom():
    check("taper ROM R[0], R[32], R[63]",
          (int(TAPER_ROM[0]), int(TAPER_ROM[32]), int(TAPER_ROM[63])) == (0, 16384, 32748))
    check("taper ROM rises", bool(np.all(np.diff(TAPER_ROM) > 0)))


def test_literal():
    """The vectorized model against the literal rules over random settings and bursts."""
    rng = np.random.default_rng(7)
    worst = 0
    spans = 0
    for trial in range(40):
        cfg = small_config(intf_guard=int(rng.integers(0, 80)), intf_taper_log2=int(rng.integers(0, 7)),
                           intf_threshold=int(rng.integers(256, 2048)), intf_wide=int(rng.integers(0, 256)))
        bursts = []
        for _ in range(int(rng.integers(0, 12))):
            bursts.append((int(rng.integers(0, cfg.n_chirps)), int(rng.integers(0, cfg.num_rx)),
                           int(rng.integers(0, cfg.n)), int(rng.integers(1, 20)),
                           int(rng.integers(500, 32768))))
        state = IngestState()
        ref_level = [0] * 16
        ref_valid = [False] * 16
        for frame in range(2):
            re, im = burst_frame(rng, cfg, bursts)
            if trial % 5 == 0:
                re[0, 0, 5] = -32768
                im[0, 0, 5] = -32768
            got = interference(re, im, cfg, state)
            want, wide = literal_weights(re, im, cfg, ref_level, ref_valid)
            spans += int((got.span_start >= 0).sum()) + int((got.carry_in > 0).sum())
            if not np.array_equal(got.weight, want) or got.wide_count != wide:
                worst += 1
                print(f"  trial {trial} frame {frame}: guard {cfg.intf_guard} k {cfg.intf_taper_log2}, "
                      f"{int(np.sum(got.weight != want))} weights differ, wide {got.wide_count} vs {wide}")
    check("weights and wide count equal the literal rules over 40 random settings",
          worst == 0 and spans > 0, f"{spans} spans")


def test_boundary():
    """A burst over the end of chirp 3 is zeroed on both sides, with the carry."""
    cfg = small_config(intf_guard=4, intf_taper_log2=3, intf_wide=255)
    rng = np.random.default_rng(3)
    re, im = burst_frame(rng, cfg, [(3, 1, cfg.n - 3, 3, 20000), (4, 1, 0, 2, 20000)])
    state = IngestState()
    intf = interference(re, im, cfg, state)
    n = cfg.n
    w3 = intf.weight[3, 1]
    w4 = intf.weight[4, 1]
    check("own span clipped at the chirp end", (intf.span_start[3, 1], intf.span_end[3, 1]) == (n - 7, n - 1))
    check("carry of P + guard - (N - 1)", intf.carry_in[4, 1] == 4)
    check("left taper before the span", [int(v) for v in w3[n - 15:n - 7]]
          == [32768] + [int(TAPER_ROM[d * 8]) for d in range(7, 0, -1)])
    check("span of chirp 3 zeroed", bool(np.all(w3[n - 7:] == 0)))
    # chirp 4: own span [0, 1 + 4] and carry span [0, 3]; the own span is wider
    check("chirp 4 own span", (intf.span_start[4, 1], intf.span_end[4, 1]) == (0, 5))
    check("chirp 4 right taper", [int(v) for v in w4[:14]] == [0] * 6 + [int(TAPER_ROM[d * 8]) for d in range(1, 8)] + [32768])
    check("other channel untouched", bool(np.all(intf.weight[:, 0] == 32768)))

    # carry alone: nothing flagged in chirp 4, the carry still zeroes its start
    re, im = burst_frame(rng, cfg, [(3, 1, n - 2, 2, 20000)])
    intf = interference(re, im, cfg, state)
    w4 = intf.weight[4, 1]
    check("carry span alone", intf.span_start[4, 1] == -1 and intf.carry_in[4, 1] == 4
          and [int(v) for v in w4[:12]] == [0] * 4 + [int(TAPER_ROM[d * 8]) for d in range(1, 8)] + [32768])

    # no carry into chirp 0 of the next frame
    re, im = burst_frame(rng, cfg, [(cfg.n_chirps - 1, 0, n - 1, 1, 20000)])
    intf = interference(re, im, cfg, state)
    re2, im2 = burst_frame(rng, cfg, [])
    intf2 = interference(re2, im2, cfg, state)
    check("no carry across the frame boundary", intf.carry_in.max() == 0 and intf2.carry_in[0, 0] == 0
          and bool(np.all(intf2.weight == 32768)))


def test_levels():
    cfg = small_config(intf_guard=0, intf_taper_log2=0)
    rng = np.random.default_rng(11)
    re, im = burst_frame(rng, cfg, [(0, 0, 10, 3, 20000), (1, 0, 20, 3, 20000)])
    state = IngestState()
    intf = interference(re, im, cfg, state)
    check("first channel-chirp after start has no level", intf.flagged[0, 0] == 0 and intf.level_used[0, 0] == -1)
    check("next chirp uses the level of the one before", intf.flagged[1, 0] > 0
          and intf.level_used[1, 0] == (int((np.abs(re[0, 0]) + np.abs(im[0, 0])).sum()) + 32) >> 6)
    check("k = 0 zeroes the span with no taper", [int(v) for v in intf.weight[1, 0, 18:25]]
          == [32768, 32768] + [0] * 3 + [32768, 32768])
    last = (int((np.abs(re[-1, 0]) + np.abs(im[-1, 0])).sum()) + 32) >> 6
    re2, im2 = burst_frame(rng, cfg, [(0, 0, 10, 3, 20000)])
    intf2 = interference(re2, im2, cfg, state)
    check("chirp 0 uses the level of the frame before", intf2.level_used[0, 0] == last and intf2.flagged[0, 0] > 0)

    # levels follow frames with mitigation disabled too
    off = small_config(intf_enable=0)
    state = IngestState()
    interference(re, im, off, state)
    check("levels kept with mitigation disabled", bool(state.valid[0]) and state.level[0] == last)

    # the threshold is capped at 65536, which |-32768| + |-32768| does not exceed
    cap = small_config(intf_threshold=0xFFFF)
    state = IngestState()
    state.level[:] = 30000
    state.valid[:] = True
    re3 = np.full((cfg.n_chirps, cfg.num_rx, cfg.n), -32768, dtype=np.int64)
    intf3 = interference(re3, re3.copy(), cap, state)
    check("threshold capped at 65536", intf3.threshold[0, 0] == 65536 and intf3.flagged.max() == 0)
    state.clear()
    check("clear drops the levels", not state.valid.any())


def test_wide():
    cfg = small_config(intf_guard=2, intf_wide=32)
    rng = np.random.default_rng(5)
    # spans of 10, 9 and 6 samples against a limit of 32 * 64 / 256 = 8
    bursts = [(2, 0, 20, 6, 20000), (3, 1, 30, 5, 20000), (5, 0, 40, 2, 20000)]
    re, im = burst_frame(rng, cfg, bursts)
    intf = interference(re, im, cfg, IngestState())
    lengths = [(intf.span_end[c, r] - intf.span_start[c, r] + 1) for c, r, *_ in bursts]
    want = sum(1 for ln in lengths if ln * 256 > cfg.intf_wide * cfg.n)
    check("wide channel-chirps counted", intf.wide_count == want == 2, f"spans {lengths}")
    res = process_frame(re, im, cfg, frame=1, ingest=IngestState())
    check("summary carries intf_wide", unpack(res.summary)["intf_wide"] == res.intf_wide == 2)


def scene():
    cfg = HeadConfig(range_log2=8, chirp_log2=5, num_rx=4, num_tx=3, band_log2=2, tx_band=[0, 1, 2],
                     range_scale=0x1F, doppler_scale=0x7, nci_shift=2, az_log2=4, el_log2=0, az_scale=3,
                     range_guard=2, range_train_log2=3, range_alpha=3072, point_limit=64,
                     intf_enable=1, intf_threshold=4 * 256, intf_guard=6, intf_taper_log2=3, intf_wide=45)
    k = np.arange(cfg.n)
    cfg.range_window = [int(v) for v in np.minimum(32767, np.floor(
        (0.5 - 0.5 * np.cos(2 * np.pi * (k + 0.5) / cfg.n)) * 32767 + 0.5))]
    rx = [(0, 0), (1, 0), (2, 0), (3, 0)]
    tx = [(0, 0), (4, 0), (8, 0)]
    cfg.geometry = [geometry_word(1, 0, tx[v // 4][0] + rx[v % 4][0]) for v in range(cfg.n_vc)]
    targets = [dict(range=30, doppler=3, az=2.0, amp=1.0), dict(range=90, doppler=12, az=-3.3, amp=0.7),
               dict(range=170, doppler=21, az=5.1, amp=0.8)]
    return cfg, rx, tx, targets


def test_disabled():
    cfg, rx, tx, targets = scene()
    re, im = synthesize(cfg, targets, rx, tx, amplitude=150, noise_rms=20, seed=2)
    x = foreign_chirps(cfg, [dict(time=100.0, period=cfg.n + 23.0, count=40, sweep=1 / 40, amp=6000)], rx)
    re, im = quantize(re + 1j * im + x)
    off = copy.deepcopy(cfg)
    off.intf_enable = 0
    state = IngestState()
    intf = interference(re, im, off, state)
    plain = range_stage(re, im, off)
    ones = range_stage(re, im, off, intf.weight)
    check("disabled: every weight is one and the cube is unchanged", bool(np.all(intf.weight == 32768))
          and all(np.array_equal(a, b) for a, b in zip(plain[:2], ones[:2])))


def floor_db(res, targets, n):
    x_re, x_im = res.cube
    power = x_re.astype(np.float64) ** 2 + x_im.astype(np.float64) ** 2
    bins = [r for r in range(1, n) if all(min(abs(r - t["range"]), n - abs(r - t["range"])) > 4 for t in targets)]
    return 10 * np.log10(np.median(power[:, :, bins]))


def test_mitigation():
    """The Python twin of the top-level case: floor within 3 dB with mitigation, far above without."""
    cfg, rx, tx, targets = scene()
    re, im = synthesize(cfg, targets, rx, tx, amplitude=150, noise_rms=20, seed=2)
    x = foreign_chirps(cfg, [dict(time=100.0, period=cfg.n + 23.0, count=40, sweep=1 / 40, amp=6000, az=3.0)], rx)
    ire, iim = quantize(re + 1j * im + x)
    off = copy.deepcopy(cfg)
    off.intf_enable = 0
    results = {}
    for name, data, setting in (("clean", (re, im), cfg), ("off", (ire, iim), off), ("on", (ire, iim), cfg)):
        state = IngestState()
        process_frame(data[0], data[1], setting, ingest=state)
        results[name] = process_frame(data[0], data[1], setting, frame=1, ingest=state)
    floors = {name: floor_db(res, targets, cfg.n) for name, res in results.items()}
    detail = ", ".join(f"{name} {v:.1f} dB" for name, v in floors.items())
    check("clean scene flags nothing", results["clean"].interference.flagged.max() == 0)
    check("floor with mitigation within 3 dB of clean", abs(floors["on"] - floors["clean"]) <= 3.0, detail)
    check("floor without mitigation 10 dB above clean", floors["off"] > floors["clean"] + 10.0)
    found = all(any(c.range_bin == t["range"] and c.doppler == t["doppler"] for c in results["on"].cells)
                for t in targets)
    check("every target reported with mitigation", found)

    # float twin with the same weights against the bit-accurate range data
    res = results["on"]
    d_float, _ = float_frame(ire, iim, cfg, res.interference.weight)
    d_fixed = res.doppler_out[0] + 1j * res.doppler_out[1]
    err = np.sum(np.abs(d_float - d_fixed) ** 2)
    sqnr = 10 * np.log10(np.sum(np.abs(d_float) ** 2) / err)
    check("float twin with weights against the fixed chain", sqnr > 40, f"{sqnr:.1f} dB")
    d_plain, _ = float_frame(ire, iim, cfg)
    check("float twin without weights differs", not np.allclose(d_plain, d_float))


def main():
    test_rom()
    test_literal()
    test_boundary()
    test_levels()
    test_wide()
    test_disabled()
    test_mitigation()
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
