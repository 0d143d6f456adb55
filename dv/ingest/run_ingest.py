#!/usr/bin/env python3
"""Run directed interference and window cases through ingest and compare every range beat.

The expected samples are computed here from the interface specification
("DC removal", "Interference zeroing" and "Range window table"), not from the design.
"""

import argparse
import math
import os
import random
import re
import subprocess
import sys
from pathlib import Path

# name, seed, N log2, chirps log2, RX, frames, DC, intf, threshold, guard, taper log2, wide, gap,
# and whether the case must reach every kind of span
CASES = [
    ("one_rx_back_to_back", 1, 6, 5, 1, 2, 0, 1, 768, 5, 3, 64, 0, True),
    ("four_rx_paced", 2, 7, 5, 4, 2, 1, 1, 1024, 20, 6, 40, 3, True),
    ("hard_zero_no_guard", 3, 6, 5, 2, 1, 1, 1, 640, 0, 0, 10, 1, False),
    ("long_guard_wide", 4, 8, 5, 2, 1, 0, 1, 900, 60, 5, 30, 0, True),
    ("largest_n_full_guard", 6, 10, 5, 1, 1, 1, 1, 700, 255, 6, 0, 2, True),
    ("threshold_saturated", 7, 6, 5, 2, 1, 0, 1, 65535, 3, 2, 128, 0, False),
    ("mitigation_off", 5, 6, 5, 3, 1, 1, 0, 768, 5, 3, 64, 1, False),
]

# Window bank cases, run on the full build and at RANGE_FFT_SIZE 256. Frame 0 reads bank 1 and
# frame 1 reads bank 0, which is written with all 1,024 entries while frame 0 is streamed.
WINDOW_CASES = [
    ("window_banks", 8, 8, 5, 1, 2, 0, 0, 768, 0, 0, 0, 0, False),
]
SLOT_BANKS = (1, 0)


def sat16(v):
    return max(-32768, min(32767, v))


def taper_table():
    return [math.floor(16384.0 * (1.0 - math.cos(math.pi * j / 64)) + 0.5) for j in range(64)]


def make_frames(rng, n, chirps, num_rx, frames):
    """Noise and a tone in every channel, with bursts placed as a foreign chirp would."""
    out = []
    for _ in range(frames):
        frame = []
        # burst positions in chirp time, the same for every channel
        bursts = {}
        for c in range(chirps):
            kind = rng.random()
            if kind < 0.35:
                start = rng.randrange(0, n - 4)
                bursts.setdefault(c, []).append((start, min(n, start + rng.randrange(2, 12))))
            elif kind < 0.5:
                # across the boundary into the next chirp
                length = rng.randrange(2, 8)
                bursts.setdefault(c, []).append((n - length, n))
                if c + 1 < chirps:
                    bursts.setdefault(c + 1, []).append((0, rng.randrange(0, 6)))
            elif kind < 0.55:
                # ends exactly on the boundary, so only the carry reaches the next chirp
                bursts.setdefault(c, []).append((n - 3, n))
            elif kind < 0.6:
                # a wide burst
                start = rng.randrange(0, n // 2)
                bursts.setdefault(c, []).append((start, start + n // 3))
        for c in range(chirps):
            chirp = []
            for r in range(num_rx):
                samples = []
                for i in range(n):
                    phase = 2 * math.pi * (0.11 * i + 0.3 * r + 0.05 * c)
                    re_v = int(round(900 * math.cos(phase) + rng.gauss(0, 150))) + 40
                    im_v = int(round(900 * math.sin(phase) + rng.gauss(0, 150))) - 25
                    for start, end in bursts.get(c, []):
                        if start <= i < end:
                            re_v = rng.choice([-1, 1]) * rng.randrange(15000, 32768)
                            im_v = rng.choice([-1, 1]) * rng.randrange(15000, 32768)
                    samples.append((sat16(re_v), sat16(im_v)))
                chirp.append(samples)
            frame.append(chirp)
        out.append(frame)
    # one full-scale negative sample, whose magnitude is 32768 per part
    out[0][1][0][5] = (-32768, -32768)
    return out


def beat_lines(frames, n, num_rx, rng, gap):
    lines = []
    per = n // 4
    for frame in frames:
        chirps = len(frame)
        frame_start = len(lines)
        for c in range(chirps):
            for r in range(num_rx):
                for b in range(per):
                    user = 0
                    if c == 0 and r == 0 and b == 0:
                        user |= 1
                    if r == 0 and b == 0:
                        user |= 2
                    last = int(r == num_rx - 1 and b == per - 1)
                    if last and c == chirps - 1:
                        user |= 4
                    data = 0
                    for lane in range(4):
                        re_v, im_v = frame[c][r][4 * b + lane]
                        data |= ((re_v & 0xFFFF) | ((im_v & 0xFFFF) << 16)) << (32 * lane)
                    idle = rng.randrange(0, gap + 1) if gap else 0
                    lines.append(f"{user:x} {last:x} {data:032x} {idle}")
        # pause before every frame
        head, _, _ = lines[frame_start].rpartition(" ")
        lines[frame_start] = f"{head} 50"
    return lines


def expected(frames, n, num_rx, dc_enable, intf, threshold, guard, k, wide):
    """Range beats and wide counts of the interface specification, frame after frame."""
    log2n = n.bit_length() - 1
    table = taper_table()
    level = [None] * 16
    beats = []
    cover = {"carry": 0, "carry_only": 0, "clipped_end": 0, "clipped_start": 0, "partial": 0}
    wide_total = 0
    wide_last_frame = 0
    for frame in frames:
        carry = [0] * 16
        wide_frame = 0
        for c, chirp in enumerate(frame):
            for r in range(num_rx):
                x = chirp[r]
                mags = [abs(a) + abs(b) for a, b in x]
                mean = (sum(mags) + n // 2) >> log2n
                if dc_enable:
                    dc_re = (sum(a for a, _ in x) + n // 2) >> log2n
                    dc_im = (sum(b for _, b in x) + n // 2) >> log2n
                else:
                    dc_re = dc_im = 0
                flagged = []
                if intf and level[r] is not None:
                    t = min((level[r] * threshold) >> 8, 65536)
                    flagged = [i for i in range(n) if mags[i] > t]
                spans = []
                carry_in = carry[r] if c > 0 else 0
                if flagged:
                    first, last = flagged[0], flagged[-1]
                    s = max(first - guard, 0)
                    e = min(last + guard, n - 1)
                    spans.append((s, e))
                    carry[r] = max(last + guard - (n - 1), 0)
                    if (e - s + 1) * 256 > wide * n:
                        wide_frame += 1
                else:
                    carry[r] = 0
                if carry_in > 0:
                    spans.append((0, carry_in - 1))
                    cover["carry"] += 1
                    cover["carry_only"] += int(not flagged)
                if flagged:
                    cover["clipped_end"] += int(flagged[-1] + guard > n - 1)
                    cover["clipped_start"] += int(flagged[0] - guard < 0)
                level[r] = mean
                out = []
                for i in range(n):
                    w = 32768
                    if spans:
                        d = min(max(s - i, i - e, 0) for s, e in spans)
                        if d < (1 << k):
                            w = table[d << (6 - k)]
                            cover["partial"] += int(w != 0)
                    y_re = sat16(x[i][0] - dc_re)
                    y_im = sat16(x[i][1] - dc_im)
                    z_re = sat16((y_re * w + (1 << 14)) >> 15)
                    z_im = sat16((y_im * w + (1 << 14)) >> 15)
                    out.append((z_re, z_im))
                for b in range(n // 4):
                    beats.append((c, r, out[4 * b:4 * b + 4]))
        wide_total += wide_frame
        wide_last_frame = wide_frame
    return beats, wide_total, wide_last_frame, cover


def window_writes(rng):
    """Table writes as software loads 1,024 entries: bank 1 of head 0 (and of head 1, which is
    never streamed) before the stream, then bank 0 of head 0 beside the first frame."""
    writes = [(0, 0, 1, e, rng.randrange(0x10000)) for e in range(1024)]
    writes += [(0, 1, 1, e, rng.randrange(0x10000)) for e in range(256)]
    writes += [(1, 0, 0, e, rng.randrange(0x10000)) for e in range(1024)]
    return writes


def expected_windows(writes, range_size, n, frames):
    """Coefficients of every beat of each frame: the last write of each entry of the bank that
    the frame's slot names, where entries at and above the build's range size are not held."""
    table = {}
    for _, head, bank, entry, value in writes:
        if head == 0 and entry < range_size:
            table[(bank, entry)] = value
    out = []
    for f in range(frames):
        bank = SLOT_BANKS[f % 2]
        out.append([[table[(bank, 4 * b + lane)] for lane in range(4)] for b in range(n // 4)])
    return out


def run_case(sim, build, case, range_size=1024, window=False):
    (name, seed, log2n, chirp_log2, num_rx, nframes, dc, intf, thr, guard, k, wide, gap,
     must_cover) = case
    n = 1 << log2n
    chirps = 1 << chirp_log2
    rng = random.Random(seed)
    frames = make_frames(rng, n, chirps, num_rx, nframes)
    label = name if range_size == 1024 else f"{name}_n{range_size}"
    beat_path = build / f"{label}_beats.txt"
    out_path = build / f"{label}_out.txt"
    lines = beat_lines(frames, n, num_rx, rng, gap)
    beat_path.write_text("\n".join(lines) + "\n")
    cmd = [str(sim), f"+range_log2={log2n}", f"+chirp_log2={chirp_log2}", f"+num_rx={num_rx}",
           f"+dc_enable={dc}", f"+intf_enable={intf}", f"+threshold={thr}", f"+guard={guard}",
           f"+taper_log2={k}", f"+wide={wide}", f"+beats={beat_path}", f"+out={out_path}",
           "+cycles=2000000", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if window:
        writes = window_writes(rng)
        table_path = build / f"{label}_tables.txt"
        table_path.write_text("".join(f"{p} {h} {b} {e} {v:04x}\n" for p, h, b, e, v in writes))
        cmd += [f"+tables={table_path}", f"+bank_slot0={SLOT_BANKS[0]}",
                f"+bank_slot1={SLOT_BANKS[1]}"]
    # coverage data of each run, when the testbench is built with coverage
    if os.environ.get("SFR_COVERAGE_DIR"):
        cmd.append(f"+verilator+coverage+file+{os.environ['SFR_COVERAGE_DIR']}/unit_ingest_{label}.dat")
    print(f"ingest: running {label} at RANGE_FFT_SIZE {range_size}", flush=True)
    # the limit only stops a hung simulator; +cycles ends every run
    try:
        result = subprocess.run(cmd, capture_output=True, text=True, timeout=3600)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        output = "no result after 3600 s, simulator stopped\n"
    (build / f"{label}.log").write_text(output)
    errors = 0
    if "error" in output or "Assertion failed" in output or "watchdog" in output:
        for line in output.splitlines():
            if "error" in line or "Assertion" in line or "watchdog" in line:
                print(f"  {line}")
        errors += 1
    match = re.search(r"result beats (\d+) wide_events (\d+) slot_wide (\d+) (\d+) accepts (\d+)",
                      output)
    if match is None:
        print(f"ingest: {label} FAIL (no result line)")
        return False
    want_beats, want_wide, want_last, cover = expected(frames, n, num_rx, dc, intf, thr, guard,
                                                       k, wide)
    got = []
    got_windows = []
    for line in out_path.read_text().splitlines():
        fields = line.split()
        bits = int(fields[3], 16)
        window_bits = int(fields[4], 16)
        got_windows.append([(window_bits >> (16 * lane)) & 0xFFFF for lane in range(4)])
        lanes = []
        for lane in range(4):
            word = (bits >> (32 * lane)) & 0xFFFFFFFF
            re_v, im_v = word & 0xFFFF, word >> 16
            lanes.append((re_v - 65536 if re_v >= 32768 else re_v,
                          im_v - 65536 if im_v >= 32768 else im_v))
        got.append((int(fields[1]), int(fields[2]), lanes))
    if len(got) != len(want_beats):
        print(f"  {len(got)} beats out, expected {len(want_beats)}")
        errors += 1
    mismatches = 0
    zeroed = 0
    for index, (g, w) in enumerate(zip(got, want_beats)):
        zeroed += sum(1 for s in w[2] if s == (0, 0))
        if g != w:
            if mismatches < 5:
                print(f"  beat {index} (chirp {w[0]} rx {w[1]}): got {g[2]}, expected {w[2]}")
            mismatches += 1
    if mismatches:
        print(f"  {mismatches} beats differ")
        errors += 1
    if window:
        # beats come out frame by frame, chirp by chirp and channel by channel
        want_windows = []
        for frame in expected_windows(writes, range_size, n, nframes):
            want_windows += frame * (chirps * num_rx)
        if len(got_windows) != len(want_windows):
            print(f"  {len(got_windows)} window beats, expected {len(want_windows)}")
            errors += 1
        window_mismatches = 0
        per_frame = len(want_windows) // nframes
        for index, (g, w) in enumerate(zip(got_windows, want_windows)):
            if g != w:
                if window_mismatches < 5:
                    print(f"  beat {index} (frame {index // per_frame}, bank "
                          f"{SLOT_BANKS[(index // per_frame) % 2]}): window {g}, expected {w}")
                window_mismatches += 1
        if window_mismatches:
            print(f"  {window_mismatches} beats carry the wrong window coefficients")
            errors += 1
        print(f"  {len(want_windows)} beats with window coefficients of banks "
              f"{', '.join(str(SLOT_BANKS[f % 2]) for f in range(nframes))}")
    slot_wide = int(match.group(3)) + int(match.group(4))
    accepts = int(match.group(5))
    last_slot_wide = int(match.group(3)) if accepts % 2 == 1 else int(match.group(4))
    if int(match.group(2)) != want_wide:
        print(f"  {match.group(2)} wide events, expected {want_wide}")
        errors += 1
    if last_slot_wide != want_last:
        print(f"  last frame's wide count {last_slot_wide}, expected {want_last}")
        errors += 1
    print(f"  {len(got)} beats, {zeroed} zeroed samples expected, {want_wide} wide "
          f"channel-chirps (slot counts sum {slot_wide})")
    print("  channel-chirps with a carry-in {carry} ({carry_only} with no own span), spans clipped "
          "at the end {clipped_end} and at the start {clipped_start}, tapered samples "
          "{partial}".format(**cover))
    if must_cover and min(cover.values()) == 0:
        print("  the case does not reach every span kind")
        errors += 1
    ok = errors == 0
    print(f"ingest: {label} {'PASS' if ok else 'FAIL'}")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--sim-reduced", required=True,
                        help="testbench built with RANGE_FFT_SIZE 256")
    parser.add_argument("--build", required=True)
    args = parser.parse_args()
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    runs = [(Path(args.sim), case, 1024, False) for case in CASES]
    runs += [(Path(args.sim), case, 1024, True) for case in WINDOW_CASES]
    runs += [(Path(args.sim_reduced), case, 256, True) for case in WINDOW_CASES]
    passed = failed = 0
    for sim, case, range_size, window in runs:
        if run_case(sim, build, case, range_size, window):
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
