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
