"""Ingest interference detection and tapered zeroing."""

import math
from dataclasses import dataclass, field

import numpy as np

WEIGHT_ONE = 32768
TAPER_STEPS = 64
TAPER_LOG2_MAX = 6
DISTANCE_NONE = 1 << 30

# raised-cosine ROM, R[j] for j = 0 .. 63
TAPER_ROM = np.array([math.floor(16384.0 * (1.0 - math.cos(math.pi * j / TAPER_STEPS)) + 0.5)
                      for j in range(TAPER_STEPS)], dtype=np.int64)


class IngestState:
    """Per-head state that outlives a frame: each receive channel's level and valid bit.

    A new state stands for a head that has just been started, so the first
    channel-chirp of every channel has no level.
    """

    def __init__(self, rx_max=16):
        self.level = np.zeros(rx_max, dtype=np.int64)
        self.valid = np.zeros(rx_max, dtype=bool)

    def clear(self):
        self.level[:] = 0
        self.valid[:] = False


@dataclass
class Interference:
    """What ingest decided for one frame, every array indexed (chirp, rx)."""
    weight: np.ndarray
    flagged: np.ndarray
    span_start: np.ndarray
    span_end: np.ndarray
    carry_in: np.ndarray
    wide: np.ndarray
    threshold: np.ndarray
    level_used: np.ndarray = field(default=None)

    @property
    def wide_count(self):
        return int(self.wide.sum())


def magnitude(sample_re, sample_im):
    """a(n) = |I| + |Q| on the raw 16-bit samples."""
    return np.abs(sample_re.astype(np.int64)) + np.abs(sample_im.astype(np.int64))


def taper_weight(distance, k):
    """w for each distance to the nearest span, DISTANCE_NONE where no span exists."""
    reach = 1 << k
    index = np.clip(distance, 0, reach - 1) << (TAPER_LOG2_MAX - k)
    weight = TAPER_ROM[index]
    return np.where(distance >= reach, WEIGHT_ONE, weight)


def interference(sample_re, sample_im, cfg, state=None):
    """Weights (N_c, N_rx, N) of one frame, updating the channel levels in state.

    The levels are updated in every frame, whether mitigation is enabled or not.
    """
    n_chirps, n_rx, n = sample_re.shape
    log2n = cfg.range_log2
    if state is None:
        state = IngestState(max(16, n_rx))
    mag = magnitude(sample_re, sample_im)
    mean_mag = (mag.sum(axis=-1) + n // 2) >> log2n
    positions = np.arange(n, dtype=np.int64)
    guard = int(cfg.intf_guard)
    k = int(cfg.intf_taper_log2)

    weight = np.full((n_chirps, n_rx, n), WEIGHT_ONE, dtype=np.int64)
    flagged = np.zeros((n_chirps, n_rx), dtype=np.int64)
    span_start = np.full((n_chirps, n_rx), -1, dtype=np.int64)
    span_end = np.full((n_chirps, n_rx), -1, dtype=np.int64)
    carry_in = np.zeros((n_chirps, n_rx), dtype=np.int64)
    wide = np.zeros((n_chirps, n_rx), dtype=bool)
    threshold = np.full((n_chirps, n_rx), -1, dtype=np.int64)
    level_used = np.full((n_chirps, n_rx), -1, dtype=np.int64)

    carry = np.zeros(n_rx, dtype=np.int64)
    for c in range(n_chirps):
        for r in range(n_rx):
            carry_in[c, r] = carry[r]
            carry[r] = 0

            # detect against the level before this channel-chirp's own update
            hits = None
            if cfg.intf_enable and state.valid[r]:
                level_used[c, r] = state.level[r]
                limit = min((int(state.level[r]) * int(cfg.intf_threshold)) >> 8, 65536)
                threshold[c, r] = limit
                hits = np.nonzero(mag[c, r] > limit)[0]
            state.level[r] = mean_mag[c, r]
            state.valid[r] = True
            if not cfg.intf_enable:
                continue

            # own span, widened by the guard and clipped to the channel-chirp
            distance = np.full(n, DISTANCE_NONE, dtype=np.int64)
            if hits is not None and len(hits):
                first = int(hits[0])
                last = int(hits[-1])
                flagged[c, r] = len(hits)
                start = max(first - guard, 0)
                end = min(last + guard, n - 1)
                span_start[c, r] = start
                span_end[c, r] = end
                distance = np.maximum(np.maximum(start - positions, positions - end), 0)
                carry[r] = max(last + guard - (n - 1), 0)
                wide[c, r] = (end - start + 1) * 256 > int(cfg.intf_wide) * n

            # carry span from the previous chirp of this channel
            if carry_in[c, r] > 0:
                distance = np.minimum(distance, np.maximum(positions - carry_in[c, r] + 1, 0))
            weight[c, r] = taper_weight(distance, k)
    return Interference(weight=weight, flagged=flagged, span_start=span_start,
                        span_end=span_end, carry_in=carry_in, wide=wide,
                        threshold=threshold, level_used=level_used)
