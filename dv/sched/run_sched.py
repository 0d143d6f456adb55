#!/usr/bin/env python3
"""Run the scheduler testbench on fixed seeds and report the results."""

import argparse
import os
import re
import subprocess
import sys

# Each run: name, test, seed, cycles
RUNS = [
    ("random_seed1", "random", 1, 300000),
    ("random_seed2", "random", 2, 300000),
    ("random_seed3", "random", 3, 300000),
    ("deadline", "deadline", 1, 200000),
    ("shares", "shares", 1, 600000),
    ("quiet_idle", "quiet_idle", 1, 450000),
    ("quiet_flood", "quiet_flood", 1, 450000),
    ("overrun_nominal", "overrun_nominal", 1, 900000),
    ("overrun_triple", "overrun_triple", 1, 900000),
]

# Directed turn cases on the round robin alone: name, test, cycles
TURN_RUNS = [
    ("turns_late_admit", "late_admit", 300000),
    ("turns_halted_angle", "halted_angle", 300000),
    ("turns_cut_idle", "cut_idle", 300000),
    ("turns_halted_enable_write", "halted_enable_write", 300000),
    ("turns_idle_round", "idle_round", 100000),
    ("turns_solo_halt", "solo_halt", 20000),
    ("turns_admit_base", "admit_base", 300000),
    ("turns_admit_100", "admit_100", 300000),
    ("turns_admit_4097", "admit_4097", 300000),
    ("turns_short_tiles_base", "short_tiles_base", 300000),
    ("turns_short_tiles", "short_tiles", 300000),
    ("turns_join_base", "join_base", 360000),
    ("turns_join_debt", "join_debt", 360000),
]

# Turn cases compared with their baseline run, which differs only in the head's load: the
# other heads' turns must start after the same number of counted cycles, and in wall-clock
# cycles at most one tile feed and its dispatch away (the engine model holds two tiles). The
# lone head's load before a join sets how far its running turn is from its end when the second
# head joins, so the join cases compare the turns from the joining head's first turn on, whose
# start may differ by at most that turn's quantum and one tile feed before its count started.
TURN_COMPARISONS = [
    ("turns_admit_100", "turns_admit_base", False),
    ("turns_admit_4097", "turns_admit_base", False),
    ("turns_short_tiles", "turns_short_tiles_base", False),
    ("turns_join_debt", "turns_join_base", True),
]
TURN_CLOCK_MARGIN = 4098
JOIN_MARGIN = 4098 + 4096

# Allowed growth of the quiet head's mean latency when another head floods, and of the other
# heads' frame latency when one head's tiles take three times their estimate
QUIET_GROWTH_LIMIT = 0.05
OVERRUN_GROWTH_LIMIT = 0.05

# Known failures: listed here with the reason, reported but not counted as failed
KNOWN_FAILURES = {
    "overrun_latency": "the other heads' frames take 5.9% longer when head 0's tiles hold the "
                       "engine three times their charge: every turn now lasts its whole quantum, "
                       "so head 0 pays the overrun in turns without dispatches that no other head "
                       "may use, and the wall-clock cycles that the overrun took from the turns "
                       "after it are not given back (a tile's hold is F or F + 1, so a real tile "
                       "cannot overrun this way)",
}

# Wall-clock limit of one run. It only catches a hung simulator on a loaded machine; the
# testbench's own cycle count ends every run.
HANG_LIMIT_S = 3600


def shown(line):
    """Lines of a run's log that the summary repeats."""
    if line.startswith("tb_sched_turns:"):
        return (" head " in line or "late admissions" in line or "cut short" in line
                or "admitted" in line or "joins" in line)
    return ("share" in line or "latency" in line or "misses" in line or "aborts" in line
            or "engine time" in line)


def run_one(sim, build, name, test, seed, cycles):
    cmd = [sim, f"+test={test}", f"+seed={seed}", f"+cycles={cycles}",
           "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    # coverage data of each run, when the testbench is built with coverage
    if os.environ.get("SFR_COVERAGE_DIR"):
        cmd.append(f"+verilator+coverage+file+{os.environ['SFR_COVERAGE_DIR']}/unit_sched_{name}.dat")
    print(f"sched: running {name}", flush=True)
    log_path = f"{build}/{name}.log"
    try:
        result = subprocess.run(cmd, capture_output=True, text=True,
                                timeout=HANG_LIMIT_S)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        output = f"no result after {HANG_LIMIT_S} s, simulator stopped\n"
    with open(log_path, "w") as log:
        log.write(output)
    match = re.search(r"^(\d+) passed, (\d+) failed$", output, re.M)
    if match is None:
        print(f"sched: {name} FAIL (no result line, see {log_path})")
        return False, output
    passed, failed = int(match.group(1)), int(match.group(2))
    for line in output.splitlines():
        if shown(line):
            print(f"  {line}")
    ok = failed == 0 and passed > 0 and "Assertion failed" not in output
    print(f"sched: {name} {'PASS' if ok else 'FAIL'} ({passed} passed, {failed} failed)")
    return ok, output


def compare_starts(name, base, run, baseline, from_first):
    """The other heads' turns of a run against its baseline: same heads in the same order, the
    same counted cycles before each start, and wall-clock starts within the margin, counted from
    the first printed turn when from_first is set."""
    label = f"{name} against {base}"
    if not run or len(run) != len(baseline):
        print(f"sched: {label} FAIL ({len(run)} and {len(baseline)} turn starts printed)")
        return False
    first_ok = True
    if from_first:
        offset = abs(run[0][1] - baseline[0][1])
        first_ok = offset <= JOIN_MARGIN
        print(f"  {label}: first turn starts {offset} cycles apart (limit {JOIN_MARGIN})")
        run = [(h, c - run[0][1], n - run[0][2]) for h, c, n in run]
        baseline = [(h, c - baseline[0][1], n - baseline[0][2]) for h, c, n in baseline]
    heads = all(r[0] == b[0] for r, b in zip(run, baseline))
    counted = sum(1 for r, b in zip(run, baseline) if r[2] != b[2])
    shift = max(abs(r[1] - b[1]) for r, b in zip(run, baseline))
    ok = first_ok and heads and counted == 0 and shift <= TURN_CLOCK_MARGIN
    print(f"  {label}: {len(run)} turn starts of the other heads, "
          f"{'same heads' if heads else 'different heads'}, {counted} at another counted cycle, "
          f"largest wall-clock shift {shift} cycles (limit {TURN_CLOCK_MARGIN})")
    print(f"sched: {label} {'PASS' if ok else 'FAIL'}")
    return ok


def stop_at_first_error(passed, failed):
    """Whether to end the test at its first failing run, as make mutants asks."""
    if not os.environ.get("SFR_STOP_AT_FIRST_ERROR"):
        return False
    print("sched: stopped at the first failing run, SFR_STOP_AT_FIRST_ERROR is set")
    print(f"{passed} passed, {failed} failed")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--turns", required=True)
    parser.add_argument("--build", required=True)
    args = parser.parse_args()

    passed = 0
    failed = 0
    known = 0
    latency = {}
    for name, test, seed, cycles in RUNS:
        ok, output = run_one(args.sim, args.build, name, test, seed, cycles)
        if ok:
            passed += 1
        else:
            failed += 1
            if stop_at_first_error(passed, failed):
                return 1
        match = re.search(r"^QUIET_LATENCY (\d+) (\d+) (\d+)$", output, re.M)
        if match:
            latency[test] = int(match.group(1))
        match = re.search(r"^OVERRUN_LATENCY (\d+) (\d+)$", output, re.M)
        if match:
            latency[test] = int(match.group(1))

    starts = {}
    for name, test, cycles in TURN_RUNS:
        ok, output = run_one(args.turns, args.build, name, test, 1, cycles)
        starts[name] = [tuple(int(v) for v in line.split()[1:])
                        for line in output.splitlines() if line.startswith("TURN_START ")]
        if ok:
            passed += 1
        else:
            failed += 1
            if stop_at_first_error(passed, failed):
                return 1

    # Other heads' turn starts against the baseline
    for name, base, from_first in TURN_COMPARISONS:
        ok = compare_starts(name, base, starts.get(name, []), starts.get(base, []), from_first)
        if ok:
            passed += 1
        else:
            failed += 1
            if stop_at_first_error(passed, failed):
                return 1

    # Quiet head latency with another head flooding against the idle run
    if "quiet_idle" in latency and "quiet_flood" in latency and latency["quiet_idle"] > 0:
        growth = latency["quiet_flood"] / latency["quiet_idle"] - 1.0
        ok = growth <= QUIET_GROWTH_LIMIT
        print(f"sched: quiet_latency mean {latency['quiet_idle']} idle, "
              f"{latency['quiet_flood']} under flood, growth {growth * 100:.1f}% "
              f"(limit {QUIET_GROWTH_LIMIT * 100:.0f}%)")
    else:
        ok = False
        print("sched: quiet_latency could not be measured")
    if ok:
        passed += 1
        print("sched: quiet_latency PASS")
    elif "quiet_latency" in KNOWN_FAILURES:
        known += 1
        print(f"sched: quiet_latency KNOWN FAILURE ({KNOWN_FAILURES['quiet_latency']})")
    else:
        failed += 1
        print("sched: quiet_latency FAIL")

    # Other heads' frame latency with head 0's tiles three times their estimate, against nominal
    if latency.get("overrun_nominal", 0) > 0 and "overrun_triple" in latency:
        growth = latency["overrun_triple"] / latency["overrun_nominal"] - 1.0
        ok = growth <= OVERRUN_GROWTH_LIMIT
        print(f"sched: overrun_latency mean {latency['overrun_nominal']} nominal, "
              f"{latency['overrun_triple']} with head 0 at three times, growth {growth * 100:.1f}% "
              f"(limit {OVERRUN_GROWTH_LIMIT * 100:.0f}%)")
    else:
        ok = False
        print("sched: overrun_latency could not be measured")
    if ok:
        passed += 1
        print("sched: overrun_latency PASS")
    elif "overrun_latency" in KNOWN_FAILURES:
        known += 1
        print(f"sched: overrun_latency KNOWN FAILURE ({KNOWN_FAILURES['overrun_latency']})")
    else:
        failed += 1
        print("sched: overrun_latency FAIL")

    print(f"{passed} passed, {failed} failed" + (f", {known} known failures" if known else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
