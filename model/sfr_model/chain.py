"""Bit-accurate processing chain of one head frame, with its floating-point twin."""

from dataclasses import dataclass, field

import numpy as np

from .fft import fft_fixed_parts, fft_float, rnd, sat, sat_flag, to_natural
from .ingest import WEIGHT_ONE, interference
from .records import pack_point, pack_summary

NCI_MAX = (1 << 32) - 1


@dataclass
class Cell:
    range_bin: int
    dprime: int
    shift: int
    power: int
    noise: int
    snr: int
    doppler: int
    az: int = 0
    el: int = 0
    k_az: int = 0
    k_el: int = 0


@dataclass
class FrameResult:
    frame: int
    head: int
    cells: list
    excess: int
    sat_range: int
    sat_doppler: int
    sat_angle: int
    records: list = field(default_factory=list)
    summary: int = 0
    cube: tuple = None
    doppler_out: tuple = None
    shift: np.ndarray = None
    nci: np.ndarray = None
    interference: object = None
    intf_wide: int = 0


def log_code(x):
    """L(x) = 8 e + f with e = floor(log2 x) and f the three bits below the leading one."""
    if x <= 0:
        return 0
    e = int(x).bit_length() - 1
    if e >= 3:
        f = (int(x) >> (e - 3)) & 7
    else:
        f = (int(x) << (3 - e)) & 7
    return 8 * e + f


def snr_code(nci, noise):
    return min(255, max(0, log_code(nci) - log_code(noise)))


def cmul_exact(ar, ai, br, bi):
    return ar * br - ai * bi, ar * bi + ai * br


# range processing


def range_stage(sample_re, sample_im, cfg, weight=None):
    """Samples (N_c, N_rx, N) to the cube X (N_c, N_rx, N) in bin order.

    weight is the interference weight of every sample (one where it is None).
    """
    n = cfg.n
    log2n = cfg.range_log2

    # remove DC
    if cfg.dc_enable:
        dc_re = (sample_re.sum(axis=-1, keepdims=True) + n // 2) >> log2n
        dc_im = (sample_im.sum(axis=-1, keepdims=True) + n // 2) >> log2n
    else:
        dc_re = np.zeros(sample_re.shape[:-1] + (1,), dtype=np.int64)
        dc_im = np.zeros_like(dc_re)
    y_re = sat(sample_re - dc_re, 16)
    y_im = sat(sample_im - dc_im, 16)

    # zero interference with its taper
    if weight is not None:
        y_re = sat(rnd(y_re * weight, 15), 16)
        y_im = sat(rnd(y_im * weight, 15), 16)

    # window
    w = cfg.range_window_array()
    v_re = sat(rnd(y_re * w, 11), 20)
    v_im = sat(rnd(y_im * w, 11), 20)

    # transform and round
    f_re, f_im, mask = fft_fixed_parts(v_re, v_im, log2n, cfg.range_scale)
    f_re = to_natural(f_re, log2n)
    f_im = to_natural(f_im, log2n)
    x_re, hit_re = sat_flag(rnd(f_re, 4), 16)
    x_im, hit_im = sat_flag(rnd(f_im, 4), 16)
    if hit_re or hit_im:
        mask |= 1 << 10
    return x_re, x_im, mask


# Doppler processing and DDMA separation


def doppler_stage(cube_re, cube_im, cfg):
    """Cube (N_c, N_rx, N) to X_rx(k) as (N, N_rx, N_c)."""
    log2c = cfg.chirp_log2
    col_re = np.ascontiguousarray(np.transpose(cube_re, (2, 1, 0)))
    col_im = np.ascontiguousarray(np.transpose(cube_im, (2, 1, 0)))
    wd = cfg.doppler_window_array()
    v_re = sat(rnd(col_re * wd, 11), 20)
    v_im = sat(rnd(col_im * wd, 11), 20)
    f_re, f_im, mask = fft_fixed_parts(v_re, v_im, log2c, cfg.doppler_scale)
    f_re = to_natural(f_re, log2c)
    f_im = to_natural(f_im, log2c)
    x_re, hit_re = sat_flag(rnd(f_re, 4), 16)
    x_im, hit_im = sat_flag(rnd(f_im, 4), 16)
    if hit_re or hit_im:
        mask |= 1 << 10
    return x_re, x_im, mask


def ddma_stage(x_re, x_im, cfg):
    """Band powers, shift search, NCI and VC extraction."""
    bands = cfg.bands
    dp = cfg.dprime
    n = cfg.n
    tx_band = [int(b) for b in cfg.tx_band[:cfg.num_tx]]

    # band powers P[r, b, d']
    power = x_re * x_re + x_im * x_im
    p_rx = power.sum(axis=1)
    p_band = p_rx.reshape(n, bands, dp)

    # empty-band metric per shift
    empty = [b for b in range(bands) if b not in tx_band]
    metric = np.zeros((n, bands, dp), dtype=np.int64)
    for s in range(bands):
        for b in empty:
            metric[:, s, :] += p_band[:, (b + s) % bands, :]
    shift = np.argmin(metric, axis=1)

    # NCI over the transmitters' bands
    nci_full = np.zeros((n, dp), dtype=np.int64)
    rows = np.arange(n)[:, None]
    cols = np.arange(dp)[None, :]
    for b in tx_band:
        nci_full += p_band[rows, (b + shift) % bands, cols]
    nci = np.minimum(nci_full >> cfg.nci_shift, NCI_MAX)
    return shift, nci


def vc_of_cell(x_re, x_im, cfg, r, dprime, shift):
    """VC[v] for v = tx N_rx + rx as two int64 arrays."""
    dp = cfg.dprime
    bands = cfg.bands
    vr = []
    vi = []
    for tx in range(cfg.num_tx):
        k = dprime + ((int(cfg.tx_band[tx]) + shift) % bands) * dp
        vr.extend(int(v) for v in x_re[r, :cfg.num_rx, k])
        vi.extend(int(v) for v in x_im[r, :cfg.num_rx, k])
    return np.array(vr, dtype=np.int64), np.array(vi, dtype=np.int64)


# detection


def range_training(r, n, guard, train):
    """Indices of the 2T range training cells with the inward-sliding edges."""
    lag = list(range(r - guard - train, r - guard))
    lead = list(range(r + guard + 1, r + guard + train + 1))
    below = sum(1 for i in lag if i < 0)
    beyond = sum(1 for i in lead if i > n - 1)
    lag = [i for i in lag if i >= 0]
    lead = [i for i in lead if i <= n - 1]
    extra = list(range(r + guard + train + 1, r + guard + train + 1 + below))
    extra += list(range(r - guard - train - beyond, r - guard - train))
    cells = lag + lead + extra
    assert len(cells) == 2 * train and all(0 <= i < n for i in cells)
    return cells


def doppler_training(d, dp, guard, train):
    lag = [(d - guard - train + i) % dp for i in range(train)]
    lead = [(d + guard + 1 + i) % dp for i in range(train)]
    return lag + lead


def order_statistic(values, rank):
    """X_k of the training values, sorted ascending and counted from 1."""
    return sorted(values)[rank - 1]


def check_rank(os, rank, train_log2, name):
    if os and not 1 <= rank <= 2 << train_log2:
        raise ValueError(f"{name} rank {rank} outside 1 .. {2 << train_log2}")


def dimension_test(v, training, train_log2, alpha, os, rank):
    """One dimension's decision and noise estimate, CA or OS."""
    if os:
        xk = order_statistic(training, rank)
        return (v << 8) > alpha * xk, xk
    s = sum(training)
    return (v << (9 + train_log2)) > alpha * s, s >> (train_log2 + 1)


def cfar(nci, cfg):
    """Detection mask and noise estimate per cell, both (N, D')."""
    n, dp = nci.shape
    values = [[int(v) for v in row] for row in nci]
    det = np.zeros((n, dp), dtype=bool)
    noise = np.zeros((n, dp), dtype=object)
    use_range = cfg.cfar_dims in (0, 1)
    use_doppler = cfg.cfar_dims in (0, 2)
    tr = cfg.range_train_log2
    td = cfg.doppler_train_log2
    if use_range:
        check_rank(cfg.range_os, cfg.range_rank, tr, "range")
    if use_doppler:
        check_rank(cfg.doppler_os, cfg.doppler_rank, td, "Doppler")
    range_cells = [range_training(r, n, cfg.range_guard, 1 << tr) for r in range(n)]
    doppler_cells = [doppler_training(d, dp, cfg.doppler_guard, 1 << td) for d in range(dp)]
    for r in range(n):
        for d in range(dp):
            v = values[r][d]
            hit = True
            est = 0
            if use_range:
                ok, e = dimension_test(v, [values[i][d] for i in range_cells[r]], tr,
                                       cfg.range_alpha, cfg.range_os, cfg.range_rank)
                hit = hit and ok
                est = max(est, e)
            if use_doppler:
                ok, e = dimension_test(v, [values[r][j] for j in doppler_cells[d]], td,
                                       cfg.doppler_alpha, cfg.doppler_os, cfg.doppler_rank)
                hit = hit and ok
                est = max(est, e)
            det[r, d] = hit
            noise[r, d] = est
    return det, noise


# angle estimation


def grid_positions(cfg):
    """Grid (row, column) per enabled, in-grid VC, later v winning."""
    n_az = 1 << cfg.az_log2
    n_el = 1 << cfg.el_log2
    owner = {}
    for v, word in enumerate(cfg.geometry_words()):
        enable = (word >> 15) & 1
        row = (word >> 8) & 0xF
        col = word & 0x3F
        if enable and row < n_el and col < n_az:
            owner[(row, col)] = v
    return owner


def parabolic(p, k):
    size = len(p)
    pm = int(p[(k - 1) % size])
    p0 = int(p[k])
    pp = int(p[(k + 1) % size])
    num = pm - pp
    den = 2 * (pm - 2 * p0 + pp)
    q = 0 if den == 0 else min(32, (abs(num) * 64) // abs(den))
    d64 = -q if (num < 0) != (den < 0) else q
    return (k * 64 + d64) % (size * 64)


def angle_of_cell(vc_re, vc_im, cfg):
    """Returns (az_pos, el_pos, k_az, k_el, sat_mask) of one cell."""
    n_az = 1 << cfg.az_log2
    n_el = 1 << cfg.el_log2
    c_re, c_im = cfg.calib_arrays()
    pr, pi = cmul_exact(vc_re, vc_im, c_re, c_im)
    a_re = sat(rnd(pr, 10), 20)
    a_im = sat(rnd(pi, 10), 20)

    # place on the grid
    owner = grid_positions(cfg)
    g_re = np.zeros((n_el, n_az), dtype=np.int64)
    g_im = np.zeros((n_el, n_az), dtype=np.int64)
    occupied = np.zeros(n_el, dtype=bool)
    for (row, col), v in owner.items():
        g_re[row, col] = a_re[v]
        g_im[row, col] = a_im[v]
        occupied[row] = True

    # azimuth transform of the occupied rows
    mask = 0
    rows = np.nonzero(occupied)[0]
    p_az = np.zeros(n_az, dtype=np.int64)
    ya_re = np.zeros((len(rows), n_az), dtype=np.int64)
    ya_im = np.zeros((len(rows), n_az), dtype=np.int64)
    if len(rows):
        ya_re, ya_im, m = fft_fixed_parts(g_re[rows], g_im[rows], cfg.az_log2, cfg.az_scale)
        mask |= m
        ya_re = to_natural(ya_re, cfg.az_log2)
        ya_im = to_natural(ya_im, cfg.az_log2)
        a16_re, h1 = sat_flag(rnd(ya_re, 4), 16)
        a16_im, h2 = sat_flag(rnd(ya_im, 4), 16)
        if h1 or h2:
            mask |= 1 << 10
        p_az = (a16_re * a16_re + a16_im * a16_im).sum(axis=0)
    k_az = int(np.argmax(p_az))

    # elevation transform at the azimuth peak
    e_re = np.zeros(n_el, dtype=np.int64)
    e_im = np.zeros(n_el, dtype=np.int64)
    e_re[rows] = ya_re[:, k_az]
    e_im[rows] = ya_im[:, k_az]
    ye_re, ye_im, m = fft_fixed_parts(e_re, e_im, cfg.el_log2, cfg.el_scale)
    mask |= m
    ye_re = to_natural(ye_re, cfg.el_log2)
    ye_im = to_natural(ye_im, cfg.el_log2)
    e16_re, h1 = sat_flag(rnd(ye_re, 4), 16)
    e16_im, h2 = sat_flag(rnd(ye_im, 4), 16)
    if h1 or h2:
        mask |= 1 << 10
    p_el = e16_re * e16_re + e16_im * e16_im
    k_el = int(np.argmax(p_el))

    az = parabolic(p_az, k_az)
    el = parabolic(p_el, k_el) if n_el > 1 else 0
    return az, el, k_az, k_el, mask


# whole frame


def process_frame(sample_re, sample_im, cfg, head=0, frame=0, ingest=None):
    """One frame (N_c, N_rx, N) of 16-bit samples to records and summary.

    ingest is the head's IngestState, carried from frame to frame. Without one
    the frame is taken as the first after the head started.
    """
    intf = interference(sample_re, sample_im, cfg, ingest)
    x_re, x_im, sat_range = range_stage(sample_re, sample_im, cfg,
                                        intf.weight if cfg.intf_enable else None)
    d_re, d_im, sat_doppler = doppler_stage(x_re, x_im, cfg)
    shift, nci = ddma_stage(d_re, d_im, cfg)
    det, noise = cfar(nci, cfg)

    # detections in range-bin then d' order
    cells = []
    for r, d in zip(*np.nonzero(det)):
        r = int(r)
        d = int(d)
        s = int(shift[r, d])
        p = int(nci[r, d])
        nz = int(noise[r, d])
        cells.append(Cell(range_bin=r, dprime=d, shift=s, power=p, noise=nz,
                          snr=snr_code(p, nz), doppler=d + s * cfg.dprime))
    limit = cfg.point_limit
    excess = max(0, len(cells) - limit)
    cells = cells[:limit]

    # angles of the reported cells
    sat_angle = 0
    for cell in cells:
        vr, vi = vc_of_cell(d_re, d_im, cfg, cell.range_bin, cell.dprime, cell.shift)
        cell.az, cell.el, cell.k_az, cell.k_el, m = angle_of_cell(vr, vi, cfg)
        sat_angle |= m

    result = FrameResult(frame=frame, head=head, cells=cells, excess=excess,
                         sat_range=sat_range, sat_doppler=sat_doppler,
                         sat_angle=sat_angle, cube=(x_re, x_im),
                         doppler_out=(d_re, d_im), shift=shift, nci=nci,
                         interference=intf, intf_wide=intf.wide_count)
    result.records = [pack_point(head, frame, c) for c in cells]
    result.summary = pack_summary(head, frame, points_written=len(cells),
                                  points_dropped=excess,
                                  saturated=bool(sat_range or sat_doppler or sat_angle),
                                  truncated=excess > 0, ring_drop=False, deadline=False,
                                  intf_wide=result.intf_wide)
    return result


# floating-point twin


def float_frame(sample_re, sample_im, cfg, weight=None):
    """The same chain without rounding or saturation. Returns X_rx(k) (N, N_rx, N_c) and shift.

    weight holds the interference weights that the bit-accurate chain found on
    the same samples (one where it is None).
    """
    n = cfg.n
    x = sample_re.astype(np.float64) + 1j * sample_im.astype(np.float64)
    if cfg.dc_enable:
        x = x - x.mean(axis=-1, keepdims=True)
    if weight is not None:
        x = x * (weight / float(WEIGHT_ONE))
    w = cfg.range_window_array() / 2048.0
    y = to_natural(fft_float(x * w, cfg.range_scale), cfg.range_log2) / 16.0
    col = np.transpose(y, (2, 1, 0))
    wd = cfg.doppler_window_array() / 2048.0
    d = to_natural(fft_float(col * wd, cfg.doppler_scale), cfg.chirp_log2) / 16.0
    power = (np.abs(d) ** 2).sum(axis=1).reshape(n, cfg.bands, cfg.dprime)
    tx_band = [int(b) for b in cfg.tx_band[:cfg.num_tx]]
    empty = [b for b in range(cfg.bands) if b not in tx_band]
    metric = np.zeros((n, cfg.bands, cfg.dprime))
    for s in range(cfg.bands):
        for b in empty:
            metric[:, s, :] += power[:, (b + s) % cfg.bands, :]
    return d, np.argmin(metric, axis=1)


def float_nci(d, shift, cfg):
    """NCI of the float twin's X_rx over the transmitters' bands at the chosen shift."""
    power = (np.abs(d) ** 2).sum(axis=1).reshape(cfg.n, cfg.bands, cfg.dprime)
    rows = np.arange(cfg.n)[:, None]
    cols = np.arange(cfg.dprime)[None, :]
    nci = np.zeros((cfg.n, cfg.dprime))
    for b in cfg.tx_band[:cfg.num_tx]:
        nci += power[rows, (int(b) + shift) % cfg.bands, cols]
    return nci / (1 << cfg.nci_shift)


def float_cfar(nci, cfg):
    """CFAR of the float twin: the threshold is alpha times the training mean (CA) or
    times the k-th smallest training value (OS), with no rounding."""
    n, dp = nci.shape
    det = np.zeros((n, dp), dtype=bool)
    noise = np.zeros((n, dp))
    use_range = cfg.cfar_dims in (0, 1)
    use_doppler = cfg.cfar_dims in (0, 2)
    dims = []
    if use_range:
        dims.append((cfg.range_os, cfg.range_rank, cfg.range_alpha / 256.0,
                     lambda r, d: [nci[i, d] for i in
                                   range_training(r, n, cfg.range_guard, 1 << cfg.range_train_log2)]))
    if use_doppler:
        dims.append((cfg.doppler_os, cfg.doppler_rank, cfg.doppler_alpha / 256.0,
                     lambda r, d: [nci[r, j] for j in
                                   doppler_training(d, dp, cfg.doppler_guard, 1 << cfg.doppler_train_log2)]))
    for r in range(n):
        for d in range(dp):
            hit = True
            est = 0.0
            for os, rank, alpha, training in dims:
                cells = training(r, d)
                level = sorted(cells)[rank - 1] if os else sum(cells) / len(cells)
                hit = hit and nci[r, d] > alpha * level
                est = max(est, level)
            det[r, d] = hit
            noise[r, d] = est
    return det, noise


def float_parabolic(p, k):
    size = len(p)
    pm, p0, pp = p[(k - 1) % size], p[k], p[(k + 1) % size]
    den = 2.0 * (pm - 2.0 * p0 + pp)
    delta = 0.0 if den == 0 else max(-0.5, min(0.5, (pm - pp) / den))
    return (k + delta) % size


def float_angle(d, cfg, r, dprime, shift):
    """Azimuth and elevation of one cell in bins, from the float twin's X_rx."""
    n_az = 1 << cfg.az_log2
    n_el = 1 << cfg.el_log2
    vc = []
    for tx in range(cfg.num_tx):
        k = dprime + ((int(cfg.tx_band[tx]) + shift) % cfg.bands) * cfg.dprime
        vc.extend(d[r, :cfg.num_rx, k])
    c_re, c_im = cfg.calib_arrays()
    a = np.array(vc) * (c_re + 1j * c_im) / 1024.0
    grid = np.zeros((n_el, n_az), dtype=np.complex128)
    occupied = np.zeros(n_el, dtype=bool)
    for (row, col), v in grid_positions(cfg).items():
        grid[row, col] = a[v]
        occupied[row] = True
    ya = to_natural(fft_float(grid, cfg.az_scale), cfg.az_log2)
    p_az = (np.abs(ya[occupied] / 16.0) ** 2).sum(axis=0)
    k_az = int(np.argmax(p_az))
    e = np.where(occupied, ya[:, k_az], 0)
    ye = to_natural(fft_float(e, cfg.el_scale), cfg.el_log2)
    p_el = np.abs(ye / 16.0) ** 2
    k_el = int(np.argmax(p_el))
    az = float_parabolic(p_az, k_az)
    el = float_parabolic(p_el, k_el) if n_el > 1 else 0.0
    return az, el
