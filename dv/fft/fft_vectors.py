#!/usr/bin/env python3
"""Stimulus, expected values and NumPy checks for the FFT core testbench.

  fft_vectors.py gen BUILD_DIR     write core<M>_stim.txt and core<M>_expect.txt
  fft_vectors.py check BUILD_DIR   compare core<M>_dump.txt with NumPy (SQNR)

M is the core's MAX_LOG2: 10 for range, 9 for Doppler and 4 for elevation.
"""

import json
import sys
from pathlib import Path

import numpy as np

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "model"))

from sfr_model.fft import fft_fixed, to_natural  # noqa: E402

CORE_SIZES = (10, 9, 4)
LANES = 4
DATA_W = 20
SEED = 20240611
SQNR_TARGET_DB = 66.0
FULL = (1 << (DATA_W - 1)) - 1
FULL_SCALE_JOBS = ("tone", "random", "back-to-back")
IDLE = "0 0 0 0 000 0000 " + " ".join(["00000"] * (2 * LANES))


def hex_w(v, w):
    return "%0*x" % ((w + 3) // 4, int(v) & ((1 << w) - 1))


def tone(n, rng, amplitude):
    k = rng.integers(1, n)
    phase = rng.uniform(0, 2 * np.pi)
    t = np.arange(n)
    x = amplitude * np.exp(1j * (2 * np.pi * k * t / n + phase))
    return np.round(x.real) + 1j * np.round(x.imag)


def noise(n, rng, bits):
    top = 1 << (bits - 1)
    return rng.integers(-top, top, n) + 1j * rng.integers(-top, top, n)


def build_jobs(rng, max_log2):
    """Return the job list: (name, log2, scale, gap, samples)."""
    jobs = []
    full_scale = (1 << max_log2) - 1

    # Tones and random data at every size, every stage scaled
    for log2 in range(2, max_log2 + 1):
        n = 1 << log2
        jobs.append(("tone", log2, full_scale, 3, tone(n, rng, 0.95 * FULL)))
        jobs.append(("random", log2, full_scale, 0, noise(n, rng, DATA_W)))

    # Random data and random scaling, saturating wherever the model says so
    for log2 in range(2, max_log2 + 1):
        n = 1 << log2
        scale = int(rng.integers(0, 1 << log2))
        jobs.append(("random-scale", log2, scale, int(rng.integers(0, 5)), noise(n, rng, 12)))

    # Back-to-back jobs of mixed sizes with no idle cycle
    for _ in range(24):
        log2 = int(rng.integers(2, max_log2 + 1))
        n = 1 << log2
        jobs.append(("back-to-back", log2, full_scale, 0, noise(n, rng, DATA_W)))

    # Full-scale DC with the last stage unscaled, so only the last stage saturates
    for log2 in range(2, max_log2 + 1):
        n = 1 << log2
        scale = ((1 << log2) - 1) & ~(1 << (log2 - 1))
        jobs.append(("last-stage-sat", log2, scale, 1, np.full(n, FULL + 1j * FULL)))

    # First difference of exactly -2^19 in the last quarter, so only the -j rotation saturates
    for log2 in (4, 6):
        if log2 > max_log2:
            continue
        n = 1 << log2
        x = np.zeros(n, dtype=complex)
        x[n // 4:n // 2] = -(1 << 18)
        x[3 * n // 4:] = 1 << 18
        scale = ((1 << log2) - 1) & ~1
        jobs.append(("minus-j-sat", log2, scale, 2, x))
    return jobs


def gen(build, max_log2):
    rng = np.random.default_rng(SEED + max_log2)
    jobs = build_jobs(rng, max_log2)
    stim = []
    expect = []
    meta = []
    for index, (name, log2, scale, gap, x) in enumerate(jobs):
        n = 1 << log2
        y, mask = fft_fixed(x, log2, scale)
        if name == "minus-j-sat" and not mask & 1:
            raise SystemExit("fft vectors: job %d does not saturate in the -j rotation" % index)
        if name == "last-stage-sat" and mask != 1 << (log2 - 1):
            raise SystemExit("fft vectors: job %d saturates stages %x, not only the last" % (index, mask))
        for _ in range(gap):
            stim.append(IDLE)
        for beat in range(n // LANES):
            lanes = x[LANES * beat:LANES * beat + LANES]
            values = " ".join(hex_w(v.real, DATA_W) + " " + hex_w(v.imag, DATA_W) for v in lanes)
            stim.append("1 %d %d %x %03x %04x %s" % (beat == 0, beat == n // LANES - 1, log2, scale, index, values))
            outs = y[LANES * beat:LANES * beat + LANES]
            values = " ".join(hex_w(v.real, DATA_W) + " " + hex_w(v.imag, DATA_W) for v in outs)
            last = beat == n // LANES - 1
            expect.append("%d %d %04x %03x %s" % (beat == 0, last, index, mask if last else 0, values))
        meta.append({"name": name, "log2": log2, "scale": scale, "mask": mask,
                     "input": [[float(v.real), float(v.imag)] for v in x]})
    stim += [IDLE] * 8
    build.mkdir(parents=True, exist_ok=True)
    (build / ("core%d_stim.txt" % max_log2)).write_text("\n".join(stim) + "\n")
    (build / ("core%d_expect.txt" % max_log2)).write_text("\n".join(expect) + "\n")
    (build / ("core%d_jobs.json" % max_log2)).write_text(json.dumps(meta))
    print("fft vectors: MAX_LOG2 %d, %d jobs, %d input cycles, %d output beats"
          % (max_log2, len(jobs), len(stim), len(expect)))


def signed(v, w):
    v = int(v, 16)
    return v - (1 << w) if v >= 1 << (w - 1) else v


def sqnr_db(reference, measured):
    err = np.sum(np.abs(measured - reference) ** 2)
    sig = np.sum(np.abs(reference) ** 2)
    if err == 0:
        return float("inf")
    return 10 * np.log10(sig / err)


def check(build, max_log2):
    """Return (passed, failed) of the NumPy comparison for one core size."""
    meta = json.loads((build / ("core%d_jobs.json" % max_log2)).read_text())
    dump_path = build / ("core%d_dump.txt" % max_log2)
    if not dump_path.exists():
        print("fft numpy check: no dump at %s" % dump_path)
        return 0, 1
    beats = {}
    for line in dump_path.read_text().splitlines():
        fields = line.split()
        tag = int(fields[0], 16)
        values = [signed(v, DATA_W) for v in fields[1:]]
        beats.setdefault(tag, []).extend(values[2 * k] + 1j * values[2 * k + 1] for k in range(LANES))
    passed = failed = 0
    for index, job in enumerate(meta):
        full = (1 << job["log2"]) - 1
        # The SQNR target is for near-full-scale inputs with every stage scaled
        if job["name"] not in FULL_SCALE_JOBS or (job["scale"] & full) != full or job["mask"] != 0:
            continue
        x = np.array([a + 1j * b for a, b in job["input"]])
        n = 1 << job["log2"]
        got = np.array(beats.get(index, []))
        if got.shape[0] != n:
            print("fft numpy check: MAX_LOG2 %d job %d %s N=%d has %d outputs"
                  % (max_log2, index, job["name"], n, got.shape[0]))
            failed += 1
            continue
        reference = np.fft.fft(x) / n
        measured = to_natural(got, job["log2"])
        db = sqnr_db(reference, measured)
        ok = db >= SQNR_TARGET_DB
        print("fft numpy check: MAX_LOG2 %2d job %2d %-12s N=%4d SQNR %5.1f dB %s"
              % (max_log2, index, job["name"], n, db, "ok" if ok else "FAIL"))
        passed += ok
        failed += not ok
    return passed, failed


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in ("gen", "check"):
        print(__doc__)
        return 2
    build = Path(sys.argv[2])
    if sys.argv[1] == "gen":
        for max_log2 in CORE_SIZES:
            gen(build, max_log2)
        return 0
    passed = failed = 0
    for max_log2 in CORE_SIZES:
        p, f = check(build, max_log2)
        passed += p
        failed += f
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
