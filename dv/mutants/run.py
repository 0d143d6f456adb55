#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its test."""

import argparse
import os
import pathlib
import re
import resource
import shutil
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = pathlib.Path(__file__).resolve().parents[2]
MAX_WAIVED = 2


def load(table):
    rows = []
    lines = [x for x in pathlib.Path(table).read_text().splitlines() if not x.startswith("#")]
    keys = lines[0].split("\t")
    for line in lines[1:]:
        if line.strip():
            rows.append(dict(zip(keys, line.split("\t"))))
    return rows


def squeeze(text):
    return "".join(text.split())


def code_of(line):
    return line.partition("//")[0]


def follow_row(row, old_lines, new_lines):
    """Find a row's line after a change of whitespace only. Returns (line index, None) or
    (None, reason)."""
    index = locate(row, old_lines)
    if index is None:
        return None, "line not found in the base version"

    # Map the line's characters through the file with all whitespace removed
    old_stream = squeeze("".join(old_lines))
    if old_stream != squeeze("".join(new_lines)):
        return None, "file changed beyond whitespace"
    start = len(squeeze("".join(old_lines[:index])))
    code = squeeze(code_of(old_lines[index]))
    if not code:
        return None, "line holds no code"
    owner = []
    for number, line in enumerate(new_lines):
        owner.extend([number] * len(squeeze(line)))
    target = owner[start]
    if owner[start + len(code) - 1] != target:
        return None, "code now split over several lines"

    # The fault must apply to the new line exactly as it did to the old one
    new_code = code_of(new_lines[target])
    if row["old"] not in new_code:
        return None, f"'{row['old']}' no longer in the line"
    offset = start - len(squeeze("".join(new_lines[:target])))
    if offset + len(code) > len(squeeze(new_code)):
        return None, "code now runs into a comment"
    line = squeeze(new_code)
    expected = line[:offset] + squeeze(code_of(old_lines[index]).replace(row["old"], row["new"], 1)) \
        + line[offset + len(code):]
    if squeeze(new_code.replace(row["old"], row["new"], 1)) != expected:
        return None, "the fault would change another part of the line"
    return target, None


def follow(table, base):
    """Move every row of the table to its line after reformatting, or list the rows that
    cannot follow and leave the table as it is."""
    path = pathlib.Path(table)
    lines = path.read_text().splitlines()
    keys = [x for x in lines if not x.startswith("#")][0].split("\t")
    out = []
    refused = []
    moved = 0
    kept = 0
    for text in lines:
        if text.startswith("#") or not text.strip() or text.split("\t")[0] == keys[0]:
            out.append(text)
            continue
        row = dict(zip(keys, text.split("\t")))
        new_lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
        number = int(row["line"]) - 1
        if number < len(new_lines) and code_of(new_lines[number]).strip() == row["line_text"] \
                and locate(row, new_lines) == number:
            out.append(text)
            kept += 1
            continue
        shown = subprocess.run(["git", "show", f"{base}:{row['file']}"], cwd=ROOT,
                               capture_output=True, text=True)
        if shown.returncode != 0:
            refused.append((row, f"not in {base}"))
            continue
        target, reason = follow_row(row, shown.stdout.splitlines(keepends=True), new_lines)
        if reason:
            refused.append((row, reason))
            continue
        new_text = code_of(new_lines[target]).strip()
        followed = dict(row, line=str(target + 1), line_text=new_text)
        if locate(followed, new_lines) != target:
            refused.append((row, "the followed row does not find its own line"))
            continue
        print(f"follow: {row['id']} {row['file']}:{row['line']} -> {target + 1}"
              f"{'' if new_text == row['line_text'] else ', text now ' + repr(new_text)}", flush=True)
        row = followed
        out.append("\t".join(row[k] for k in keys))
        moved += 1
    for row, reason in refused:
        print(f"follow: {row['id']} {row['file']}:{row['line']} '{row['line_text']}' "
              f"cannot follow: {reason}", flush=True)
    if refused:
        print(f"follow: {len(refused)} rows cannot follow, table left as it was")
        return 1
    path.write_text("\n".join(out) + "\n")
    print(f"follow: {moved} rows moved, {kept} rows already in place")
    return 0


def copy_repo(dest):
    if dest.exists():
        shutil.rmtree(dest)
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True,
                           check=True).stdout.split()
    for name in files:
        target = dest / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)


def locate(row, text):
    """Index of a row's line in a file's lines, or None when the line is gone."""
    number = int(row["line"]) - 1
    if number >= len(text) or row["line_text"] not in text[number]:
        # The line may have moved with edits above it; it is gone only if not found once
        matches = [i for i, line in enumerate(text) if line.strip() == row["line_text"]]
        if len(matches) != 1:
            return None
        number = matches[0]
    if row["old"] not in text[number].partition("//")[0]:
        return None
    return number


def apply(copy, row):
    path = copy / row["file"]
    text = path.read_text().splitlines(keepends=True)
    number = locate(row, text)
    if number is None:
        return "line gone"
    code, sep, comment = text[number].partition("//")
    text[number] = code.replace(row["old"], row["new"], 1) + sep + comment
    path.write_text("".join(text))
    return None


def cores():
    return len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count() or 2


def mutant_env(build, jobs):
    """Environment of every mutant's test run: its share of the cores for builds, and the ccache
    folder of make test, whose compiled objects the copies reuse."""
    env = dict(os.environ)
    env.setdefault("SFR_BUILD_JOBS", str(max(1, cores() // jobs)))
    # a top-level test ends its simulation at the first error that it counts
    env["SFR_STOP_AT_FIRST_ERROR"] = "1"
    if shutil.which("ccache"):
        env.setdefault("CCACHE_DIR", str(pathlib.Path(build).parent / "ccache"))
    return env


# Settings of an equivalence proof. SAT induction decides nearly every partition, and sby is
# tried only on the partitions that it leaves undecided.
EQUIVALENCE_DEPTH = 10
EQUIVALENCE_SAT_TIMEOUT = 600
EQUIVALENCE_SBY_TIMEOUT = 1200
EQUIVALENCE_WALL_LIMIT = 3600

EQUIVALENCE_READ = """read_slang {files} --top {top}
prep -top {top}
memory_map
"""

EQUIVALENCE_CONFIG = """[gold]
{gold}
[gate]
{gate}
[collect *]
join *

[strategy sat]
use sat
depth {depth}
timeout {sat_timeout}

[strategy sby]
use sby
depth {depth}
engine smtbmc bitwuzla
timeout {sby_timeout}
"""


def eqy_verdict(workdir, status):
    """Read eqy's own result from its work folder. Returns None when every partition is proved,
    or the reason it is not."""
    if status == 124:
        return f"eqy stopped at the wall-clock limit of {EQUIVALENCE_WALL_LIMIT} s"
    if status != 0:
        return f"eqy exited with {status}"
    found = [x for x in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT") if (workdir / x).exists()]
    if found != ["PASS"]:
        return f"eqy status files: {' '.join(found) or 'none'}"

    # Refuse a vacuous pass, which eqy reports when no partition was made
    targets = workdir / "summary_targets.list"
    partitions = targets.read_text().split() if targets.exists() else []
    if not partitions:
        return "eqy made no partitions"
    for target in partitions:
        result = workdir / target
        verdict = result.read_text().split() if result.exists() else []
        if not verdict or verdict[0] != "PASS":
            return f"{target} reads {' '.join(verdict) or 'nothing'}"
    return None


def prove_equivalent(copy, row):
    """Prove the mutated module equal to the original with eqy. Returns None when proved, or the
    reason it is not, and the CPU seconds of the proof."""
    files = [x for x in (ROOT / "rtl" / "sfr_top.f").read_text().split() if x.endswith(".sv")]
    # Refuse a copy without the fault, such as one whose line is gone, which would prove itself
    if (copy / row["file"]).read_bytes() == (ROOT / row["file"]).read_bytes():
        return f"{copy / row['file']} does not hold the mutant", 0.0

    top = pathlib.Path(row["file"]).stem
    config = copy / "equivalence.eqy"
    config.write_text(EQUIVALENCE_CONFIG.format(
        gold=EQUIVALENCE_READ.format(files=" ".join(str(ROOT / f) for f in files), top=top),
        gate=EQUIVALENCE_READ.format(files=" ".join(str(copy / f) for f in files), top=top),
        depth=EQUIVALENCE_DEPTH, sat_timeout=EQUIVALENCE_SAT_TIMEOUT,
        sby_timeout=EQUIVALENCE_SBY_TIMEOUT))
    workdir = copy / "equivalence"
    status, output, cpu = timed_run(["timeout", "-k", "30", str(EQUIVALENCE_WALL_LIMIT), "eqy",
                                     "-f", "-d", str(workdir), str(config)], copy)
    (copy / "equivalence.log").write_text(output)
    problem = eqy_verdict(workdir, status)
    if problem is None:
        return None, cpu
    return f"not proved equivalent ({problem}), see {copy / 'equivalence.log'}", cpu


def load_equivalent(table):
    """Rows listed as equivalent mutants: id and reason."""
    path = pathlib.Path(table).with_name("equivalent.txt")
    rows = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                rows[name] = reason.strip()
    return rows


def unit_build_failed(log_path):
    """Whether a test's own Verilator or C++ build failed, which is no kill."""
    if not log_path.exists():
        return False
    text = log_path.read_text(errors="replace")
    return "%Error: Exiting due to" in text or re.search(
        r"^make(\[\d+\])?: \*\*\* \[[^\]]*/(obj|obj_\w+|sim)/\w+\] Error", text, re.M) is not None


def timed_run(command, cwd, env=None):
    """Run a command to its end. Returns its exit code, its output and the CPU seconds of it and
    every process below it."""
    with tempfile.TemporaryFile() as out:
        proc = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, env=env)
        _, status, usage = os.wait4(proc.pid, 0)
        proc.returncode = os.waitstatus_to_exitcode(status)
        out.seek(0)
        text = out.read().decode(errors="replace")
    return proc.returncode, text, usage.ru_utime + usage.ru_stime


def run_one(row, build, env, equivalent=()):
    start = time.time()
    row, outcome, detail = run_test(row, build, env)
    if row["id"] in equivalent and outcome in ("survived", "not run"):
        test_cpu = float(re.search(r"CPU (\d+) s", row.get("cost", "CPU 0 s")).group(1))
        sys.stdout.write(f"mutant {row['id']}: {outcome}, proving it equivalent with eqy\n")
        sys.stdout.flush()
        problem, proof_cpu = prove_equivalent(pathlib.Path(build) / row["id"], row)
        row = dict(row, cost=f"{time.time() - start:.0f} s, CPU {test_cpu + proof_cpu:.0f} s")
        if problem is None:
            how = "its test did not run" if outcome == "not run" else "it survived its test"
            return row, "equivalent", f"{how}, proved equivalent by eqy"
        return row, outcome, f"{detail}; {problem}" if detail else problem
    return row, outcome, detail


def lint_top(path):
    """Top module for the lint of a mutated file: its own module, or the whole design for a
    package."""
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.M)
    return match.group(1) if match else "sfr_top"


def run_test(row, build, env):
    """Apply a row to its own copy and run its test. Returns the row, the outcome and its detail."""
    if row["test"].startswith("waived"):
        return row, "waived", row["test"][len("waived: "):]
    start = time.time()
    # one write per line, so that lines of mutants started together do not run into each other
    sys.stdout.write(f"mutant {row['id']}: started\n")
    sys.stdout.flush()
    copy = pathlib.Path(build) / row["id"]
    copy_repo(copy)
    problem = apply(copy, row)
    if problem:
        return row, "not run", problem

    # Refuse a mutant that does not compile, which is no kill. A top-level test builds the whole
    # design itself and reports a failed build, so only a unit test's mutant is linted here, as
    # its own module when the file holds one.
    lint_cpu = 0.0
    if not row["test"].startswith("top_"):
        for top in dict.fromkeys([lint_top(copy / row["file"]), "sfr_top"]):
            # a module that needs its parent's parameters is linted in the whole design instead
            status, _, cpu = timed_run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint",
                                        "-Wno-style", "-f", "rtl/sfr_top.f", "--top-module", top],
                                       copy)
            lint_cpu += cpu
            if status == 0:
                break
        if status != 0:
            return row, "not run", "does not build"

    # Run on make test's builds, whose unchanged objects ccache holds
    status, output, test_cpu = timed_run(
        [sys.executable, "dv/run_tests.py", "--build", "build", "--jobs", "1", "--coverage-build",
         "--only", row["test"]], copy, env)
    (copy / "mutant.log").write_text(output)
    cost = f"{time.time() - start:.0f} s, CPU {lint_cpu + test_cpu:.0f} s"
    row = dict(row, cost=cost)
    if status == 0:
        return row, "survived", cost
    if re.search(r"FAIL tb\w*_build", output) or "did not build" in output:
        return row, "not run", "testbench does not build"

    # A unit testbench builds inside its test, some with every warning fatal
    test_log = copy / "build" / "coverage" / "tb" / "logs" / f"{row['test']}.log"
    if unit_build_failed(test_log):
        return row, "not run", f"the testbench of {row['test']} does not build"
    if "stopped as hung" in output:
        return row, "not run", "wall-clock time-out"
    return row, "killed", cost


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--only", nargs="*", default=None, help="mutant ids")
    parser.add_argument("--tests", nargs="*", default=None, help="run only mutants of these tests")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=cores())
    parser.add_argument("--follow", action="store_true",
                        help="move every row to its line after a change of whitespace, such as "
                             "make format, against the version in --base, and run nothing")
    parser.add_argument("--base", default="HEAD", help="git revision the rows were last placed in")
    args = parser.parse_args()
    if args.follow:
        return follow(args.table, args.base)

    rows = [r for r in load(args.table)
            if (args.only is None or r["id"] in args.only)
            and (args.tests is None or r["test"] in args.tests)]
    # top-level mutants first, since their builds take longest
    rows.sort(key=lambda r: not r["test"].startswith("top_"))
    for row in rows:
        print(f"mutant {row['id']}: {row['file']}:{row['line']} '{row['old']}' -> '{row['new']}', "
              f"test {row['test']}", flush=True)
    known = {}
    known_path = pathlib.Path(args.table).with_name("known_survivors.txt")
    if known_path.exists():
        for line in known_path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    counts = {"killed": 0, "survived": 0, "not run": 0, "waived": 0, "known survivor": 0,
              "equivalent": 0}
    jobs = max(1, args.jobs)
    env = mutant_env(args.build, jobs)
    print(f"mutants: {jobs} at a time, {env['SFR_BUILD_JOBS']} build jobs each"
          f"{', ccache in ' + env['CCACHE_DIR'] if 'CCACHE_DIR' in env else ', no ccache'}", flush=True)
    start = time.time()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        equivalent = load_equivalent(args.table)
        futures = [pool.submit(run_one, r, args.build, env, equivalent) for r in rows]
        for future in as_completed(futures):
            row, outcome, detail = future.result()
            if outcome == "survived" and row["id"] in known:
                outcome, detail = "known survivor", known[row["id"]]
            counts[outcome] += 1
            if row.get("cost") and row["cost"] not in detail:
                detail = f"{detail}; {row['cost']}" if detail else row["cost"]
            print(f"mutant {row['id']}: {outcome}{' (' + detail + ')' if detail else ''}", flush=True)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {time.time() - start:.0f} s wall-clock, "
          f"{usage.ru_utime + usage.ru_stime:.0f} s CPU", flush=True)
    print(f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['known survivor']} known survivors, {counts['not run']} not run, "
          f"{counts['waived']} waived, {counts['equivalent']} proved equivalent")
    print(f"{counts['killed'] + counts['equivalent']} passed, "
          f"{counts['survived'] + counts['not run'] + counts['known survivor']} failed")

    # Check the waiver limit over the whole table, whichever rows ran
    waived = [r["id"] for r in load(args.table) if r["test"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows waived ({' '.join(waived)}), at most {MAX_WAIVED} may be")
        return 1
    return 0 if counts["survived"] == 0 and counts["not run"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
