#!/usr/bin/env python3
"""Silverfish-RSP test runner."""

import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
KNOWN_FAILURES = ROOT / "dv" / "tests" / "known_failures.txt"
CASES = ROOT / "dv" / "tests" / "cases"


# Testbench builds: the full build, and the reduced build used for place and route
TB_BUILDS = {
    "tb": [],
    "tb_reduced": ["-GNUM_HEADS=2", "-GRANGE_FFT_SIZE=256"],
}
REDUCED_CASES = ("reduced_build",)


def tb_build_command(build, name="tb"):
    return ["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
            "--timescale", "1ps/1ps", "-O2", "-j", str(os.cpu_count() or 2), "--Mdir", str(build / name / "obj"),
            "-f", "dv/tb/tb.f", "--top-module", "sfr_tb_top", "-o", "sfr_tb"] + TB_BUILDS[name]


def case_command(build, name, tb="tb"):
    return [sys.executable, "dv/tb/sfr_tb_case.py", str(CASES / f"{name}.json"),
            "--build", str(build / tb)]


def test_list(build):
    """Every test as (name, command, time limit in seconds). The build runs first, alone."""
    tests = [
        ("model_fft", [sys.executable, "model/tests/test_fft.py"], 120),
        ("model_chain", [sys.executable, "model/tests/test_chain.py"], 300),
        ("model_interference", [sys.executable, "model/tests/test_interference.py"], 300),
    ]
    for unit in ("fft", "angle", "fabric", "sched", "ingest", "detect", "ram", "output"):
        tests.append((f"unit_{unit}", ["make", "--no-print-directory", "-f", f"dv/{unit}/{unit}.mk",
                                       "test", f"BUILD={build / unit}"], 900))
    # point output cases that fail against the current design, in a build folder of their own
    tests.append(("unit_output_known", ["make", "--no-print-directory", "-f", "dv/output/output.mk",
                                        "known", f"BUILD={build / 'output_known'}"], 900))
    for name in ("smallest_sizes", "full_rate_n64", "uc1_long_range", "range_sqnr_1024",
                 "angle_accuracy", "ring_full", "core_reset", "apb_reset", "backpressure",
                 "commit_lock", "table_swap", "reconfig", "apb_reset_odd", "soft_reset", "registers",
                 "isolation_markers", "isolation_stall", "isolation_slverr", "isolation_decerr",
                 "isolation_flood",
                 "slow_memory", "interference", "interference_boundary", "doppler_rate_1rx",
                 "doppler_rate_2rx", "doppler_rate_3rx", "doppler_rate_3rx_pairs", "doppler_rate_16rx",
                 "fast_chirps", "marker_fence", "second_frame", "both_slots", "max_channels",
                 "doppler_512", "range_1024", "points_limit"):
        tests.append((f"top_{name}", case_command(build, name), 900))
    for name in REDUCED_CASES:
        tests.append((f"top_{name}", case_command(build, name, "tb_reduced"), 900))
    for name in ("saturation", "reconfig_heads", "os_cfar"):
        tests.append((f"top_{name}", case_command(build, name), 900))
    for name, limit in (("uc2_four_heads", 1800), ("angle_shares", 600), ("peak_rate", 1200),
                        ("doppler_mixed_sizes", 600),
                        ("isolation4_markers", 900), ("isolation4_stall", 900),
                        ("isolation4_slverr", 900), ("isolation4_decerr", 900),
                        ("isolation4_decerr_ring", 900), ("isolation4_firewall", 900),
                        ("isolation4_bucket", 900), ("isolation4_overrun", 900),
                        ("isolation4_flood", 900)):
        tests.append((f"top_{name}", case_command(build, name), limit))
    for name, limit in (("ecc_single", 600), ("ecc_single_more", 600), ("ecc_double_chirp", 900),
                        ("ecc_double_stage", 900), ("ecc_double_ingest", 900),
                        ("ecc_double_shared", 900), ("ecc_double_shared_more", 900)):
        tests.append((f"top_{name}", case_command(build, name), limit))
    return tests


def load_known_failures():
    known = {}
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def run(name, command, limit, logs):
    start = time.time()
    log_path = logs / f"{name}.log"
    try:
        with open(log_path, "w") as out:
            proc = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=limit)
        ok = proc.returncode == 0
        detail = f"exit {proc.returncode}"
    except subprocess.TimeoutExpired:
        ok = False
        detail = f"timed out after {limit} s"
    except OSError as exc:
        ok = False
        detail = f"could not start: {exc}"
    return name, ok, detail, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", nargs="*", help="run only these tests")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    logs = build / "tb" / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    known = load_known_failures()

    tests = test_list(build)
    if args.only:
        tests = [t for t in tests if t[0] in args.only]
    results = []

    # build each top-level testbench once, when a top-level test needs it
    needed = {"tb": any(n.startswith("top_") and n[4:] not in REDUCED_CASES for n, _, _ in tests),
              "tb_reduced": any(n[4:] in REDUCED_CASES for n, _, _ in tests)}
    for tb, need in needed.items():
        if not need:
            continue
        print(f"building the top-level testbench ({tb})", flush=True)
        (build / tb).mkdir(parents=True, exist_ok=True)
        name, ok, detail, seconds, log_path = run(f"{tb}_build", tb_build_command(build, tb), 900, logs)
        print(f"{'PASS' if ok else 'FAIL'} {tb}_build ({seconds:.0f} s, {detail})", flush=True)
        results.append((name, ok))
        if not ok:
            print(f"  see {log_path}", flush=True)

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run, n, c, t, logs) for n, c, t in tests]
        for future in futures:
            name, ok, detail, seconds, log_path = future.result()
            status = "PASS" if ok else ("FAIL (known)" if name in known else "FAIL")
            print(f"{status} {name} ({seconds:.0f} s, {detail})", flush=True)
            if not ok:
                print(f"  see {log_path}", flush=True)
                if name in known:
                    print(f"  known failure: {known[name]}", flush=True)
            results.append((name, ok))

    passed = sum(1 for _, ok in results if ok)
    failed = len(results) - passed
    unexpected = [n for n, ok in results if not ok and n not in known]
    stale = [n for n, ok in results if ok and n in known]
    for name in stale:
        print(f"note: {name} passes but is listed as a known failure", flush=True)
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
