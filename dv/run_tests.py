#!/usr/bin/env python3
"""Silverfish-RSP test runner."""

import argparse
import hashlib
import json
import os
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
KNOWN_FAILURES = ROOT / "dv" / "tests" / "known_failures.txt"
DURATIONS = ROOT / "dv" / "tests" / "durations.txt"
CASES = ROOT / "dv" / "tests" / "cases"

# Wall-clock limit of every test. It only stops a hung process on a loaded machine; a test's own
# cycle watchdog is its check. A top-level build took more than an hour on a machine loaded
# three times over, so builds get four.
HANG_LIMIT_S = 3600
BUILD_LIMIT_S = 4 * 3600

# Line, branch and cover-point data of every RTL block and bound checker
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# Stress variants that run in make regress and not in CI, each with the reason
REGRESS = {
    "top_isolation_markers": "two-head form of top_isolation4_markers",
    "top_isolation_stall": "two-head form of top_isolation4_stall",
    "top_isolation_slverr": "two-head form of top_isolation4_slverr",
    "top_isolation_decerr": "two-head form of top_isolation4_decerr",
    "top_isolation_flood": "two-head form of top_isolation4_flood",
    "top_doppler_rate_1rx": "rate check at 1 RX, beside 3 RX in pairs and 16 RX in CI",
    "top_doppler_rate_2rx": "rate check at 2 RX, beside 3 RX in pairs and 16 RX in CI",
    "top_doppler_rate_3rx": "rate check at 3 RX, beside 3 RX in pairs and 16 RX in CI",
    "top_ecc_double_chirp": "head RAM class, beside top_ecc_double_ingest in CI",
    "top_ecc_double_stage": "head RAM class, beside top_ecc_double_ingest in CI",
    "top_ecc_double_shared_more": "shared state class, beside top_ecc_double_shared in CI",
    "top_range_1024": "largest range frame, beside top_range_sqnr_1024 in CI",
    "top_tile_size_4k": "the 4,096-sample tile build, a testbench build of its own for one test",
}


# Testbench builds, started in this order: the full build without coverage, which most
# top-level runs below use, the full build, the reduced build used for place and route, and a
# build with the smallest Doppler tile
TB_BUILDS = {
    # Keep every variable a class member in the build that mutants reuse. Otherwise a mutant that
    # moves the split points of a large function turns some locals into members, which changes the
    # class header that every generated file includes, so its build recompiles the whole testbench.
    "tb_plain": ["-fno-localize"],
    "tb": [],
    "tb_reduced": ["-GNUM_HEADS=2", "-GRANGE_FFT_SIZE=256"],
    "tb_tile4k": ["-GTILE_SIZE=4096"],
}

# Coverage about doubles the simulation time (top_doppler_rate_16rx took 177 to 200 s on the
# coverage build against 99 s without), so make test runs these tests, and the baseline of every
# pair and unchanged-run case, on the full build without coverage. A baseline repeats the
# fault-free scene whose faulted run is simulated with coverage. The tests below repeat normal
# operation that shorter tests also run, and make coverage must reach its figures without them.
UNINSTRUMENTED = {
    "top_uc2_four_heads": "ten frames of four heads running normally, as in top_peak_rate, "
                          "top_doppler_mixed_sizes and the four-head isolation runs",
}

# Long tests that hit no line, branch or cover point that the tests left on the coverage build
# miss. The list comes from each test's own coverage data in a full CI run, and make coverage
# still checks its figures without them, so a change that needs one of them shows as a miss.
COVERED_BY_SHORTER = (
    "angle_shares_short", "both_slots", "doppler_512", "ecc_double_ingest", "ecc_single_read",
    "flood_stream_bucket", "interference", "isolation4_bucket", "isolation4_decerr",
    "isolation4_decerr_ring", "isolation4_firewall", "isolation4_flood",
    "isolation4_late_angle_read", "isolation4_late_cube_write", "isolation4_late_doppler_read",
    "isolation4_markers", "isolation4_overrun", "isolation4_slow_writeback", "isolation4_slverr",
    "isolation4_stall", "marker_fence", "peak_rate", "points_limit", "range_sqnr_1024",
    "reconfig_fields", "reconfig_heads", "ring_full", "soft_reset", "turn_disable_halted",
    "turn_disable_idle", "turn_first_tile_100", "turn_first_tile_4097", "turn_halted",
    "turn_join_debt", "turn_late_admission", "turn_short_tiles", "uc1_long_range",
    "writeback_order",
)
UNINSTRUMENTED.update({f"top_{name}": "adds no coverage point to the tests on the coverage build"
                       for name in COVERED_BY_SHORTER})
# The longest simulation runs at the normal priority and every other test at nice 5, so that
# on a loaded machine it keeps a core of its own and ends within its wall-clock limit. The
# testbench builds keep the normal priority, because the tests wait for them.
PRIORITY = {"top_uc2_four_heads"}
LOWER_PRIORITY = ["nice", "-n", "5"]

# cases that run on a build other than the full one
CASE_BUILDS = {"reduced_build": "tb_reduced", "reduced_window_banks": "tb_reduced",
               "tile_size_4k": "tb_tile4k"}
FEW_TEST_BUILDS = set(CASE_BUILDS.values())


def cores():
    return len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count() or 2


def build_jobs(jobs):
    """Compile jobs of one unit build: SFR_BUILD_JOBS, or one task's share of the cores."""
    return os.environ.get("SFR_BUILD_JOBS") or str(max(1, cores() // max(1, jobs)))


def tb_build_jobs(name="tb"):
    """Compile jobs of a top-level build: SFR_BUILD_JOBS, or every core for the two full builds,
    which most top-level tests wait for, and a quarter of them for each of the others, which one
    test each waits for. They start together."""
    if os.environ.get("SFR_BUILD_JOBS"):
        return os.environ["SFR_BUILD_JOBS"]
    return str(cores() if name in ("tb", "tb_plain") else max(1, cores() // 4))


def tb_build_command(build, name="tb", coverage=False):
    # one C++ file per piece of Verilator's output rather than one per job, so that the work
    # spreads over every job and ccache keeps the pieces that a mutant leaves alone; functions are
    # split too, because one sequential block function of 34,000 lines took GCC most of an hour.
    # The model code keeps Verilator's -Os, which simulated faster than -O2 and built as fast.
    # A build that only one or two short tests run on compiles it at -O1 instead, which saves
    # more compile time than those tests lose in simulation.
    return ["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
            "--timescale", "1ps/1ps", "-O2", "-j", tb_build_jobs(name), "--output-groups", "0",
            "--output-split-cfuncs", "2000",
            "--Mdir", str(build / name / "obj"), "-f", "dv/tb/tb.f",
            "--top-module", "sfr_tb_top", "-o", "sfr_tb"] \
        + (["-MAKEFLAGS", "OPT_FAST=-O1"] if name in FEW_TEST_BUILDS else []) \
        + (COVERAGE_FLAGS if coverage and name != "tb_plain" else []) + TB_BUILDS[name] \
        + os.environ.get("SFR_VERILATOR_FLAGS", "").split()


def compiler_cache(env, build):
    """Send every C++ compile through ccache when it is installed, with one cache in the build
    folder that make mutants shares."""
    if not shutil.which("ccache"):
        return "no ccache"
    env.setdefault("OBJCACHE", "ccache")
    env.setdefault("CCACHE_DIR", str(build / "ccache"))
    # copies of the repository differ only in their folder, so paths below it are made relative
    env.setdefault("CCACHE_BASEDIR", str(ROOT))
    env.setdefault("CCACHE_NOHASHDIR", "1")
    # Verilator includes its precompiled header with -include, which ccache takes only when told
    # that the header's macros and time stamps do not matter
    env.setdefault("CCACHE_SLOPPINESS",
                   "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    return f"ccache in {env['CCACHE_DIR']}"


def case_command(build, name, tb="tb"):
    return [sys.executable, "dv/tb/sfr_tb_case.py", str(CASES / f"{name}.json"),
            "--build", str(build / tb)]


def has_baseline(name):
    """Whether a top-level case runs a baseline beside its own run."""
    spec = json.loads((CASES / f"{name[4:]}.json").read_text())
    return bool(spec.get("baseline") or spec.get("unchanged_run"))


def test_builds(name, coverage, mutant):
    """The testbench build that a top-level test runs on, and the one its baseline runs on. A
    mutant's test runs on make test's build without coverage, whose objects ccache holds."""
    tb = CASE_BUILDS.get(name[4:], "tb")
    if not coverage or tb != "tb":
        return tb, tb
    if mutant or name in UNINSTRUMENTED:
        return "tb_plain", "tb_plain"
    return tb, "tb_plain" if has_baseline(name) else tb


def test_list(build):
    """Every test as (name, command, time limit in seconds), CI and regress alike."""
    tests = [
        ("model_fft", [sys.executable, "model/tests/test_fft.py"], 120),
        ("model_chain", [sys.executable, "model/tests/test_chain.py"], 300),
        ("model_interference", [sys.executable, "model/tests/test_interference.py"], 300),
    ]
    for unit in ("fft", "angle", "fabric", "sched", "ingest", "detect", "ram", "output"):
        tests.append((f"unit_{unit}", ["make", "--no-print-directory", "-f", f"dv/{unit}/{unit}.mk",
                                       "test", f"BUILD={build / unit}"], 900))
    for name in ("smallest_sizes", "full_rate_n64", "uc1_long_range", "range_sqnr_1024",
                 "angle_accuracy", "ring_full", "core_reset", "apb_reset", "backpressure",
                 "commit_lock", "table_swap", "reconfig", "apb_reset_odd", "apb_reset_first_cycle",
                 "soft_reset", "registers",
                 "isolation_markers", "isolation_stall", "isolation_slverr", "isolation_decerr",
                 "isolation_flood", "writeback_order",
                 "slow_memory", "interference", "interference_boundary", "doppler_rate_1rx",
                 "doppler_rate_2rx", "doppler_rate_3rx", "doppler_rate_3rx_pairs", "doppler_rate_16rx",
                 "fast_chirps", "marker_fence", "second_frame", "both_slots", "max_channels",
                 "doppler_512", "range_1024", "points_limit", "points_dropped_saturate",
                 "cube_partial_strobes"):
        tests.append((f"top_{name}", case_command(build, name), 900))
    for name, tb in CASE_BUILDS.items():
        tests.append((f"top_{name}", case_command(build, name, tb), 900))
    for name in ("saturation", "reconfig_heads", "os_cfar"):
        tests.append((f"top_{name}", case_command(build, name), 900))
    for name, limit in (("uc2_four_heads", 1800), ("angle_shares", 600), ("angle_shares_short", 600),
                        ("peak_rate", 1200),
                        ("doppler_mixed_sizes", 600),
                        ("isolation4_markers", 900), ("isolation4_stall", 900),
                        ("isolation4_slverr", 900), ("isolation4_decerr", 900),
                        ("isolation4_decerr_ring", 900), ("isolation4_firewall", 900),
                        ("isolation4_bucket", 900), ("isolation4_overrun", 900),
                        ("isolation4_flood", 900)):
        tests.append((f"top_{name}", case_command(build, name), limit))
    for name, limit in (("ecc_single", 600), ("ecc_single_more", 600), ("ecc_single_read", 900),
                        ("ecc_double_chirp", 900), ("ecc_double_stage", 900),
                        ("ecc_double_ingest", 900), ("ecc_double_shared", 900),
                        ("ecc_double_shared_more", 900), ("ecc_double_framing", 600),
                        ("gather_abort_ecc", 600)):
        tests.append((f"top_{name}", case_command(build, name), limit))
    for name, limit in (("turn_late_admission", 900), ("turn_halted", 900), ("turn_idle", 900),
                        ("turn_disable_halted", 900), ("turn_disable_idle", 900),
                        ("flood_no_bucket", 900),
                        ("flood_stream_bucket", 900), ("reconfig_fields", 1200)):
        tests.append((f"top_{name}", case_command(build, name), limit))
    for name, limit in (("deadline", 600), ("config_refused", 600), ("commit_refused_idle", 600),
                        ("commit_refused_halted", 600), ("commit_refused_after_drain", 600),
                        ("commit_refused_enable", 600), ("enable_takes_set", 600),
                        ("isolation4_slow_writeback", 900)):
        tests.append((f"top_{name}", case_command(build, name), limit))
    for name, limit in (("isolation4_late_doppler_read", 900), ("isolation4_late_angle_read", 900),
                        ("isolation4_late_cube_write", 900),
                        ("turn_first_tile_100", 900), ("turn_first_tile_4097", 900),
                        ("turn_short_tiles", 900), ("turn_join_debt", 900),
                        ("response_limit", 600), ("isolation4_slow_within_limit", 900),
                        ("isolation4_slow_gather_within_limit", 900)):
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


def load_durations():
    durations = {}
    if DURATIONS.exists():
        for line in DURATIONS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, seconds = line.split()
                durations[name] = float(seconds)
    return durations


def save_durations(results):
    """Merge this run's wall-clock times into the table the runner orders its tests by."""
    durations = load_durations()
    durations.update({name: seconds for name, _, seconds in results if not name.startswith("tb")})
    lines = ["# Wall-clock seconds of each test in its last full run, written by",
             "# dv/run_tests.py --save-durations. The runner starts the longest tests first."]
    lines += [f"{name} {durations[name]:.0f}" for name in sorted(durations)]
    DURATIONS.write_text("\n".join(lines) + "\n")


def source_hash():
    """Digest of every tracked file that a test reads, to tell whose coverage data is whose."""
    files = subprocess.run(["git", "ls-files", "rtl", "dv", "model", "syn/lint.vlt"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    digest = hashlib.sha256()
    for name in sorted(files):
        path = ROOT / name
        if path.is_file():
            digest.update(name.encode() + b"\0" + path.read_bytes() + b"\0")
    return digest.hexdigest()


def run(name, command, limit, logs, env=None):
    """Run one test or build to its end. Returns its name, result, detail, wall-clock seconds,
    log and the CPU seconds (user and system) of it and every process below it."""
    start = time.time()
    log_path = logs / f"{name}.log"
    cpu = 0.0
    try:
        with open(log_path, "w") as out:
            # a session of its own, so that a time-out stops the compilers and simulators below
            proc = subprocess.Popen(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                    env=env, start_new_session=True)
            expired = threading.Event()

            def expire():
                expired.set()
                try:
                    os.killpg(proc.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass

            timer = threading.Timer(limit, expire)
            timer.start()
            try:
                # wait4 reports the CPU time of the whole process tree that the test waited for
                _, status, usage = os.wait4(proc.pid, 0)
            finally:
                timer.cancel()
            proc.returncode = os.waitstatus_to_exitcode(status)
            cpu = usage.ru_utime + usage.ru_stime
        if expired.is_set():
            ok = False
            detail = f"no result after {limit} s, stopped as hung"
        else:
            ok = proc.returncode == 0
            detail = f"exit {proc.returncode}"
    except OSError as exc:
        ok = False
        detail = f"could not start: {exc}"
    return name, ok, detail, time.time() - start, log_path, cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=cores())
    parser.add_argument("--only", nargs="*", help="run only these tests")
    parser.add_argument("--regress", action="store_true",
                        help="run the stress variants kept out of CI instead of the CI tests")
    parser.add_argument("--coverage", action="store_true",
                        help="build every testbench with coverage and keep each run's data")
    parser.add_argument("--coverage-build", action="store_true",
                        help="run on make test's builds, as make mutants does to take their "
                             "compiled objects from ccache: unit tests with coverage and "
                             "top-level tests on the full build without it; tag no data for "
                             "make coverage")
    parser.add_argument("--save-durations", action="store_true",
                        help="write this run's times into dv/tests/durations.txt")
    args = parser.parse_args()
    # a coverage build lives in a folder of its own, so that no binary is taken for the other kind
    coverage = args.coverage or args.coverage_build
    build = Path(args.build).resolve() / ("coverage" if coverage else "")
    logs = build / "tb" / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    known = load_known_failures()
    jobs = max(1, args.jobs)

    # choose the tests
    tests = test_list(build)
    unknown = sorted(set(REGRESS) - {n for n, _, _ in tests})
    if unknown:
        print(f"regress list names tests that do not exist: {' '.join(unknown)}", flush=True)
        return 1
    if args.only:
        missing = sorted(set(args.only) - {n for n, _, _ in tests})
        if missing:
            print(f"no such test: {' '.join(missing)}", flush=True)
            return 1
        tests = [t for t in tests if t[0] in args.only]
    elif args.regress:
        tests = [t for t in tests if t[0] in REGRESS]
        for name in tests:
            print(f"regress: {name[0]} ({REGRESS[name[0]]})", flush=True)
        if not tests:
            print("regress: the regress list is empty, every test runs in CI", flush=True)
    else:
        tests = [t for t in tests if t[0] not in REGRESS]

    # coverage data goes to one folder per run, tagged with the sources it was taken from
    env = dict(os.environ, JOBS=build_jobs(jobs))
    print(f"compiler: {compiler_cache(env, Path(args.build).resolve())}", flush=True)
    coverage_dir = build / "data"
    if coverage:
        shutil.rmtree(coverage_dir, ignore_errors=True)
        coverage_dir.mkdir(parents=True)
        env["SFR_COVERAGE_DIR"] = str(coverage_dir)
        print(f"coverage data goes to {coverage_dir}", flush=True)
    unit_args = [f"JOBS={build_jobs(jobs)}"] + (["COVERAGE=1"] if coverage else [])
    tests = [(n, c + unit_args if c[0] == "make" else c, l) for n, c, l in tests]

    # place each top-level test and its baseline on their builds
    placed = {n: test_builds(n, coverage, args.coverage_build) for n, _, _ in tests
              if n.startswith("top_")}
    for index, (name, command, limit) in enumerate(tests):
        if name in placed:
            tb, baseline = placed[name]
            command = case_command(build, name[4:], tb) \
                + (["--baseline-build", str(build / baseline)] if baseline != tb else [])
            tests[index] = (name, command, limit)
    plain_runs = sorted(n for n, (tb, _) in placed.items() if tb == "tb_plain")
    plain_baselines = sorted(n for n, (tb, base) in placed.items()
                             if tb != base and base == "tb_plain")
    if coverage and not args.coverage_build:
        reasons = {}
        for name in plain_runs:
            reasons.setdefault(UNINSTRUMENTED[name], []).append(name)
        for reason, names in reasons.items():
            print(f"without coverage ({reason}): {' '.join(names)}", flush=True)
        if plain_baselines:
            print(f"without coverage: the baselines of {len(plain_baselines)} tests", flush=True)

    # tests without a top-level build go first, so that they run beside the builds, then the
    # longest first, so that the pool ends together; a test with no measured time counts as long
    durations = load_durations()
    tests.sort(key=lambda t: (t[0].startswith("top_"), -durations.get(t[0], 600)))

    # each top-level testbench is built once, as a task of the pool, when a test needs it
    needed = {tb: any(tb in builds_of_test for builds_of_test in placed.values())
              for tb in TB_BUILDS}
    results = []
    cpu_times = {}
    started = time.time()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        builds = {}
        for tb, need in needed.items():
            if need:
                (build / tb).mkdir(parents=True, exist_ok=True)
                print(f"building the top-level testbench ({tb}) with {tb_build_jobs(tb)} jobs",
                      flush=True)
                builds[tb] = pool.submit(run, f"{tb}_build",
                                         tb_build_command(build, tb, coverage),
                                         BUILD_LIMIT_S, logs, env)

        def task(name, command, limit):
            for tb in dict.fromkeys(placed.get(name, ())):
                if not builds[tb].result()[1]:
                    return (name, False, f"testbench {tb} did not build", 0.0,
                            logs / f"{tb}_build.log", 0.0)
            if name not in PRIORITY and shutil.which("nice"):
                command = LOWER_PRIORITY + command
            return run(name, command, max(limit, HANG_LIMIT_S), logs, env)

        futures = list(builds.values()) + [pool.submit(task, n, c, t) for n, c, t in tests]
        for future in as_completed(futures):
            name, ok, detail, seconds, log_path, cpu = future.result()
            status = "PASS" if ok else ("FAIL (known)" if name in known else "FAIL")
            print(f"{status} {name} ({seconds:.0f} s, CPU {cpu:.0f} s, {detail})", flush=True)
            if not ok:
                print(f"  see {log_path}", flush=True)
                if name in known:
                    print(f"  known failure: {known[name]}", flush=True)
            results.append((name, ok, seconds))
            cpu_times[name] = cpu

    if args.coverage:
        tag = {"sources": source_hash(), "regress": args.regress, "only": args.only,
               "tests": [n for n, _, _ in tests if n not in plain_runs],
               "uninstrumented": plain_runs, "uninstrumented_baselines": plain_baselines}
        (coverage_dir / "run.json").write_text(json.dumps(tag, indent=1) + "\n")
    if args.save_durations:
        save_durations(results)

    # list the CPU time of every build and test, largest first
    print(f"CPU time of each build and test, {jobs} at a time:", flush=True)
    for name in sorted(cpu_times, key=lambda n: -cpu_times[n]):
        wall = next(seconds for n, _, seconds in results if n == name)
        print(f"  {name:40s} {cpu_times[name]:7.0f} s CPU {wall:7.0f} s wall-clock", flush=True)
    builds_cpu = sum(cpu_times.get(f"{tb}_build", 0.0) for tb in TB_BUILDS)
    print(f"CPU time: {sum(cpu_times.values()):.0f} s in all, {builds_cpu:.0f} s of it in "
          f"top-level testbench builds, in {time.time() - started:.0f} s wall-clock", flush=True)

    passed = sum(1 for _, ok, _ in results if ok)
    failed = len(results) - passed
    unexpected = [n for n, ok, _ in results if not ok and n not in known]
    stale = [n for n, ok, _ in results if ok and n in known]
    for name in stale:
        print(f"note: {name} passes but is listed as a known failure", flush=True)
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
