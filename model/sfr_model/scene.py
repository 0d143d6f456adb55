"""Synthetic FMCW beat signals for point targets (Python twin of the testbench transceiver)."""

import numpy as np


def synthesize(cfg, targets, rx_pos, tx_pos, amplitude, noise_rms, seed=1):
    """Samples (N_c, N_rx, N) as int64 I and Q.

    A target is a dict with range (bins), doppler (unfolded bins), az and el
    (grid bins) and amp (relative). rx_pos and tx_pos are (column, row) per
    channel; virtual channel (tx, rx) sits at their sum. Transmitter t at chirp
    c carries the DDMA code exp(j 2 pi band_t c / B).
    """
    n, nc, nrx = cfg.n, cfg.n_chirps, cfg.num_rx
    n_az = 1 << cfg.az_log2
    n_el = 1 << cfg.el_log2
    t = np.arange(n)
    c = np.arange(nc)
    x = np.zeros((nc, nrx, n), dtype=np.complex128)
    for tgt in targets:
        rng_phase = np.exp(2j * np.pi * tgt["range"] * t / n)
        dop_phase = np.exp(2j * np.pi * tgt["doppler"] * c / nc)
        for tx in range(cfg.num_tx):
            code = np.exp(2j * np.pi * int(cfg.tx_band[tx]) * c / cfg.bands)
            for rx in range(nrx):
                col = rx_pos[rx][0] + tx_pos[tx][0]
                row = rx_pos[rx][1] + tx_pos[tx][1]
                spatial = np.exp(2j * np.pi * (tgt["az"] * col / n_az + tgt.get("el", 0.0) * row / n_el))
                x[:, rx, :] += tgt.get("amp", 1.0) * spatial * (dop_phase * code)[:, None] * rng_phase[None, :]
    x *= amplitude
    if noise_rms > 0:
        rng = np.random.default_rng(seed)
        x += noise_rms * (rng.standard_normal(x.shape) + 1j * rng.standard_normal(x.shape))
    re = np.clip(np.floor(x.real + 0.5), -32768, 32767).astype(np.int64)
    im = np.clip(np.floor(x.imag + 0.5), -32768, 32767).astype(np.int64)
    return re, im


def band_gain(freq, passband=0.4):
    """Receiver anti-alias response at a beat frequency in cycles per sample."""
    f = np.abs(freq)
    roll = 0.5 + 0.5 * np.cos(np.pi * (f - passband) / (0.5 - passband))
    return np.where(f <= passband, 1.0, np.where(f < 0.5, roll, 0.0))


def foreign_chirps(cfg, trains, rx_pos):
    """Beat of foreign FMCW chirps against ours, complex (N_c, N_rx, N).

    The chirps of a frame are taken as back to back in sample time t = c N + n.
    A train is a dict with time (sample time of the first zero-beat crossing),
    period (samples between crossings), count, sweep (beat frequency change in
    cycles per sample per sample, the difference of the two chirp slopes over
    the sample rate squared), amp (LSB), az (grid bins) and phase (radians).
    """
    n, nc, nrx = cfg.n, cfg.n_chirps, cfg.num_rx
    n_az = 1 << cfg.az_log2
    t = (np.arange(nc)[:, None] * n + np.arange(n)[None, :]).astype(np.float64)
    x = np.zeros((nc, nrx, n), dtype=np.complex128)
    for train in trains:
        period = float(train.get("period", 1e12))
        count = int(train.get("count", 1))
        k = np.clip(np.floor((t - train["time"]) / period + 0.5), 0, count - 1)
        dt = t - (train["time"] + k * period)
        sweep = float(train["sweep"])
        burst = (train["amp"] * band_gain(sweep * dt)
                 * np.exp(1j * (np.pi * sweep * dt * dt + train.get("phase", 0.0))))
        for rx in range(nrx):
            spatial = np.exp(2j * np.pi * train.get("az", 0.0) * rx_pos[rx][0] / n_az)
            x[:, rx, :] += spatial * burst
    return x


def quantize(x):
    re = np.clip(np.floor(x.real + 0.5), -32768, 32767).astype(np.int64)
    im = np.clip(np.floor(x.imag + 0.5), -32768, 32767).astype(np.int64)
    return re, im
