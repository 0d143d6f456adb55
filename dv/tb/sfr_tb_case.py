#!/usr/bin/env python3
"""Run one top-level test case: write its stimulus, simulate, compare with the model."""

import argparse
import fcntl
import hashlib
import json
import math
import os
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "model"))

from sfr_model.chain import float_angle, float_frame, process_frame  # noqa: E402
from sfr_model.config import HeadConfig, geometry_word  # noqa: E402
from sfr_model.records import describe, pack_summary, unpack  # noqa: E402

from sfr_tb_flows import FLOWS, check_plan  # noqa: E402
from sfr_tb_corners import CORNER_FLOWS, run_baseline  # noqa: E402
from sfr_tb_ecc import ECC_FLOWS  # noqa: E402
from sfr_tb_four import FOUR_FLOWS, compare_with_baseline  # noqa: E402
from sfr_tb_isolation import ISOLATION_FLOWS  # noqa: E402
from sfr_tb_join import JOIN_FLOWS  # noqa: E402
from sfr_tb_limit import LIMIT_FLOWS  # noqa: E402
from sfr_tb_refused import REFUSED_FLOWS  # noqa: E402
from sfr_tb_interference import INTERFERENCE_FLOWS  # noqa: E402
from sfr_tb_ownership import OWNERSHIP_FLOWS  # noqa: E402
from sfr_tb_regs import RegisterMap  # noqa: E402

CORE_MHZ = 425.0

# Wall-clock limit of one simulation, which only stops a hung simulator; +max_cycles is the check
HANG_LIMIT_S = 3600
FLOWS = {**FLOWS, **ISOLATION_FLOWS, **INTERFERENCE_FLOWS, **OWNERSHIP_FLOWS, **CORNER_FLOWS,
         **FOUR_FLOWS, **ECC_FLOWS, **REFUSED_FLOWS, **LIMIT_FLOWS,
         **JOIN_FLOWS}


# Messages of the testbench that each count one error, so that the run can only end in a FAIL
COUNTED_ERRORS = ("APB ERROR:", "MEM ERROR:", "TB ERROR:", "AXI ERROR:", "RING ERROR:")


def run_to_first_error(args, limit):
    """Run the simulator and stop it at its first counted error, which already decides a FAIL.
    make mutants asks for this to save the rest of a failing run."""
    # Line-buffer the simulator's output, which a pipe otherwise holds until the run ends
    prefix = ["stdbuf", "-oL"] if shutil.which("stdbuf") else []
    proc = subprocess.Popen(prefix + args, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    expired = threading.Event()

    def expire():
        expired.set()
        proc.kill()

    timer = threading.Timer(limit, expire)
    timer.start()
    output = []
    stopped = False
    try:
        for line in proc.stdout:
            output.append(line)
            if any(message in line for message in COUNTED_ERRORS):
                proc.kill()
                stopped = True
                break
        proc.wait()
    finally:
        timer.cancel()
    if expired.is_set():
        raise subprocess.TimeoutExpired(args, limit)
    if stopped:
        output.append("TB: stopped at the first error, SFR_STOP_AT_FIRST_ERROR is set\n")
        output.append("TB RESULT: FAIL\n")
    return subprocess.CompletedProcess(args, 1 if stopped else proc.returncode, "".join(output))


def log(message):
    print(message, flush=True)


# stimulus


def hann_q15(n):
    k = np.arange(n)
    w = 0.5 - 0.5 * np.cos(2 * np.pi * (k + 0.5) / n)
    return [int(v) for v in np.minimum(32767, np.floor(w * 32767 + 0.5))]


def window_table(kind, n):
    """A Hann or rectangular window, or a constant coefficient given as a number."""
    if kind == "hann":
        return hann_q15(n)
    if isinstance(kind, int):
        return [kind] * n
    return [32767] * n


def make_calibration(n_vc, kind, seed):
    if kind == "unit":
        return [(16384, 0)] * n_vc
    rng = np.random.default_rng(seed)
    gain = rng.uniform(0.85, 1.15, n_vc)
    phase = rng.uniform(-0.4, 0.4, n_vc)
    return [(int(round(16384 * g * math.cos(p))), int(round(16384 * g * math.sin(p))))
            for g, p in zip(gain, phase)]


class HeadSetup:
    """One head of a case: settings, tables, geometry, targets and memory placement."""

    def __init__(self, spec, seed):
        self.spec = spec
        self.head = spec["head"]
        self.seed = seed
        self.cfg = self.build_config(spec)
        cfg = self.cfg
        self.rx_pos = spec["rx_pos"][:cfg.num_rx]
        self.tx_pos = spec["tx_pos"][:cfg.num_tx]

        # named settings that a flow commits later, built over the first set
        self.sets = {"A": cfg}
        for name, changes in spec.get("sets", {}).items():
            self.sets[name] = self.variant(changes)
        self.window_base = (self.head + 1) << 32
        self.window_size = 1 << 30
        cube_bytes = max(c.n * c.n_chirps * c.num_rx * 4 for c in self.sets.values())
        cube_span = (cube_bytes + 4095) // 4096 * 4096
        self.cube_span = cube_span
        self.cube_base = [self.window_base, self.window_base + cube_span]
        self.ring_base = self.window_base + 2 * cube_span
        self.ring_log2 = spec.get("ring_log2", 10)
        # a ring placed past the window's end makes every ring write a firewall violation
        if spec.get("ring_outside_window"):
            self.ring_base = self.window_base + self.window_size

    def build_config(self, spec):
        """Settings and tables of one set, from a head description or a variant of it."""
        cfg = HeadConfig.from_dict(spec.get("config", {}))
        cfg.tile_samples = spec.get("tile_samples", cfg.tile_samples)
        rx_pos = spec["rx_pos"][:cfg.num_rx]
        tx_pos = spec["tx_pos"][:cfg.num_tx]
        cfg.range_window = window_table(spec.get("range_window", "rect"), cfg.n)
        cfg.doppler_window = window_table(spec.get("doppler_window", "rect"), cfg.n_chirps)
        cfg.calib = make_calibration(cfg.n_vc, spec.get("calib", "unit"),
                                     self.seed + self.head + spec.get("calib_seed", 0))
        columns = [tx_pos[v // cfg.num_rx][0] + rx_pos[v % cfg.num_rx][0] for v in range(cfg.n_vc)]
        cfg.geometry = []
        for v in range(cfg.n_vc):
            tx, rx = divmod(v, cfg.num_rx)
            column = columns[v]
            if spec.get("geometry", "normal") == "mirror":
                column = max(columns) - column
            cfg.geometry.append(geometry_word(1, tx_pos[tx][1] + rx_pos[rx][1], column))
        return cfg

    def variant(self, changes):
        """A set that differs from the head's first set in the given settings and tables."""
        spec = {key: value for key, value in self.spec.items() if key not in ("sets", "config")}
        spec["config"] = dict(self.spec.get("config", {}))
        spec["config"].update(changes.get("config", {}))
        for key in ("range_window", "doppler_window", "calib", "calib_seed", "geometry"):
            if key in changes:
                spec[key] = changes[key]
        return self.build_config(spec)

    def scene_text(self, frames, cfg=None, targets=None, link_error_beat=None, fault=None,
                   stream=None):
        """Scene file of the transceiver. A fault is (frame, kind, beat, value), and stream
        overrides the head's pacing keys (rate_msps, gap_percent, frame_gap)."""
        cfg = cfg or self.cfg
        s = dict(self.spec)
        s.update(stream or {})
        if link_error_beat is None:
            link_error_beat = s.get('link_error_beat', -1)
        fault = fault or (-1, 0, -1, 0)
        lines = [
            f"size {cfg.n} {cfg.n_chirps} {cfg.num_rx} {cfg.num_tx} {cfg.bands}",
            f"frames {frames} {s.get('gap_percent', 0)} {s.get('frame_gap', 200)} {link_error_beat}",
            f"fault {fault[0]} {fault[1]} {fault[2]} {fault[3]}",
            f"signal {s.get('rate_msps', 40.0)} {s.get('amplitude', 1000.0)} {s.get('noise', 10.0)}",
            f"grid {1 << cfg.az_log2} {1 << cfg.el_log2}",
        ]
        for t in range(cfg.num_tx):
            lines.append(f"tx {cfg.tx_band[t]} {self.tx_pos[t][0]} {self.tx_pos[t][1]}")
        for r in range(cfg.num_rx):
            lines.append(f"rx {self.rx_pos[r][0]} {self.rx_pos[r][1]}")
        targets = s.get("targets", []) if targets is None else targets
        lines.append(f"targets {len(targets)}")
        for t in targets:
            lines.append(f"t {t['range']} {t['doppler']} {t.get('az', 0.0)} {t.get('el', 0.0)} {t.get('amp', 1.0)}")
        if "noise_seed" in s:
            lines.append(f"seed {s['noise_seed']}")
        for f in s.get("foreign", []):
            lines.append(f"foreign {f.get('frame', -1)} {f['time']} {f.get('period', 1e12)} "
                         f"{f.get('count', 1)} {f['sweep']} {f['amp']} {f.get('az', 0.0)} "
                         f"{f.get('phase', 0.0)}")
        lines.append("end")
        return "\n".join(lines) + "\n"

    def program(self, regs):
        """APB operations that configure and start this head."""
        cfg = self.cfg
        h = self.head
        ops = [f"# head {h} settings"] + self.tile_ops()
        ops += regs.write_sup("WIN_BASE_LO", h, self.window_base & 0xFFFFFFFF)
        ops += regs.write_sup("WIN_BASE_HI", h, self.window_base >> 32)
        ops += regs.write_sup("WIN_SIZE_LO", h, self.window_size & 0xFFFFFFFF)
        ops += regs.write_sup("WIN_SIZE_HI", h, self.window_size >> 32)
        if "weight" in self.spec:
            weight = self.spec["weight"]
            ops += regs.write_sup("WEIGHT", h, weight | (weight << 8) | (weight << 16))
        if "weights" in self.spec:
            w = self.spec["weights"]
            ops += regs.write_sup("WEIGHT", h, w["range"] | (w["doppler"] << 8) | (w["angle"] << 16))
        for name, value in self.spec.get("buckets", {}).items():
            ops += regs.write_sup(name.upper(), h, value)
        ops += self.pending(regs)
        ops += regs.write_head(h, "RING_BASE_LO", self.ring_base & 0xFFFFFFFF)
        ops += regs.write_head(h, "RING_BASE_HI", self.ring_base >> 32)
        ops += regs.write_head(h, "RING_SIZE", self.ring_log2)
        if "irq_enable" in self.spec:
            ops += regs.write_head(h, "IRQ_ENABLE", self.spec["irq_enable"])
        ops += self.tables(regs, bank=1)
        ops += regs.write_head(h, "COMMIT", 0xF1)
        return ops

    def tile_ops(self):
        """Tile maps of both cube buffers for the memory's fence check. A head whose sets
        differ in their cube shape gets none, and its gathers are checked word by word only."""
        shapes = {(c.n, c.n_chirps, c.num_rx, c.num_tx, c.bands, c.tile_rows)
                  for c in self.sets.values()}
        if len(shapes) != 1:
            return [f"# head {self.head} changes its cube shape, no tile map"]
        cfg = self.cfg
        tile_bytes = cfg.tile_rows * cfg.n_chirps * cfg.num_rx * 4
        vc_bytes = cfg.tile_rows * cfg.dprime * cfg.n_vc * 4
        cube_bytes = cfg.n * cfg.n_chirps * cfg.num_rx * 4
        return [f"cube_tiles {base:x} {base + cube_bytes:x} {tile_bytes:x} {vc_bytes:x}"
                for base in self.cube_base]

    def pending_values(self, cfg=None):
        """The pending registers of a set, in address order, as (name, value)."""
        cfg = cfg or self.cfg
        bands = list(cfg.tx_band) + [0] * (12 - len(cfg.tx_band))
        band_lo = sum((bands[t] & 0xF) << (4 * t) for t in range(8))
        band_hi = sum((bands[8 + t] & 0xF) << (4 * t) for t in range(4))
        return [
            ("GEOMETRY", cfg.range_log2 | (cfg.chirp_log2 << 4) | (cfg.num_rx << 8)
             | (cfg.num_tx << 16) | (cfg.band_log2 << 20)),
            ("TX_BAND_LO", band_lo),
            ("TX_BAND_HI", band_hi),
            ("FRONT", (cfg.dc_enable & 1) | ((cfg.intf_enable & 1) << 1)
             | ((cfg.intf_taper_log2 & 0xF) << 4) | (self.spec.get("stall_timeout", 0x2000) << 16)),
            ("INTF_THRESHOLD", (cfg.intf_threshold & 0xFFFF) | ((cfg.intf_guard & 0xFF) << 16)
             | ((cfg.intf_wide & 0xFF) << 24)),
            ("SCALE_RD", cfg.range_scale | (cfg.doppler_scale << 16)),
            ("SCALE_ANGLE", cfg.az_scale | (cfg.el_scale << 8) | (cfg.nci_shift << 16)),
            ("CFAR", cfg.cfar_dims | (cfg.range_os << 2) | (cfg.doppler_os << 3)
             | (cfg.range_guard << 4) | (cfg.range_train_log2 << 8)
             | (cfg.doppler_guard << 12) | (cfg.doppler_train_log2 << 16)
             | (cfg.range_rank << 20) | (cfg.doppler_rank << 26)),
            ("CFAR_ALPHA", cfg.range_alpha | (cfg.doppler_alpha << 16)),
            ("ANGLE", cfg.az_log2 | (cfg.el_log2 << 4)),
            ("POINT_LIMIT", cfg.point_limit),
            ("DEADLINE", self.spec.get("deadline", 0xFFFFFFFF)),
            ("CUBE0_LO", self.cube_base[0] & 0xFFFFFFFF),
            ("CUBE0_HI", self.cube_base[0] >> 32),
            ("CUBE1_LO", self.cube_base[1] & 0xFFFFFFFF),
            ("CUBE1_HI", self.cube_base[1] >> 32),
        ]

    def pending(self, regs, cfg=None):
        ops = []
        for name, value in self.pending_values(cfg):
            # INTF_THRESHOLD resets to zero and is written only when a set uses it
            if name == "INTF_THRESHOLD" and value == 0:
                continue
            ops += regs.write_head(self.head, name, value)
        return ops

    def table_words(self, cfg=None):
        cfg = cfg or self.cfg
        return [
            (0, [w & 0xFFFF for w in cfg.range_window]),
            (1, [w & 0xFFFF for w in cfg.doppler_window]),
            (2, [(c[0] & 0xFFFF) | ((c[1] & 0xFFFF) << 16) for c in cfg.calib]),
            (3, list(cfg.geometry)),
        ]

    def tables(self, regs, bank, cfg=None, which=(0, 1, 2, 3)):
        h = self.head
        ops = []
        for table, words in self.table_words(cfg):
            if table not in which:
                continue
            ops += regs.write_head(h, "TBL_SEL", table | (bank << 2))
            for word in words:
                ops += regs.write_head(h, "TBL_DATA", word)
        return ops


# results


def read_beats(path):
    beats = []
    with open(path) as f:
        for line in f:
            user, last, data = line.split()
            beats.append((int(user, 16), int(last, 16), int(data, 16)))
    return beats


def beats_to_frames(beats, cfg):
    """Cut the accepted beats into complete frames of (N_c, N_rx, N) samples."""
    per_rx = cfg.n // 4
    per_frame = cfg.n_chirps * cfg.num_rx * per_rx
    frames = []
    i = 0
    while i + per_frame <= len(beats):
        if not beats[i][0] & 1:
            raise ValueError(f"beat {i} should start a frame")
        block = beats[i:i + per_frame]
        words = np.array([[(b[2] >> (32 * k)) & 0xFFFFFFFF for k in range(4)] for b in block],
                         dtype=np.int64)
        re = words & 0xFFFF
        im = (words >> 16) & 0xFFFF
        re = np.where(re >= 32768, re - 65536, re).reshape(cfg.n_chirps, cfg.num_rx, cfg.n)
        im = np.where(im >= 32768, im - 65536, im).reshape(cfg.n_chirps, cfg.num_rx, cfg.n)
        frames.append((re, im))
        i += per_frame
    return frames, len(beats) - i


def read_ring(path):
    if not Path(path).exists():
        return []
    with open(path) as f:
        return [int(line, 16) for line in f if line.strip()]


def expected_entries(results, ring_size, host_reads):
    """Ring contents the model predicts. Without host reads the ring fill is exact."""
    entries = []
    used = 0
    for res in results:
        written = 0
        dropped = 0
        for rec in res.records:
            if host_reads or ring_size - used >= 2:
                entries.append(rec)
                used += 1
                written += 1
            else:
                dropped += 1
        summary = pack_summary(res.head, res.frame, points_written=written,
                               points_dropped=res.excess + dropped,
                               saturated=bool(res.sat_range or res.sat_doppler or res.sat_angle),
                               truncated=res.excess > 0, ring_drop=dropped > 0,
                               deadline=getattr(res, "late", False),
                               intf_wide=res.intf_wide)
        if host_reads or ring_size - used >= 1:
            entries.append(summary)
            used += 1
    return entries


def compare_entries(label, got, want):
    errors = 0
    for i in range(max(len(got), len(want))):
        g = got[i] if i < len(got) else None
        w = want[i] if i < len(want) else None
        if g != w:
            errors += 1
            if errors <= 8:
                log(f"  {label} entry {i}:")
                log(f"    got      {describe(g) if g is not None else 'nothing'}")
                log(f"    expected {describe(w) if w is not None else 'nothing'}")
    if errors:
        log(f"  {label}: {errors} of {max(len(got), len(want))} entries differ "
            f"({len(got)} read, {len(want)} expected)")
    else:
        log(f"  {label}: {len(got)} entries match the model exactly")
    return errors


# case flows


def load_spec(path):
    """A case description, over the shared scene that it names, if any."""
    spec = json.loads(Path(path).read_text())
    if "scene" in spec:
        base = json.loads((Path(path).parent / spec.pop("scene")).read_text())
        heads = {h["head"]: h for h in base.get("heads", [])}
        for change in spec.pop("head_changes", []):
            head = dict(heads[change["head"]])
            for key, value in change.items():
                if key == "config":
                    head["config"] = {**head.get("config", {}), **value}
                else:
                    head[key] = value
            heads[change["head"]] = head
        base.update({k: v for k, v in spec.items() if k != "heads"})
        base["heads"] = [heads[h] for h in sorted(heads)]
        spec = base
    return spec


class Case:
    def __init__(self, path, build, seed_override=None, run=None, variant=None):
        self.path = Path(path)
        self.run = run
        self.spec = load_spec(self.path)
        if run is not None:
            # the run's own changes, for example the faulted head's settings
            for change in self.spec.get(f"{run}_changes", []):
                for hspec in self.spec["heads"]:
                    if hspec["head"] == change["head"]:
                        for key, value in change.items():
                            if key == "config":
                                hspec["config"] = {**hspec.get("config", {}), **value}
                            else:
                                hspec[key] = value
        self.variant = variant
        self.name = self.path.stem + (f"_{variant}" if variant else "")
        self.build = Path(build)
        self.out = self.build / self.name if run is None else self.build / self.name / run
        self.out.mkdir(parents=True, exist_ok=True)
        self.created = time.time()
        self.seed = seed_override if seed_override is not None else self.spec.get("seed", 1)
        self.regs = RegisterMap(ROOT / "sw" / "sfr_regs.h")
        build = self.spec.get("build", {})
        for h in self.spec["heads"]:
            if "tile_size" in build:
                h.setdefault("tile_samples", build["tile_size"])
        self.heads = [HeadSetup(h, self.seed) for h in self.spec["heads"]]
        self.flow = self.spec.get("flow", "normal")
        self.batches = []
        self.plan = None
        self.plan_checks = []
        self.frames_started = {}
        self.frames_done = {}
        self.log = log

    def stream_ops(self, batch, frames):
        ops = []
        for hs in self.heads:
            scene = self.out / f"scene_h{hs.head}_b{batch}.txt"
            scene.write_text(hs.scene_text(frames))
            ops.append(f"stream {hs.head} {scene} {self.out / f'beats_h{hs.head}_b{batch}.txt'}")
        return ops

    def ring_ops(self, batch, target):
        ops = []
        for hs in self.heads:
            ops.append(f"ring {hs.head} {hs.ring_base:x} {hs.ring_log2} {self.out / f'ring_h{hs.head}_b{batch}.txt'}")
            ops.append(f"ring_start {hs.head} {target}")
        return ops

    def counter_dumps(self):
        ops = []
        for hs in self.heads:
            for name in ("FRAMES_STARTED", "FRAMES_DONE", "RING_DROPS", "SUMMARY_DROPS",
                         "POINT_EXCESS", "RING_WR_PTR", "STATE", "DEADLINE_MISSES", "STATUS"):
                ops.append(f"apb_dump {self.regs.head(hs.head, name):x}")
            for cause in range(7):
                ops.append(f"apb_dump {self.regs.head(hs.head, 'DROP_COUNT', cause):x}")
        return ops

    def start_ops(self):
        ops = ["print checking identification",
               f"apb_r {self.regs.sup('ID'):x} 53465201 ffffffff"]
        enable = 0
        for hs in self.heads:
            ops += hs.program(self.regs)
            enable |= 1 << hs.head
        ops.append(f"apb_w {self.regs.sup('HEAD_ENABLE'):x} {enable:x}")
        for hs in self.heads:
            ops.append(f"apb_poll {self.regs.sup('HEAD_STATE'):x} {1 << (2 * hs.head):x} "
                       f"{3 << (2 * hs.head):x} 20000")
        return ops

    def resp_limit_ops(self):
        """A memory slower than the reset response limit on purpose sets the limit first."""
        limit = self.spec.get("mem", {}).get("resp_limit")
        if limit is None:
            return []
        return [f"print response limit {limit} cycles",
                f"apb_w {self.regs.sup('RESP_LIMIT'):x} {limit:x}"]

    def script(self):
        frames = self.spec.get("frames", 2)
        ops = self.resp_limit_ops()
        if self.flow in FLOWS:
            ops += FLOWS[self.flow](self)
            ops += ["print reading counters"] + self.counter_dumps() + ["end"]
            path = self.out / "script.txt"
            path.write_text("\n".join(ops) + "\n")
            return path
        if self.spec.get("cube_log"):
            ops.append(f"cube_log {self.out / 'cube_writes.txt'}")
        for err in self.spec.get("mem_errors", []):
            ops.append(f"mem_error {err[0]:x} {err[1]:x} {err[2]}")
        ops += ["print programming"] + self.start_ops()
        flow = self.flow
        if flow == "normal":
            ops += ["print streaming"] + self.ring_ops(0, frames) + self.stream_ops(0, frames)
            ops += [f"stream_wait {hs.head}" for hs in self.heads]
            ops += [f"ring_wait {hs.head}" for hs in self.heads]
            ops += [f"irq_expect {hs.head} {hs.spec['irq_expect']}" for hs in self.heads
                    if "irq_expect" in hs.spec]
            self.batches = [(0, frames, True)]
        elif flow == "ring_full":
            later = self.spec.get("later_frames", 2)
            ops += ["print streaming with the host not reading"] + self.stream_ops(0, frames)
            ops += [f"stream_wait {hs.head}" for hs in self.heads]
            ops += [f"wait {self.spec.get('settle_cycles', 100000)}"]
            # Summaries of frames that found the ring full are dropped, so the host
            # waits only for those the case says fit
            ops += ["print host drains the ring"] + self.ring_ops(0, self.spec.get("drain_summaries", frames))
            ops += [f"ring_wait {hs.head}" for hs in self.heads]
            # Keep the host's ring pointers: the ring has already been read past batch 0
            ops += ["print streaming later frames"]
            for hs in self.heads:
                ops += [f"ring_next {hs.head} {self.out / f'ring_h{hs.head}_b1.txt'}",
                        f"ring_start {hs.head} {later}"]
            ops += self.stream_ops(1, later)
            ops += [f"stream_wait {hs.head}" for hs in self.heads]
            ops += [f"ring_wait {hs.head}" for hs in self.heads]
            self.batches = [(0, frames, False), (1, later, True)]
        elif flow == "core_reset":
            later = self.spec.get("later_frames", 2)
            sup_id = self.regs.sup("ID")
            geometry = self.regs.head(0, "GEOMETRY")
            ops += ["print streaming"] + self.ring_ops(0, frames) + self.stream_ops(0, frames)
            ops += [f"wait {self.spec.get('reset_after_cycles', 30000)}"]
            ops += [f"apb_bg_read {self.regs.head(0, 'STATE'):x}", "core_reset_hold",
                    f"apb_re {sup_id:x}", f"apb_we {geometry:x} 12345", "core_reset_release",
                    f"apb_r {sup_id:x} 53465201 ffffffff", f"apb_r {geometry:x} 0 ffffffff"]
            ops += [f"ring_stop {hs.head}" for hs in self.heads]
            ops += [f"stream_wait {hs.head}" for hs in self.heads]
            ops += ["print reprogramming after the core reset"] + self.start_ops()
            ops += self.ring_ops(1, later) + self.stream_ops(1, later)
            ops += [f"stream_wait {hs.head}" for hs in self.heads]
            ops += [f"ring_wait {hs.head}" for hs in self.heads]
            self.batches = [(1, later, True)]
        elif flow == "apb_reset":
            sup_id = self.regs.sup("ID")
            geometry = self.regs.head(0, "GEOMETRY")
            hs0 = self.heads[0]
            expected_geometry = (hs0.cfg.range_log2 | (hs0.cfg.chirp_log2 << 4) | (hs0.cfg.num_rx << 8)
                                 | (hs0.cfg.num_tx << 16) | (hs0.cfg.band_log2 << 20))
            ops += ["print streaming"] + self.ring_ops(0, frames) + self.stream_ops(0, frames)
            ops += [f"wait {self.spec.get('reset_after_cycles', 30000)}"]
            ops += [f"apb_bg_read {self.regs.head(0, 'STATE'):x}", "apb_reset_now 6",
                    f"apb_r {sup_id:x} 53465201 ffffffff",
                    f"apb_r {geometry:x} {expected_geometry:x} ffffffff"]
            ops += [f"wait {self.spec.get('reset_after_cycles', 30000)}", "apb_reset 6",
                    f"apb_r {sup_id:x} 53465201 ffffffff"]
            ops += [f"stream_wait {hs.head}" for hs in self.heads]
            ops += [f"ring_wait {hs.head}" for hs in self.heads]
            self.batches = [(0, frames, True)]
        else:
            raise ValueError(f"unknown flow {flow}")
        ops += ["print reading counters"] + self.counter_dumps() + ["end"]
        path = self.out / "script.txt"
        path.write_text("\n".join(ops) + "\n")
        return path

    def simulate(self, binary):
        script = self.script()
        # a run of a pair may change the memory, for example one head's response time
        mem = {**self.spec.get("mem", {}), **self.spec.get(f"{self.run}_mem", {})}
        args = [str(binary), f"+script={script}", f"+dump={self.out / 'registers.txt'}",
                f"+probe={self.out / 'probes.txt'}",
                f"+max_cycles={self.spec.get('max_cycles', 2000000)}",
                f"+mem_ready_pct={mem.get('ready_pct', 70)}",
                f"+mem_lat_min={mem.get('lat_min', 10)}", f"+mem_lat_max={mem.get('lat_max', 80)}",
                f"+mem_seed={self.seed}", "+verilator+rand+reset+2", f"+verilator+seed+{self.seed}",
                f"+latency_log={self.out / 'latency.txt'}"]
        if self.flow == "core_reset":
            args.append("+mem_allow_rewrite")
        # a memory slower than the engine makes the tile rate a memory figure
        if self.spec.get("tile_rate_unchecked"):
            args.append("+tile_rate_unchecked")
        if self.spec.get("tile_rate_min"):
            args.append(f"+tile_rate_min={self.spec['tile_rate_min']}")
        for kind in ("b", "r"):
            for client in ("cube", "doppler", "angle", "output"):
                extra = mem.get(f"{client}_{kind}_extra")
                if extra:
                    args.append(f"+mem_{kind}_extra_{client}={extra}")
        for hs in self.heads:
            for kind in ("b", "r"):
                for client in ("cube", "doppler", "angle", "output"):
                    extra = mem.get(f"{client}_{kind}_extra_h{hs.head}")
                    if extra:
                        args.append(f"+mem_{kind}_extra_{client}_h{hs.head}={extra}")
        if mem.get("summary_after_gathers"):
            args.append("+mem_summary_after_gathers")
        if mem.get("ar_log"):
            args.append(f"+mem_ar_log={self.out / 'ar.txt'}")
        if mem.get("hashed"):
            args.append("+mem_hashed")
        if "sensor_seed" in self.spec:
            args.append(f"+sensor_seed={self.spec['sensor_seed']}")
        if self.spec.get("axi_trace"):
            args.append(f"+axi_trace={self.out / 'axi_trace.txt'}")
        if self.spec.get("sched_trace"):
            args.append(f"+sched_trace={self.out / 'sched_trace.txt'}")
        if self.spec.get("turn_trace"):
            args.append(f"+turn_trace={self.out / 'turns'}")
        if self.spec.get("doppler_trace"):
            args.append(f"+doppler_trace={self.out / 'doppler_trace.txt'}")
        # the cube writer's share of write beats is checked when the case names how many other
        # beats must compete with it
        if self.spec.get("write_share_min"):
            args.append(f"+write_share_min={self.spec['write_share_min']}")
        if self.spec.get("write_wait_max"):
            args.append(f"+write_wait_max={self.spec['write_wait_max']}")
        # coverage data of each run, when the testbench is built with coverage
        if os.environ.get("SFR_COVERAGE_DIR"):
            run_name = self.name if self.run is None else f"{self.name}_{self.run}"
            args.append(f"+verilator+coverage+file+{os.environ['SFR_COVERAGE_DIR']}/top_{run_name}.dat")
        label = self.name if self.run is None else f"{self.name} ({self.run})"
        start = time.time()
        limit = max(self.spec.get("timeout_s", 0), HANG_LIMIT_S)
        # Baselines of several cases are often the same run, so one is simulated once per build
        # and its outputs are copied. The coverage file name is left out of the key because it
        # only names where the data goes.
        reuse = self.run == "baseline" and not os.environ.get("SFR_STOP_AT_FIRST_ERROR")
        key_args = [a for a in args if not a.startswith("+verilator+coverage+file+")]
        stored = self.baseline_store(binary, key_args) if reuse else None
        # Hold the baseline's lock while it runs, so that a case started beside another with the
        # same baseline waits for its outputs instead of simulating it a second time
        lock = None
        if stored is not None:
            stored.parent.mkdir(parents=True, exist_ok=True)
            lock = open(stored.with_name(f"{stored.name}.lock"), "w")
            fcntl.flock(lock, fcntl.LOCK_EX)
        if stored is not None and (stored / "result.json").exists():
            log(f"{label}: taking the outputs of an identical baseline run from {stored}")
            result = json.loads((stored / "result.json").read_text())
            for path in stored.rglob("*"):
                if path.is_file() and path != stored / "result.json":
                    target = self.out / path.relative_to(stored)
                    target.parent.mkdir(parents=True, exist_ok=True)
                    shutil.copyfile(path, target)
            stdout = result["stdout"].replace(result["out"], str(self.out))
            returncode = result["returncode"]
        else:
            log(f"{label}: simulating ({' '.join(args[1:])})")
            if os.environ.get("SFR_STOP_AT_FIRST_ERROR"):
                proc = run_to_first_error(args, limit)
            else:
                proc = subprocess.run(args, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                      text=True, timeout=limit)
            stdout, returncode = proc.stdout, proc.returncode
            if stored is not None:
                self.keep_baseline(stored, start, stdout, returncode)
        if lock is not None:
            lock.close()
        (self.out / "sim.log").write_text(stdout)
        lines = stdout.splitlines()
        for line in lines:
            if " TB" in line or "ERROR" in line or "Assertion" in line or "SENSOR" in line \
                    or line.startswith("TB") or "%Error" in line \
                    or line.startswith(("Write arbiter", "Doppler engine")):
                log("  sim: " + line.strip())
        passed = returncode == 0 and "TB RESULT: PASS" in lines
        log(f"{label}: simulation {'passed its own checks' if passed else 'FAILED'} "
            f"in {time.time() - start:.0f} s (exit {returncode})")
        return passed

    def baseline_store(self, binary, args):
        """Folder of the baseline run with these arguments, inputs and testbench binary."""
        digest = hashlib.sha256(Path(binary).read_bytes())
        out = str(self.out)
        digest.update("\0".join(a.replace(out, "@") for a in args[1:]).encode())
        # every input that this case wrote before the run, stale outputs of older runs left out
        for path in sorted(self.out.rglob("*")):
            if path.is_file() and path.stat().st_mtime >= self.created:
                digest.update(str(path.relative_to(self.out)).encode() + b"\0")
                digest.update(path.read_bytes().replace(out.encode(), b"@") + b"\0")
        return Path(binary).parent.parent / "baselines" / digest.hexdigest()[:32]

    def keep_baseline(self, stored, start, stdout, returncode):
        """Copy the outputs of a baseline run, written since start, for later identical runs."""
        temporary = stored.with_name(f"{stored.name}.{os.getpid()}")
        for path in self.out.rglob("*"):
            if path.is_file() and path.stat().st_mtime >= start:
                target = temporary / path.relative_to(self.out)
                target.parent.mkdir(parents=True, exist_ok=True)
                shutil.copyfile(path, target)
        temporary.mkdir(parents=True, exist_ok=True)
        (temporary / "result.json").write_text(json.dumps(
            {"stdout": stdout, "returncode": returncode, "out": str(self.out)}))
        try:
            temporary.rename(stored)
        except OSError:
            # another case stored the same run first
            shutil.rmtree(temporary, ignore_errors=True)

    def check(self):
        if self.plan is not None:
            return check_plan(self, (beats_to_frames, read_beats, read_ring, expected_entries,
                                     compare_entries))
        errors = 0
        frame_offset = {hs.head: 0 for hs in self.heads}
        self.model_results = {}
        for batch, frames, host_reads in self.batches:
            for hs in self.heads:
                beats_path = self.out / f"beats_h{hs.head}_b{batch}.txt"
                if not beats_path.exists():
                    log(f"  head {hs.head} batch {batch}: no beat log")
                    errors += 1
                    continue
                sample_frames, rest = beats_to_frames(read_beats(beats_path), hs.cfg)
                if len(sample_frames) != frames or rest:
                    log(f"  head {hs.head} batch {batch}: {len(sample_frames)} whole frames logged "
                        f"and {rest} beats left over, expected {frames} frames")
                    errors += 1
                log(f"  head {hs.head} batch {batch}: modelling {len(sample_frames)} frames")
                results = []
                for i, (re, im) in enumerate(sample_frames):
                    res = process_frame(re, im, hs.cfg, head=hs.head, frame=frame_offset[hs.head] + i)
                    res.samples = (re, im)
                    res.late = bool(hs.spec.get("late", False))
                    results.append(res)
                    log(f"    frame {res.frame}: {len(res.cells)} points, excess {res.excess}, "
                        f"saturation range {res.sat_range:#x} Doppler {res.sat_doppler:#x} "
                        f"angle {res.sat_angle:#x}")
                frame_offset[hs.head] += len(sample_frames)
                self.model_results[(hs.head, batch)] = results
                want = expected_entries(results, 1 << hs.ring_log2, host_reads)
                got = read_ring(self.out / f"ring_h{hs.head}_b{batch}.txt")
                errors += compare_entries(f"head {hs.head} batch {batch} ring", got, want)
        errors += self.check_counters()
        for extra in self.spec.get("checks", []):
            errors += getattr(self, f"check_{extra}")()
        return errors

    def check_counters(self):
        path = self.out / "registers.txt"
        if not path.exists():
            log("  no register dump")
            return 1
        values = {}
        for line in path.read_text().split("\n"):
            if line.strip():
                a, v = line.split()
                values[int(a, 16)] = int(v, 16)
        errors = 0
        for hs in self.heads:
            started = sum(f for b, f, _ in self.batches)
            for cause in range(7):
                v = values.get(self.regs.head(hs.head, "DROP_COUNT", cause))
                if v != 0:
                    log(f"  head {hs.head}: DROP_COUNT[{cause}] = {v}, expected 0")
                    errors += 1
            if self.flow in ("normal", "apb_reset", "ring_full"):
                for name, want in (("FRAMES_STARTED", started),):
                    v = values.get(self.regs.head(hs.head, name))
                    if v != want:
                        log(f"  head {hs.head}: {name} = {v}, expected {want}")
                        errors += 1
        if errors == 0:
            log("  counters: no frame dropped, every frame started")
        return errors

    def check_deadline(self):
        """Every frame of a head marked late misses its deadline and no frame of another head
        does: DEADLINE_MISSES and STATUS bit 3 of each head. The summaries' flags are compared
        with the ring entries."""
        path = self.out / "registers.txt"
        if not path.exists():
            log("  deadline: no register dump")
            return 1
        values = {}
        for line in path.read_text().split("\n"):
            if line.strip():
                a, v = line.split()
                values[int(a, 16)] = int(v, 16)
        errors = 0
        late_heads = 0
        for hs in self.heads:
            late = bool(hs.spec.get("late", False))
            late_heads += late
            frames = sum(f for _, f, _ in self.batches)
            misses = values.get(self.regs.head(hs.head, "DEADLINE_MISSES"))
            status = values.get(self.regs.head(hs.head, "STATUS"))
            want = frames if late else 0
            log(f"  head {hs.head}: deadline {hs.spec.get('deadline', 0xFFFFFFFF)} cycles, "
                f"DEADLINE_MISSES {misses} (expected {want}), STATUS {status:#x}"
                if status is not None else f"  head {hs.head}: no STATUS in the dump")
            if misses != want or status is None or bool(status >> 3 & 1) != late:
                log(f"  head {hs.head}: deadline misses or STATUS bit 3 not as expected")
                errors += 1
        if late_heads == 0 or late_heads == len(self.heads):
            log("  deadline: the case needs a late head and a head on time")
            errors += 1
        return errors

    def check_point_limit(self):
        """The scene must detect more cells than the point limit, or the case proves nothing."""
        errors = 0
        for (head, batch), results in self.model_results.items():
            limit = next(hs.cfg.point_limit for hs in self.heads if hs.head == head)
            for res in results:
                log(f"  head {head} frame {res.frame}: {len(res.cells)} records, {res.excess} "
                    f"detections over the limit of {limit}")
                if len(res.cells) != limit or res.excess == 0:
                    log("  point limit: the frame does not exceed the limit")
                    errors += 1
        return errors

    def check_angle(self):
        """Angle estimates of the records at target cells against the floating-point twin."""
        limit = self.spec.get("angle_tolerance_bins", 0.1)
        worst = 0.0
        count = 0
        errors = 0
        for hs in self.heads:
            for batch, _, _ in self.batches:
                got = read_ring(self.out / f"ring_h{hs.head}_b{batch}.txt")
                points = [unpack(w) for w in got if w & 3 == 1]
                for res in self.model_results.get((hs.head, batch), []):
                    d, _ = float_frame(res.samples[0], res.samples[1], hs.cfg)
                    for tgt in hs.spec.get("targets", []):
                        r = int(round(tgt["range"])) % hs.cfg.n
                        dop = int(round(tgt["doppler"])) % hs.cfg.n_chirps
                        dprime = dop % hs.cfg.dprime
                        shift = dop // hs.cfg.dprime
                        match = [p for p in points if p["frame"] == res.frame
                                 and p["range_bin"] == r and p["doppler"] == dop]
                        if not match:
                            log(f"  angle: no record at target cell r={r} doppler={dop} frame {res.frame}")
                            errors += 1
                            continue
                        az_f, el_f = float_angle(d, hs.cfg, r, dprime, shift)
                        n_az = 1 << hs.cfg.az_log2
                        n_el = 1 << hs.cfg.el_log2
                        daz = (match[0]["az"] / 64.0 - az_f + n_az / 2) % n_az - n_az / 2
                        del_ = (match[0]["el"] / 64.0 - el_f + n_el / 2) % n_el - n_el / 2 if n_el > 1 else 0.0
                        worst = max(worst, abs(daz), abs(del_))
                        count += 1
                        log(f"    r={r} doppler={dop}: az {match[0]['az'] / 64:.3f} vs {az_f:.3f}, "
                            f"el {match[0]['el'] / 64:.3f} vs {el_f:.3f}")
        log(f"  angle error against the floating-point model: {worst:.3f} bins over {count} "
            f"estimates (limit {limit})")
        if count == 0:
            return errors + 1
        return errors + (1 if worst > limit else 0)

    def check_sqnr(self):
        """Range FFT SQNR of the cube's range data against a double-precision FFT."""
        hs = self.heads[0]
        cfg = hs.cfg
        path = self.out / "cube_writes.txt"
        if not path.exists():
            log("  sqnr: no cube write log")
            return 1
        cube = {}
        with open(path) as f:
            for line in f:
                addr, strb, data = line.split()
                addr = int(addr, 16)
                data = int(data, 16)
                strb = int(strb, 16)
                for w in range(8):
                    if (strb >> (4 * w)) & 0xF:
                        cube[addr + 4 * w] = (data >> (32 * w)) & 0xFFFFFFFF
        res = self.model_results[(hs.head, 0)][0]
        re, im = res.samples
        rows = cfg.tile_rows
        tile_bytes = rows * cfg.n_chirps * cfg.num_rx * 4
        got = np.zeros((cfg.num_rx, cfg.n), dtype=np.complex128)
        missing = 0
        for rx in range(cfg.num_rx):
            for r in range(cfg.n):
                addr = hs.cube_base[0] + (r // rows) * tile_bytes + ((0 * rows + r % rows) * cfg.num_rx + rx) * 4
                if addr not in cube:
                    missing += 1
                    continue
                word = cube[addr]
                i = word & 0xFFFF
                q = word >> 16
                got[rx, r] = (i - 65536 if i >= 32768 else i) + 1j * (q - 65536 if q >= 32768 else q)
        if missing:
            log(f"  sqnr: {missing} range samples of chirp 0 never written")
            return 1
        x = re[0].astype(np.float64) + 1j * im[0].astype(np.float64)
        if cfg.dc_enable:
            x = x - np.mean(x, axis=-1, keepdims=True)
        w = np.array(cfg.range_window[:cfg.n]) / 32768.0
        scale = 2.0 ** bin(cfg.range_scale & ((1 << cfg.range_log2) - 1)).count("1")
        ref = np.fft.fft(x * w, axis=-1) / scale
        sqnr = 10 * np.log10(np.sum(np.abs(ref) ** 2) / np.sum(np.abs(got - ref) ** 2))
        target = self.spec.get("sqnr_target_db", 66.0)
        log(f"range FFT SQNR at {cfg.n} points: {sqnr:.1f} dB (target {target:.1f})")
        return 0 if sqnr >= target else 1


def run_one(case, binary):
    """Simulate one run of a case and compare it with the model. Returns True when clean."""
    label = case.name if case.run is None else f"{case.name} ({case.run})"
    start = time.time()
    sim_ok = case.simulate(binary)
    log(f"{label}: comparing with the reference model")
    try:
        errors = case.check()
    except (ValueError, KeyError, IndexError, StopIteration) as exc:
        log(f"{label}: comparison could not run: {exc}")
        errors = 1
    log(f"{label}: run {'clean' if sim_ok and errors == 0 else 'FAILED'} "
        f"({time.time() - start:.0f} s)")
    return sim_ok and errors == 0


def run_pair(args):
    """A baseline run and a faulted run of the same scene, then their comparison."""
    binary = Path(args.build) / "obj" / "sfr_tb"
    baseline_binary = Path(args.baseline_build or args.build) / "obj" / "sfr_tb"
    runs = [Case(args.case, args.build, args.seed, run=name) for name in ("baseline", "fault")]
    name = runs[0].name
    for path in dict.fromkeys((baseline_binary, binary)):
        if not path.exists():
            log(f"{name}: FAIL, testbench binary {path} missing")
            return 1
    clean = [run_one(case, path) for case, path in zip(runs, (baseline_binary, binary))]
    log(f"{name}: comparing the faulted run with the baseline")
    try:
        errors = compare_with_baseline(runs[0], runs[1])
    except (ValueError, KeyError, IndexError) as exc:
        log(f"{name}: comparison could not run: {exc}")
        errors = 1
    ok = all(clean) and errors == 0
    log(f"{name}: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("--build", default=str(ROOT / "build" / "tb"))
    parser.add_argument("--seed", type=int)
    parser.add_argument("--baseline-build",
                        help="testbench build of the baseline run, when not the one of --build")
    args = parser.parse_args()
    if load_spec(args.case).get("baseline"):
        return run_pair(args)
    case = Case(args.case, args.build, args.seed)
    binary = Path(args.build) / "obj" / "sfr_tb"
    if not binary.exists():
        log(f"{case.name}: FAIL, testbench binary {binary} missing")
        return 1
    sim_ok = case.simulate(binary)
    if not sim_ok and os.environ.get("SFR_STOP_AT_FIRST_ERROR"):
        log(f"{case.name}: FAIL")
        return 1
    log(f"{case.name}: comparing with the reference model")
    try:
        errors = case.check()
    except (ValueError, KeyError, IndexError, StopIteration) as exc:
        log(f"{case.name}: comparison could not run: {exc}")
        errors = 1
    ok = sim_ok and errors == 0
    if case.spec.get("unchanged_run"):
        baseline_binary = Path(args.baseline_build or args.build) / "obj" / "sfr_tb"
        if not baseline_binary.exists():
            log(f"{case.name}: testbench binary {baseline_binary} missing")
            ok = False
        else:
            ok = run_baseline(Case, case, baseline_binary) and ok
    log(f"{case.name}: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
