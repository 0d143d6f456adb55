"""Head settings and tables as the reference model sees them."""

from dataclasses import dataclass, field

import numpy as np

TILE_SAMPLES = 16384


@dataclass
class HeadConfig:
    range_log2: int = 8
    chirp_log2: int = 6
    num_rx: int = 4
    num_tx: int = 3
    band_log2: int = 2
    tx_band: list = field(default_factory=lambda: [0, 1, 2])

    dc_enable: int = 1
    intf_enable: int = 0
    intf_threshold: int = 4 * 256
    intf_guard: int = 0
    intf_taper_log2: int = 0
    intf_wide: int = 0
    range_scale: int = 0x3FF
    doppler_scale: int = 0x1FF
    az_scale: int = 0x3F
    el_scale: int = 0xF
    nci_shift: int = 0

    cfar_dims: int = 0
    range_guard: int = 1
    range_train_log2: int = 2
    doppler_guard: int = 1
    doppler_train_log2: int = 1
    range_alpha: int = 8 * 256
    doppler_alpha: int = 8 * 256
    range_os: int = 0
    doppler_os: int = 0
    range_rank: int = 0
    doppler_rank: int = 0

    az_log2: int = 4
    el_log2: int = 0
    point_limit: int = 4096

    # samples per Doppler tile of the build (TILE_SIZE)
    tile_samples: int = TILE_SAMPLES

    # tables: Q1.15 windows, Q2.14 calibration pairs, geometry words
    range_window: list = None
    doppler_window: list = None
    calib: list = None
    geometry: list = None

    @property
    def n(self):
        return 1 << self.range_log2

    @property
    def n_chirps(self):
        return 1 << self.chirp_log2

    @property
    def bands(self):
        return 1 << self.band_log2

    @property
    def dprime(self):
        return self.n_chirps // self.bands

    @property
    def n_vc(self):
        return self.num_tx * self.num_rx

    @property
    def tile_rows(self):
        rows = 1
        while rows * 2 * self.n_chirps * self.num_rx <= self.tile_samples:
            rows *= 2
        return min(rows, self.n)

    def range_window_array(self):
        if self.range_window is None:
            return np.full(self.n, 32767, dtype=np.int64)
        return np.array(self.range_window[:self.n], dtype=np.int64)

    def doppler_window_array(self):
        if self.doppler_window is None:
            return np.full(self.n_chirps, 32767, dtype=np.int64)
        return np.array(self.doppler_window[:self.n_chirps], dtype=np.int64)

    def calib_arrays(self):
        if self.calib is None:
            re = np.full(self.n_vc, 16384, dtype=np.int64)
            im = np.zeros(self.n_vc, dtype=np.int64)
            return re, im
        re = np.array([c[0] for c in self.calib[:self.n_vc]], dtype=np.int64)
        im = np.array([c[1] for c in self.calib[:self.n_vc]], dtype=np.int64)
        return re, im

    def geometry_words(self):
        return list(self.geometry[:self.n_vc])

    @staticmethod
    def from_dict(d):
        cfg = HeadConfig()
        for key, value in d.items():
            if not hasattr(cfg, key):
                raise KeyError(f"unknown setting {key}")
            setattr(cfg, key, value)
        return cfg


def geometry_word(enable, el_row, az_col):
    """Geometry table entry: [15] enable, [11:8] row, [5:0] column."""
    return (int(enable) << 15) | ((el_row & 0xF) << 8) | (az_col & 0x3F)
