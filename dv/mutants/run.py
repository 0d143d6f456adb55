#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its test."""

import argparse
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]


def load(table):
    rows = []
    lines = pathlib.Path(table).read_text().splitlines()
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
        return "line gone"
    code, sep, comment = text[number].partition("//")
    if row["old"] not in code:
        return "line gone"
    text[number] = code.replace(row["old"], row["new"], 1) + sep + comment
    path.write_text("".join(text))
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--only", nargs="*", default=None, help="mutant ids")
    parser.add_argument("--tests", nargs="*", default=None, help="run only mutants of these tests")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    args = parser.parse_args()

    rows = load(args.table)
    killed = survived = invalid = 0
    for row in rows:
        if args.only is not None and row["id"] not in args.only:
            continue
        if args.tests is not None and row["test"] not in args.tests:
            continue
        copy = pathlib.Path(args.build) / row["id"]
        copy_repo(copy)
        problem = apply(copy, row)
        if problem:
            print(f"mutant {row['id']}: {problem}")
            invalid += 1
            continue
        print(f"mutant {row['id']}: {row['file']}:{row['line']} '{row['old']}' -> '{row['new']}', "
              f"test {row['test']}", flush=True)
        result = subprocess.run([sys.executable, "dv/run_tests.py", "--build", "build",
                                 "--only", row["test"], "--mutant"],
                                cwd=copy, capture_output=True, text=True)
        log = copy / "mutant.log"
        log.write_text(result.stdout + result.stderr)
        if result.returncode == 0:
            print(f"mutant {row['id']}: SURVIVED")
            survived += 1
        elif "BUILD FAILED" in result.stdout:
            print(f"mutant {row['id']}: does not build")
            invalid += 1
        else:
            print(f"mutant {row['id']}: killed")
            killed += 1
    print(f"mutants: {killed} killed, {survived} survived, {invalid} not run")
    print(f"{killed} passed, {survived + invalid} failed")
    return 0 if survived == 0 and invalid == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
