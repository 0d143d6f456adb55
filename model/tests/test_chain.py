"""Frame chain self-test: NumPy as the independent check, and directed rules."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sfr_model.chain import (cfar, doppler_stage, float_cfar, float_frame,  # noqa: E402
                             float_nci, log_code, order_statistic, parabolic, process_frame,
                             range_stage, range_training, snr_code)
from sfr_model.config import HeadConfig, geometry_word  # noqa: E402
from sfr_model.records import pack_point, unpack  # noqa: E402
from sfr_model.scene import synthesize  # noqa: E402

passed = 0
failed = 0


def check(name, ok, detail=""):
    global passed, failed
    if ok:
        passed += 1
    else:
        failed += 1
    print(f"{'PASS' if ok else 'FAIL'} {name} {detail}", flush=True)


def sqnr_db(ref, got):
    return 10 * np.log10(np.sum(np.abs(ref) ** 2) / max(np.sum(np.abs(got - ref) ** 2), 1e-30))


def scene_config():
    cfg = HeadConfig(range_log2=7, chirp_log2=6, num_rx=4, num_tx=5, band_log2=3,
                     tx_band=[0, 1, 2, 3, 4], dc_enable=1, range_scale=0x1F,
                     doppler_scale=0x0F, nci_shift=2, az_log2=4, el_log2=2, az_scale=3,
                     el_scale=0, range_guard=1, range_train_log2=2, doppler_guard=1,
                     doppler_train_log2=1, range_alpha=2560, doppler_alpha=2048)
    rx = [(0, 0), (1, 0), (2, 0), (3, 0)]
    tx = [(0, 0), (4, 0), (8, 0), (0, 1), (4, 1)]
    cfg.geometry = [geometry_word(1, tx[v // 4][1] + rx[v % 4][1], tx[v // 4][0] + rx[v % 4][0])
                    for v in range(cfg.n_vc)]
    return cfg, rx, tx


def cfar_reference(nci, cfg):
    """CFAR written out from the specification's window limits, apart from the model."""
    n, dp = nci.shape
    det = np.zeros((n, dp), dtype=bool)
    noise = np.zeros((n, dp), dtype=object)
    g, t = cfg.range_guard, 1 << cfg.range_train_log2
    h = g + t
    for r in range(n):
        hi = min(n - 1, r + h + min(t, max(0, h - r)))
        lo = max(0, r - h - min(t, max(0, r + h - (n - 1))))
        rows = [i for i in range(lo, hi + 1) if abs(i - r) > g]
        assert len(rows) == 2 * t
        for d in range(dp):
            v = int(nci[r, d])
            decisions = []
            estimates = []
            if cfg.cfar_dims in (0, 1):
                cells = np.array([int(nci[i, d]) for i in rows], dtype=object)
                decisions.append(dimension(v, cells, cfg.range_train_log2, cfg.range_alpha,
                                           cfg.range_os, cfg.range_rank))
            if cfg.cfar_dims in (0, 2):
                gd, td = cfg.doppler_guard, 1 << cfg.doppler_train_log2
                cols = [(d + o) % dp for o in range(-gd - td, gd + td + 1) if abs(o) > gd]
                cells = np.array([int(nci[r, j]) for j in cols], dtype=object)
                decisions.append(dimension(v, cells, cfg.doppler_train_log2, cfg.doppler_alpha,
                                           cfg.doppler_os, cfg.doppler_rank))
            det[r, d] = all(ok for ok, _ in decisions)
            estimates = [e for _, e in decisions]
            noise[r, d] = max(estimates) if estimates else 0
    return det, noise


def dimension(v, cells, train_log2, alpha, os, rank):
    if os:
        level = int(np.sort(cells)[rank - 1])
        return v * 256 > alpha * level, level
    total = int(cells.sum())
    return v * 2 ** (9 + train_log2) > alpha * total, total // 2 ** (train_log2 + 1)


def main():
    cfg, rx, tx = scene_config()
    targets = [dict(range=5 + 14 * s, doppler=(3 + s) % cfg.dprime + s * cfg.dprime,
                    az=1.0 + 1.5 * s, el=0.5 * (s % 3), amp=1.0) for s in range(cfg.bands)]
    re, im = synthesize(cfg, targets, rx, tx, amplitude=600, noise_rms=6, seed=3)

    # range stage against NumPy
    x_re, x_im, sat_range = range_stage(re, im, cfg)
    x = re + 1j * im
    x = x - np.floor(x.real.mean(axis=-1, keepdims=True) + 0.5) - 1j * np.floor(
        x.imag.mean(axis=-1, keepdims=True) + 0.5)
    ref = np.fft.fft(x * 32767 / 32768, axis=-1) / 2 ** bin(cfg.range_scale).count("1")
    q = sqnr_db(ref, x_re + 1j * x_im)
    check("range stage against numpy.fft", q > 50 and sat_range == 0, f"{q:.1f} dB")

    # Doppler stage against NumPy, fed with the model's own cube
    d_re, d_im, sat_doppler = doppler_stage(x_re, x_im, cfg)
    col = np.transpose(x_re + 1j * x_im, (2, 1, 0))
    ref = np.fft.fft(col * 32767 / 32768, axis=-1) / 2 ** bin(cfg.doppler_scale).count("1")
    q = sqnr_db(ref, d_re + 1j * d_im)
    check("Doppler stage against numpy.fft", q > 50 and sat_doppler == 0, f"{q:.1f} dB")

    # floating-point twin against a NumPy chain
    d_float, _ = float_frame(re, im, cfg)
    xf = (re + 1j * im) - (re + 1j * im).mean(axis=-1, keepdims=True)
    yf = np.fft.fft(xf * 32767 / 32768, axis=-1) / 2 ** bin(cfg.range_scale).count("1")
    df = np.fft.fft(np.transpose(yf, (2, 1, 0)) * 32767 / 32768, axis=-1) / 2 ** bin(cfg.doppler_scale).count("1")
    check("float twin against numpy.fft chain", np.allclose(d_float, df, rtol=1e-9, atol=1e-6))

    # detections: one target per DDMA band, found with its shift
    res = process_frame(re, im, cfg)

    # float twin's NCI and CFAR find the same targets
    d_float, shift_float = float_frame(re, im, cfg)
    nci_float = float_nci(d_float, shift_float, cfg)
    float_det, _ = float_cfar(nci_float, cfg)
    cells = [(tgt["range"], tgt["doppler"] % cfg.dprime) for tgt in targets]
    close = all(abs(nci_float[c] - res.nci[c]) < 0.01 * res.nci[c] for c in cells)
    check("float twin NCI at the targets within 1%", close)
    check("float twin CFAR finds every target", all(float_det[c] for c in cells))
    for s, tgt in enumerate(targets):
        hits = [c for c in res.cells if c.range_bin == tgt["range"] and c.doppler == tgt["doppler"]]
        ok = len(hits) == 1 and hits[0].shift == s
        detail = f"shift {hits[0].shift}, az {hits[0].az / 64:.2f}" if hits else "missing"
        check(f"target in band {s} detected", ok, detail)
        if hits:
            err = abs(hits[0].az / 64 - tgt["az"])
            check(f"target in band {s} azimuth", err < 0.5, f"{err:.3f} bins")

    # CFAR range window slides inward and keeps 2T cells
    check("range window at r=0", range_training(0, 64, 2, 4) == [3, 4, 5, 6, 7, 8, 9, 10])
    check("range window at r=63", sorted(range_training(63, 64, 2, 4)) == [53, 54, 55, 56, 57, 58, 59, 60])
    check("range window inside", range_training(20, 64, 1, 2) == [17, 18, 22, 23])

    # order statistic: the specification's example, ties ordered by value only
    check("X_k of 7, 3, 7, 5", [order_statistic([7, 3, 7, 5], k) for k in range(1, 5)] == [3, 5, 7, 7])

    # CA and OS against a separate transcription, every rank, window size and edge
    rng = np.random.default_rng(11)
    cases = 0
    mismatches = 0
    for dims in (0, 1, 2):
        for tr in (0, 1, 2, 3):
            for td in (0, 1, 2, 3, 4):
                n = 2 * (2 + (1 << tr)) + 3 + int(rng.integers(0, 6))
                dp = max(2 * (1 + (1 << td)) + 1, 4)
                nci = rng.integers(0, 12, size=(n, dp)) * int(rng.choice([1, 1000, 1 << 24]))
                for range_os in (0, 1):
                    for doppler_os in (0, 1):
                        ranks_r = range(1, (2 << tr) + 1) if range_os else [0]
                        ranks_d = range(1, (2 << td) + 1) if doppler_os else [0]
                        for kr in ranks_r:
                            for kd in ([*ranks_d][::3] + [max(ranks_d)]):
                                cfg = HeadConfig(cfar_dims=dims, range_guard=int(rng.integers(0, 3)),
                                                 range_train_log2=tr, doppler_guard=1,
                                                 doppler_train_log2=td, range_os=range_os,
                                                 doppler_os=doppler_os, range_rank=kr,
                                                 doppler_rank=kd,
                                                 range_alpha=int(rng.integers(256, 3000)),
                                                 doppler_alpha=int(rng.integers(256, 3000)))
                                det, noise = cfar(nci, cfg)
                                ref_det, ref_noise = cfar_reference(nci, cfg)
                                cases += 1
                                if not (np.array_equal(det, ref_det)
                                        and all(int(a) == int(b) for a, b in
                                                zip(noise.ravel(), ref_noise.ravel()))):
                                    mismatches += 1

                                # the float twin decides the same on integer NCI, and its OS
                                # noise is exact
                                fdet, fnoise = float_cfar(nci.astype(np.float64), cfg)
                                if not np.array_equal(fdet, det):
                                    mismatches += 1
                                all_os = ((dims == 2 or range_os) and (dims == 1 or doppler_os))
                                if all_os and not np.array_equal(fnoise, noise.astype(np.float64)):
                                    mismatches += 1
    check("CFAR against a separate transcription and the float twin", mismatches == 0,
          f"{cases} settings, {mismatches} mismatches")

    # a strong target masks its weak neighbour under CA, and OS finds it
    nci = np.full((32, 8), 100, dtype=np.int64)
    nci[10, 3] = 100000
    nci[12, 3] = 2000
    base = dict(cfar_dims=1, range_guard=0, range_train_log2=1, range_alpha=8 * 256)
    ca_det, _ = cfar(nci, HeadConfig(**base))
    os_det, os_noise = cfar(nci, HeadConfig(**base, range_os=1, range_rank=2))
    check("masked neighbour missed by CA", ca_det[10, 3] and not ca_det[12, 3])
    check("masked neighbour found by OS", os_det[10, 3] and os_det[12, 3] and os_noise[12, 3] == 100)

    # the same at 16 range training cells, eight per side
    base = dict(cfar_dims=1, range_guard=1, range_train_log2=3, range_alpha=8 * 256)
    ca_det, _ = cfar(nci, HeadConfig(**base))
    os_det, os_noise = cfar(nci, HeadConfig(**base, range_os=1, range_rank=12))
    check("masked neighbour missed by CA at 16 cells", ca_det[10, 3] and not ca_det[12, 3])
    check("masked neighbour found by OS at 16 cells",
          os_det[10, 3] and os_det[12, 3] and os_noise[12, 3] == 100)

    # SNR code
    check("L(x)", [log_code(v) for v in (0, 1, 2, 3, 8, 15, 16, 255)] == [0, 0, 8, 12, 24, 31, 32, 63])
    check("SNR clamp", snr_code(1, 1 << 20) == 0 and snr_code(1 << 40, 1) == 255)

    # parabolic interpolation
    check("parabola symmetric", parabolic([1, 4, 9, 4], 2) == 128)
    check("parabola toward the larger side", parabolic([0, 10, 8, 0], 1) < 64 + 32 and parabolic([0, 10, 8, 0], 1) > 64)
    check("parabola wraps below bin 0", parabolic([10, 8, 0, 9], 0) == 246)

    # record packing
    rec = pack_point(2, 0x1234, res.cells[0])
    f = unpack(rec)
    check("record round trip", f["type"] == 1 and f["head"] == 2 and f["frame"] == 0x1234
          and f["range_bin"] == res.cells[0].range_bin and f["power"] == res.cells[0].power)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
