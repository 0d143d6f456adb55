#!/usr/bin/env python3
"""Write the NCI frames of one detection bench case and the cells the model expects."""

import argparse
import itertools
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from sfr_model.chain import cfar  # noqa: E402
from sfr_model.config import HeadConfig  # noqa: E402

HEADS = 4
SLOTS = 2
LINE_CELLS = 8192
NCI_MAX = (1 << 32) - 1

# The frame-end marker's excess count holds at its all-ones value, as the summary's
# points_dropped does
EXCESS_MAX = (1 << 13) - 1


def range_settings():
    """Every range window size with CA, and every window size and rank with OS."""
    settings = [(0, t, 0) for t in range(5)]
    for t in range(4):
        settings += [(1, t, k) for k in range(1, (2 << t) + 1)]
    return settings


def doppler_settings():
    settings = [(0, t, 0) for t in range(5)]
    for t in range(5):
        settings += [(1, t, k) for k in range(1, (2 << t) + 1)]
    return settings


def fits(cfg):
    """The configuration check's limits that detection relies on."""
    h_r = cfg.range_guard + (1 << cfg.range_train_log2)
    h_d = cfg.doppler_guard + (1 << cfg.doppler_train_log2)
    if cfg.cfar_dims in (0, 1) and cfg.n < 2 * h_r + 1:
        return False
    if cfg.cfar_dims in (0, 2) and cfg.dprime < 2 * h_d + 1:
        return False
    if cfg.num_rx * cfg.bands < 8:
        return False
    return (2 * h_r + 1 + cfg.tile_rows) * cfg.dprime <= LINE_CELLS


def frame_config(rng, dims, range_setting, doppler_setting, dense=False):
    """Smallest frame that holds both windows, with a random margin and geometry. A dense
    frame has low thresholds and no point limit, so that its cells fill the queues."""
    range_os, range_train, range_rank = range_setting
    doppler_os, doppler_train, doppler_rank = doppler_setting
    for _ in range(200):
        cfg = HeadConfig(cfar_dims=dims, range_os=range_os, range_train_log2=range_train,
                         range_rank=range_rank, doppler_os=doppler_os,
                         doppler_train_log2=doppler_train, doppler_rank=doppler_rank,
                         range_guard=int(rng.integers(0, 4)), doppler_guard=int(rng.integers(0, 4)),
                         range_alpha=int(rng.integers(0, 17 * 256)),
                         doppler_alpha=int(rng.integers(0, 17 * 256)))
        h_d = cfg.doppler_guard + (1 << doppler_train)
        dprime_log2 = max(1, int(np.ceil(np.log2(2 * h_d + 1)))) if dims != 1 else 1
        dprime_log2 += int(rng.integers(0, 2))
        cfg.band_log2 = int(rng.integers(1, 5))
        cfg.chirp_log2 = dprime_log2 + cfg.band_log2
        cfg.range_log2 = int(rng.choice([6, 6, 7]))
        cfg.num_rx = int(rng.choice([1, 2, 4, 8, 16]))
        cfg.num_tx = 1
        cfg.tx_band = [0]
        cfg.point_limit = int(rng.choice([4096, 4096, 4096, 40, 3, 0]))
        if dense:
            cfg.range_alpha = int(rng.integers(0, 2 * 256))
            cfg.doppler_alpha = int(rng.integers(0, 2 * 256))
            cfg.point_limit = 4096
        if 5 <= cfg.chirp_log2 <= 9 and fits(cfg):
            return cfg
    raise ValueError(f"no frame fits {dims} {range_setting} {doppler_setting}")


def frame_values(rng, cfg):
    """Random NCI rows with many ties, some targets and an occasional full-scale value."""
    n, dp = cfg.n, cfg.dprime
    kind = rng.integers(0, 4)
    if kind == 0:
        nci = rng.integers(0, 4, size=(n, dp))
    elif kind == 1:
        nci = rng.integers(0, 1000, size=(n, dp)) * 37
    elif kind == 2:
        nci = rng.exponential(5000.0, size=(n, dp)).astype(np.int64)
    else:
        nci = rng.integers(NCI_MAX - 1000, NCI_MAX + 1, size=(n, dp))
        nci[rng.random((n, dp)) < 0.5] = 0
    targets = rng.random((n, dp)) < 0.04
    nci = np.where(targets, np.minimum(nci * int(rng.integers(4, 200)) + 1, NCI_MAX), nci)
    nci = np.minimum(nci, NCI_MAX).astype(np.int64)
    shift = rng.integers(0, cfg.bands, size=(n, dp))
    return nci, shift


def plan_frames(rng, case):
    """Settings per frame, so every rank and window size of each dimension appears."""
    ranges = range_settings()
    dopplers = doppler_settings()
    plan = []
    if case == "rate":
        return [(1, (1, 3, int(rng.integers(1, 17))), (0, 0, 0)) for _ in range(8)]
    if case in ("queue", "purge"):
        for d in dopplers[:12]:
            plan.append((len(plan) % 3, ranges[len(plan) % len(ranges)], d))
        return plan
    cycle = itertools.cycle(ranges)
    for i, d in enumerate(dopplers):
        plan.append((2 if i % 5 == 4 else 0, next(cycle), d))
    for i, r in enumerate(ranges):
        plan.append((1 if i % 2 == 0 else 0, r, dopplers[int(rng.integers(0, len(dopplers)))]))
    return plan


def rate_config(rng, range_setting):
    """Range OS alone over 16 training cells at N = 128 and D' = 64, so that the datapath
    spends one cycle per cell and the line reads set the pace."""
    range_os, range_train, range_rank = range_setting
    return HeadConfig(cfar_dims=1, range_os=range_os, range_train_log2=range_train,
                      range_rank=range_rank, range_guard=int(rng.integers(0, 4)),
                      range_alpha=int(rng.integers(256, 17 * 256)), band_log2=1, chirp_log2=7,
                      range_log2=7, num_rx=4, num_tx=1, tx_band=[0], point_limit=4096)


def excess_frames(rng):
    """Frames in which every cell is detected (both alphas 0, no zero NCI), with more excess
    detections than the marker's count holds: 8,192 (the first count that wraps), 16,381,
    exactly 8,191, 16,384, and a later frame of the first head with 4,096."""
    plan = [(0, 7, 7, 0), (1, 8, 7, 3), (2, 7, 7, 1), (3, 7, 8, 0), (0, 7, 7, 4096)]
    frames = []
    for head, range_log2, chirp_log2, point_limit in plan:
        cfg = HeadConfig(cfar_dims=0, range_guard=1, range_train_log2=1, doppler_guard=1,
                         doppler_train_log2=1, range_alpha=0, doppler_alpha=0, band_log2=1,
                         chirp_log2=chirp_log2, range_log2=range_log2, num_rx=4, num_tx=1,
                         tx_band=[0], point_limit=point_limit)
        if not fits(cfg):
            raise ValueError(f"excess frame of head {head} does not fit the line buffer")
        nci = rng.integers(1, 1000, size=(cfg.n, cfg.dprime)).astype(np.int64)
        shift = rng.integers(0, cfg.bands, size=(cfg.n, cfg.dprime))
        frames.append((head, cfg, nci, shift))
    return frames


def write_case(case, path, seed):
    rng = np.random.default_rng(seed)
    plan = [] if case == "excess" else plan_frames(rng, case)
    epochs = rng.integers(0, 16, size=(HEADS, SLOTS))
    frames = excess_frames(rng) if case == "excess" else []
    for i, (dims, r_set, d_set) in enumerate(plan):
        if case == "rate":
            cfg = rate_config(rng, r_set)
            frames.append((i % HEADS, cfg, *frame_values(rng, cfg)))
            continue
        cfg = frame_config(rng, dims, r_set, d_set, dense=case == "queue")
        if case == "purge":
            cfg.point_limit = 4096
        nci, shift = frame_values(rng, cfg)
        frames.append((i % HEADS, cfg, nci, shift))

    # a purge cuts frame 5 (head 1) and frame 10 (head 2) after part of their cells, and frame 4
    # (head 0) and frame 7 (head 3) turn stale without a purge
    purges = {}
    stales = {}
    if case == "purge":
        for f in (5, 10):
            size = frames[f][2].size
            purges[f] = int(rng.integers(size // 4, 3 * size // 4))
        for f in (4, 7):
            size = frames[f][2].size
            stales[f] = int(rng.integers(size // 4, 3 * size // 4))

    os.makedirs(path, exist_ok=True)
    stimulus = [f"heads {HEADS} frames {len(frames)} purges {len(purges) + len(stales)}"]
    for h in range(HEADS):
        stimulus.append("epochs " + " ".join(str(int(e)) for e in epochs[h]))
    for f, after in purges.items():
        stimulus.append(f"purge {f} {after}")
    for f, after in stales.items():
        stimulus.append(f"stale {f} {after}")
    expected = []
    counts = [0] * HEADS
    cells = 0
    detections = 0
    for index, (head, cfg, nci, shift) in enumerate(frames):
        slot = counts[head] % SLOTS
        counts[head] += 1
        epoch = int(epochs[head][slot])
        cut = index in purges or index in stales
        if cut:
            epochs[head][slot] = (epoch + 1) % 16
        stimulus.append(
            f"frame {head} {slot} {cfg.range_log2} {cfg.chirp_log2} {cfg.num_rx} {cfg.band_log2} "
            f"{cfg.cfar_dims} {cfg.range_os} {cfg.doppler_os} {cfg.range_guard} "
            f"{cfg.range_train_log2} {cfg.doppler_guard} {cfg.doppler_train_log2} "
            f"{cfg.range_alpha} {cfg.doppler_alpha} {cfg.range_rank} {cfg.doppler_rank} "
            f"{cfg.point_limit} {cfg.tile_rows}")
        for r in range(cfg.n):
            stimulus.append(" ".join(f"{int(v):x} {int(s):x}" for v, s in zip(nci[r], shift[r])))
        cells += nci.size

        # cells in range-bin then d' order, the point limit, then the frame-end marker
        det, noise = cfar(nci, cfg)
        found = [(r, d) for r in range(cfg.n) for d in range(cfg.dprime) if det[r, d]]
        detections += len(found)
        # a cut frame may show any prefix of its cells and no marker
        prefix = "cut " if cut else ""
        for r, d in found[:cfg.point_limit]:
            expected.append(f"{prefix}{head} {slot} {epoch} 0 {r} {d} {int(shift[r, d])} "
                            f"{int(nci[r, d]):x} {int(noise[r, d]):x} 0")
        excess = max(0, len(found) - cfg.point_limit)
        if not cut:
            expected.append(f"{head} {slot} {epoch} 1 - - - - - {min(excess, EXCESS_MAX)} {excess}")
    with open(os.path.join(path, "stimulus.txt"), "w") as f:
        f.write("\n".join(stimulus) + "\nend\n")
    with open(os.path.join(path, "expected.txt"), "w") as f:
        f.write("\n".join(expected) + "\n")
    # every window size and rank of each dimension, with that dimension enabled
    used_range = {(c.range_os, c.range_train_log2, c.range_rank if c.range_os else 0)
                  for _, c, _, _ in frames if c.cfar_dims in (0, 1)}
    used_doppler = {(c.doppler_os, c.doppler_train_log2, c.doppler_rank if c.doppler_os else 0)
                    for _, c, _, _ in frames if c.cfar_dims in (0, 2)}
    print(f"detect case {case}: {len(frames)} frames, {cells} cells, {detections} detections, "
          f"range settings {len(used_range)} of {len(range_settings())}, Doppler settings "
          f"{len(used_doppler)} of {len(doppler_settings())}, written to {path}")
    if case == "full" and (len(used_range) < len(range_settings())
                           or len(used_doppler) < len(doppler_settings())):
        raise SystemExit("detect case full: a window size or rank is missing")


def parse_item(line):
    """(head, fields) of one queue item, with the fields a frame-end marker carries only."""
    f = line.split()
    head, slot, epoch, frame_end = (int(v) for v in f[:4])
    if frame_end:
        return head, ("end", slot, epoch, int(f[9]))
    return head, ("cell", slot, epoch, int(f[4]), int(f[5]), int(f[6]), int(f[7], 16),
                  int(f[8], 16), int(f[9]))


def check_case(path, observed_path):
    """Every head's popped items equal the model's cells and markers, in order. Of a frame
    cut by a purge or turned stale, any prefix of its cells may appear."""
    want = {h: [] for h in range(HEADS)}
    cut = {h: [] for h in range(HEADS)}
    excess = {h: 0 for h in range(HEADS)}
    with open(os.path.join(path, "expected.txt")) as f:
        for line in f:
            if line.startswith("cut "):
                head, item = parse_item(line[4:])
                cut[head].append((len(want[head]), item))
            elif line.strip():
                head, item = parse_item(line)
                want[head].append(item)
                # a marker line ends with the frame's true excess, which the events count
                if item[0] == "end":
                    excess[head] += int(line.split()[10])
    got = {h: [] for h in range(HEADS)}
    events = {}
    with open(observed_path) as f:
        for line in f:
            if line.startswith("excess_events"):
                _, head, count = line.split()
                events[int(head)] = int(count)
            elif line.strip():
                head, item = parse_item(line)
                got[head].append(item)
    errors = 0
    for h in range(HEADS):
        # take the cut frame's prefix out of what was popped
        if cut[h]:
            at = cut[h][0][0]
            cells = [item for _, item in cut[h]]
            taken = 0
            while (taken < len(cells) and at + taken < len(got[h])
                   and got[h][at + taken] == cells[taken]):
                taken += 1
            del got[h][at:at + taken]
            print(f"detect check: head {h}: {taken} of the {len(cells)} cells of the cut frame "
                  f"popped before the cut")
        shown = 0
        for i in range(max(len(got[h]), len(want[h]))):
            g = got[h][i] if i < len(got[h]) else None
            w = want[h][i] if i < len(want[h]) else None
            if g != w:
                errors += 1
                if shown < 5:
                    print(f"detect check: head {h} item {i}: got {g}, expected {w}")
                    shown += 1
        if events.get(h) != excess[h]:
            print(f"detect check: head {h}: {events.get(h)} point_excess events, expected "
                  f"{excess[h]}")
            errors += 1
        print(f"detect check: head {h}: {len(got[h])} items popped, {len(want[h])} expected, "
              f"{excess[h]} excess")
    print(f"detect check: {'PASS' if errors == 0 else 'FAIL'} ({errors} mismatches)")
    return 1 if errors else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=("full", "queue", "purge", "rate", "excess", "check"))
    parser.add_argument("path")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--observed")
    args = parser.parse_args()
    if args.mode == "check":
        return check_case(args.path, args.observed)
    write_case(args.mode, args.path, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
