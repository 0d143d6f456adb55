#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its test."""

import argparse
import pathlib
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = pathlib.Path(__file__).resolve().parents[2]


def load(table):
    rows = []
    lines = [x for x in pathlib.Path(table).read_text().splitlines() if not x.startswith("#")]
    keys = lines[0].split("\t")
    for line in lines[1:]:
        if line.strip():
            rows.append(dict(zip(keys, line.split("\t"))))
    return rows


def copy_repo(dest):
    if dest.exists():
        shutil.rmtree(dest)
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True,
                           check=True).stdout.split()
    for name in files:
        target = dest / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)


def apply(copy, row):
    path = copy / row["file"]
    text = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(text) or row["line_text"] not in text[number]:
        # The line may have moved with edits above it; it is gone only if not found once
        matches = [i for i, line in enumerate(text) if line.strip() == row["line_text"]]
        if len(matches) != 1:
            return "line gone"
        number = matches[0]
    code, sep, comment = text[number].partition("//")
    if row["old"] not in code:
        return "line gone"
    text[number] = code.replace(row["old"], row["new"], 1) + sep + comment
    path.write_text("".join(text))
    return None


def run_one(row, build):
    if row["test"].startswith("waived"):
        return row, "waived", row["test"][len("waived: "):]
    copy = pathlib.Path(build) / row["id"]
    copy_repo(copy)
    problem = apply(copy, row)
    if problem:
        return row, "not run", problem
    # A mutant that does not compile is not a kill
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "-f", "rtl/sfr_top.f", "--top-module", "sfr_top"],
                          cwd=copy, capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "not run", "does not build"
    result = subprocess.run([sys.executable, "dv/run_tests.py", "--build", "build", "--jobs", "1",
                             "--only", row["test"]],
                            cwd=copy, capture_output=True, text=True)
    (copy / "mutant.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0:
        return row, "survived", ""
    if "FAIL tb_build" in result.stdout:
        return row, "not run", "testbench does not build"
    if "timed out after" in result.stdout:
        return row, "not run", "wall-clock time-out"
    return row, "killed", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--only", nargs="*", default=None, help="mutant ids")
    parser.add_argument("--tests", nargs="*", default=None, help="run only mutants of these tests")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    rows = [r for r in load(args.table)
            if (args.only is None or r["id"] in args.only)
            and (args.tests is None or r["test"] in args.tests)]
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
    counts = {"killed": 0, "survived": 0, "not run": 0, "waived": 0, "known survivor": 0}
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, outcome, detail in pool.map(lambda r: run_one(r, args.build), rows):
            if outcome == "survived" and row["id"] in known:
                outcome, detail = "known survivor", known[row["id"]]
            counts[outcome] += 1
            print(f"mutant {row['id']}: {outcome}{' (' + detail + ')' if detail else ''}", flush=True)
    print(f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['known survivor']} known survivors, {counts['not run']} not run, "
          f"{counts['waived']} waived")
    print(f"{counts['killed']} passed, "
          f"{counts['survived'] + counts['not run'] + counts['known survivor']} failed")
    return 0 if counts["survived"] == 0 and counts["not run"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
