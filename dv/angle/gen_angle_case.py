#!/usr/bin/env python3
"""Write the inputs and expected records of one angle engine bench case."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from sfr_model.chain import angle_of_cell, snr_code  # noqa: E402
from sfr_model.config import HeadConfig, geometry_word  # noqa: E402
from sfr_model.records import REC_SUMMARY, pack_point  # noqa: E402

HEADS = 4
SLOTS = 2
TILE_SAMPLES = 16384


class Point:
    def __init__(self, **fields):
        self.__dict__.update(fields)


def head_configs(case, rng):
    """Settings and tables of the four heads."""
    configs = []
    if case == "throughput":
        shapes = [(16, 12, 6, 3)] * HEADS
    else:
        shapes = [(16, 12, 6, 3), (5, 3, 4, 1), (8, 5, 5, 0), (16, 8, 6, 4)]
    for head, (num_rx, num_tx, az_log2, el_log2) in enumerate(shapes):
        cfg = HeadConfig(range_log2=8, chirp_log2=8, num_rx=num_rx, num_tx=num_tx,
                         band_log2=4, tx_band=list(range(num_tx)),
                         az_log2=az_log2, el_log2=el_log2)
        cfg.az_scale = (1 << az_log2) - 1 if head != 3 else 0x15
        cfg.el_scale = (1 << el_log2) - 1 if head != 2 else 0
        n_vc = num_rx * num_tx
        n_az = 1 << az_log2
        n_el = 1 << el_log2

        # Calibration near unity with a small phase error per channel
        phase = rng.uniform(-0.3, 0.3, n_vc)
        gain = rng.uniform(0.8, 1.2, n_vc)
        cfg.calib = [(int(round(16384 * g * np.cos(p))), int(round(16384 * g * np.sin(p))))
                     for g, p in zip(gain, phase)]

        # Rows of a filled rectangle, with a few disabled, shared and outside entries
        per_row = max(1, n_vc // max(1, min(n_el, 8)))
        words = []
        for v in range(n_vc):
            row = min(v // per_row, n_el - 1)
            col = (v % per_row) % n_az
            if case != "throughput" and head == 2:
                # Both channels of every pair in one grid lane, and some shared positions
                col = (4 * v + v // 8) % n_az
            words.append(geometry_word(1, row, col))
        if case != "throughput":
            words[1] = geometry_word(0, 0, 1)
            words[-1] = geometry_word(1, 0, 0)
            words[-2] = geometry_word(1, min(n_el, 15), 3)
        cfg.geometry = words
        configs.append(cfg)
    return configs


def tile_rows(cfg):
    rows = 1
    while rows * 2 * cfg.n_chirps * cfg.num_rx <= TILE_SAMPLES:
        rows *= 2
    return min(rows, cfg.n)


def vc_address(cfg, base, r, dprime):
    rt = tile_rows(cfg)
    tile = base + (r // rt) * rt * cfg.n_chirps * cfg.num_rx * 4
    return tile + ((r % rt) * cfg.dprime + dprime) * cfg.n_vc * 4


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=["throughput", "mixed"])
    parser.add_argument("out")
    parser.add_argument("--cells", type=int, default=80)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    configs = head_configs(args.case, rng)
    bases = [[((head * SLOTS + slot) << 24) + 0x10000000 for slot in range(SLOTS)]
             for head in range(HEADS)]
    epochs = [[(3 * head + slot) % 16 for slot in range(SLOTS)] for head in range(HEADS)]
    frames = [[100 * head + slot + 7 for slot in range(SLOTS)] for head in range(HEADS)]

    memory = {}
    used = set()
    items = []
    expected = []
    for index in range(args.cells):
        head = index % HEADS if args.case == "mixed" else (index // 3) % HEADS
        slot = int(rng.integers(0, SLOTS))
        cfg = configs[head]
        stale = args.case == "mixed" and rng.random() < 0.08
        epoch = epochs[head][slot] ^ (1 if stale else 0)
        r = int(rng.integers(0, cfg.n))
        dprime = int(rng.integers(0, cfg.dprime))
        while (head, slot, r, dprime) in used:
            r = int(rng.integers(0, cfg.n))
            dprime = int(rng.integers(0, cfg.dprime))
        used.add((head, slot, r, dprime))
        shift = int(rng.integers(0, cfg.bands))
        power = int(rng.integers(1, 1 << 32))
        noise = int(rng.integers(0, 1 << int(rng.integers(1, 33))))
        excess = 0

        # Channel data: a plane wave over the grid plus noise, some near full scale
        n_vc = cfg.n_vc
        amplitude = 30000 if rng.random() < 0.1 else float(rng.uniform(200, 6000))
        u = rng.uniform(0, 2 * np.pi)
        w = rng.uniform(0, 2 * np.pi)
        rows = np.array([(word >> 8) & 0xF for word in cfg.geometry])
        cols = np.array([word & 0x3F for word in cfg.geometry])
        wave = amplitude * np.exp(1j * (u * cols + w * rows + rng.uniform(0, 2 * np.pi)))
        wave = wave + rng.normal(0, amplitude / 20 + 1, n_vc) + 1j * rng.normal(0, amplitude / 20 + 1, n_vc)
        vc_re = np.clip(np.round(wave.real), -32768, 32767).astype(np.int64)
        vc_im = np.clip(np.round(wave.imag), -32768, 32767).astype(np.int64)
        address = vc_address(cfg, bases[head][slot], r, dprime)
        if not stale:
            for v in range(n_vc):
                memory[address + 4 * v] = (int(vc_im[v]) & 0xFFFF) << 16 | (int(vc_re[v]) & 0xFFFF)

        az, el, _, _, mask = angle_of_cell(vc_re, vc_im, cfg)
        doppler = dprime + shift * cfg.dprime
        record = pack_point(head, frames[head][slot], Point(
            shift=shift, range_bin=r, doppler=doppler, az=az, el=el, power=power,
            snr=snr_code(power, noise)))

        # Record of the same item without data, as a stale or cut item carries it
        zero = np.zeros(n_vc, dtype=np.int64)
        az_zero, el_zero, _, _, _ = angle_of_cell(zero, zero, cfg)
        zero_record = pack_point(head, frames[head][slot], Point(
            shift=shift, range_bin=r, doppler=doppler, az=az_zero, el=el_zero, power=power,
            snr=snr_code(power, noise)))

        # Beats that hold the cell's channels
        beats = (address + 4 * n_vc - 1) // 32 - address // 32 + 1
        items.append((head, slot, epoch, 0, r, dprime, shift, power, noise, excess))
        expected.append((head, slot, epoch, 0, 1 if stale else 0, excess, record, 0 if stale else mask,
                         zero_record, beats, mask))

    # One frame-end marker per head and slot in use
    for head in range(HEADS):
        for slot in range(SLOTS):
            excess = int(rng.integers(0, 20))
            record = REC_SUMMARY | (head << 2) | ((frames[head][slot] & 0xFFFF) << 8)
            items.append((head, slot, epochs[head][slot], 1, 0, 0, 0, 0, 0, excess))
            expected.append((head, slot, epochs[head][slot], 1, 0, excess, record, 0, record, 0, 0))

    with open(os.path.join(args.out, "heads.txt"), "w") as out:
        for head, cfg in enumerate(configs):
            for slot in range(SLOTS):
                out.write("%d %d %d %d %d %d %d %d %d %d %d %d %x %d %d\n" % (
                    head, slot, cfg.range_log2, cfg.chirp_log2, cfg.num_rx, cfg.num_tx,
                    cfg.band_log2, cfg.az_log2, cfg.el_log2, cfg.az_scale, cfg.el_scale,
                    epochs[head][slot], bases[head][slot], frames[head][slot], 0))
    with open(os.path.join(args.out, "tables.txt"), "w") as out:
        for head, cfg in enumerate(configs):
            for v in range(cfg.n_vc):
                re, im = cfg.calib[v]
                out.write("%d 2 %d %08x\n" % (head, v, ((im & 0xFFFF) << 16) | (re & 0xFFFF)))
                out.write("%d 3 %d %08x\n" % (head, v, cfg.geometry[v]))
    with open(os.path.join(args.out, "memory.txt"), "w") as out:
        for address in sorted(memory):
            out.write("%x %08x\n" % (address, memory[address]))
    with open(os.path.join(args.out, "items.txt"), "w") as out:
        for item in items:
            out.write("%d %d %d %d %d %d %d %x %x %d\n" % item)
    with open(os.path.join(args.out, "expected.txt"), "w") as out:
        for entry in expected:
            out.write("%d %d %d %d %d %d %032x %03x %032x %d %03x\n" % entry)
    print("angle case %s: %d items, %d memory words written to %s" % (
        args.case, len(items), len(memory), args.out))


if __name__ == "__main__":
    main()
