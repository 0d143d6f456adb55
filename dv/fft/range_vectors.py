#!/usr/bin/env python3
"""Stimulus, expected values and the SQNR check for the range pipeline testbench.

  range_vectors.py gen BUILD_DIR     write range_stim_<p>.txt and range_expect_<p>.txt
  range_vectors.py check BUILD_DIR   SQNR of the 1,024-point tone in range_dump_0.txt
"""

import sys
from pathlib import Path

import numpy as np

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "model"))

from sfr_model.chain import range_stage  # noqa: E402
from sfr_model.config import HeadConfig  # noqa: E402
from sfr_model.fft import bitrev_perm  # noqa: E402

LANES = 4
SEED = 20240612
SQNR_TARGET_DB = 66.0
TONE_AMPLITUDE = 0.95 * 32767
TONE_BIN = 137
IDLE = "0 " * 10 + " ".join(["0000"] * (3 * LANES))


def hex16(v):
    return "%04x" % (int(v) & 0xFFFF)


def job_lines(job):
    """Stimulus lines and expected output lines of one job."""
    log2, scale, head, slot, epoch, chirp, rx, window, x_re, x_im = job
    n = 1 << log2
    cfg = HeadConfig(range_log2=log2, dc_enable=0, range_scale=scale, range_window=list(window))
    y_re, y_im, mask = range_stage(x_re.astype(np.int64), x_im.astype(np.int64), cfg)
    perm = bitrev_perm(log2)
    y_re = y_re[perm]
    y_im = y_im[perm]
    stim = []
    expect = []
    beats = n // LANES
    for beat in range(beats):
        lanes = range(LANES * beat, LANES * beat + LANES)
        head_fields = "1 %d %d %x %x %x %x %x %x %03x" % (beat == 0, beat == beats - 1, head, slot,
                                                           epoch, chirp, rx, log2, scale)
        values = " ".join(hex16(window[i]) for i in lanes)
        values += " " + " ".join(hex16(x_re[i]) + " " + hex16(x_im[i]) for i in lanes)
        stim.append(head_fields + " " + values)
        last = beat == beats - 1
        outs = " ".join(hex16(y_re[i]) + " " + hex16(y_im[i]) for i in lanes)
        expect.append("%d %d %02x %x %x %x %x %x %x %03x %s" % (beat == 0, last, beat, head, slot,
                                                              epoch, chirp, rx, log2,
                                                              mask if last else 0, outs))
    return stim, expect, mask


def tone_job():
    n = 1024
    t = np.arange(n)
    x = TONE_AMPLITUDE * np.exp(2j * np.pi * TONE_BIN * t / n + 0.3j)
    return (10, 0x3FF, 0, 0, 1, 5, 2, np.full(n, 32767), np.round(x.real).astype(np.int64),
            np.round(x.imag).astype(np.int64))


def random_job(rng, log2=None, scale=None, dc=False):
    log2 = int(rng.integers(6, 11)) if log2 is None else log2
    n = 1 << log2
    scale = int(rng.integers(0, 1 << log2)) | 0x3F0 & ((1 << log2) - 1) if scale is None else scale
    window = rng.integers(-32768, 32768, n)
    if dc:
        window = np.full(n, 32767)
        x_re = np.full(n, 32767)
        x_im = np.full(n, -32768)
    else:
        x_re = rng.integers(-32768, 32768, n)
        x_im = rng.integers(-32768, 32768, n)
    return (log2, scale, int(rng.integers(0, 4)), int(rng.integers(0, 2)), int(rng.integers(0, 16)),
            int(rng.integers(0, 512)), int(rng.integers(0, 16)), window, x_re, x_im)


def gen(build):
    rng = np.random.default_rng(SEED)
    plans = [[tone_job()], []]

    # Pipe 0: the tone, then back-to-back jobs of every size
    for log2 in range(6, 11):
        plans[0].append(random_job(rng, log2=log2))
    last_unscaled = 0x3FF & ~(1 << 9)
    plans[0].append(random_job(rng, log2=10, scale=last_unscaled, dc=True))

    # Pipe 1: random sizes and scaling with gaps
    for _ in range(8):
        plans[1].append(random_job(rng))
    for pipe, jobs in enumerate(plans):
        stim = [IDLE] * (3 + 7 * pipe)
        expect = []
        masks = []
        for index, job in enumerate(jobs):
            job_stim, job_expect, mask = job_lines(job)
            if pipe == 1:
                stim += [IDLE] * int(rng.integers(0, 6))
            stim += job_stim
            expect += job_expect
            masks.append(mask)
        stim += [IDLE] * 4
        (build / ("range_stim_%d.txt" % pipe)).write_text("\n".join(stim) + "\n")
        (build / ("range_expect_%d.txt" % pipe)).write_text("\n".join(expect) + "\n")
        print("range vectors: pipe %d, %d jobs, saturation masks %s"
              % (pipe, len(jobs), " ".join("%03x" % m for m in masks)))


def sqnr(build):
    dump = build / "range_dump_0.txt"
    if not dump.exists():
        print("range SQNR: no dump at %s" % dump)
        print("0 passed, 1 failed")
        return 1
    values = []
    for line in dump.read_text().splitlines()[:256]:
        fields = [int(v, 16) for v in line.split()]
        fields = [v - 65536 if v >= 32768 else v for v in fields]
        values += [fields[2 * k] + 1j * fields[2 * k + 1] for k in range(LANES)]
    if len(values) != 1024:
        print("range SQNR: tone job has %d outputs" % len(values))
        print("0 passed, 1 failed")
        return 1
    got = np.array(values)[bitrev_perm(10)]
    _, _, _, _, _, _, _, window, x_re, x_im = tone_job()
    x = (x_re + 1j * x_im) * (window / 32768.0)
    reference = np.fft.fft(x) / 1024
    err = np.sum(np.abs(got - reference) ** 2)
    db = 10 * np.log10(np.sum(np.abs(reference) ** 2) / err)
    print("range FFT SQNR at 1024 points: %.1f dB (target %.1f)" % (db, SQNR_TARGET_DB))
    ok = db >= SQNR_TARGET_DB
    print("%d passed, %d failed" % (int(ok), int(not ok)))
    return 0 if ok else 1


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in ("gen", "check"):
        print(__doc__)
        return 2
    build = Path(sys.argv[2])
    build.mkdir(parents=True, exist_ok=True)
    if sys.argv[1] == "gen":
        gen(build)
        return 0
    return sqnr(build)


if __name__ == "__main__":
    sys.exit(main())
