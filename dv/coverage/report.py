#!/usr/bin/env python3
"""Line, branch and cover-point report of the RTL from the test suite's coverage data."""

import argparse
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
KNOWN_FAILURES = ROOT / "dv" / "tests" / "known_failures.txt"
TEST_PLAN = ROOT / "doc" / "test_plan.rst"
THRESHOLD = 90.0

sys.path.insert(0, str(ROOT / "dv"))
from run_tests import source_hash  # noqa: E402


def log(text):
    print(f"coverage: {text}", flush=True)


def read_points(path):
    """Every point of a merged coverage file as (fields, count)."""
    points = []
    for line in path.read_text().splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if match is None:
            if line.startswith("C "):
                raise ValueError(f"unparsed line in {path}: {line[:120]}")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        points.append((fields, int(match.group(2))))
    return points


def load_exclusions():
    """Excluded points as (file, first line, last line, kind, reason)."""
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split(None, 3)
        if len(parts) < 4 or parts[2] not in ("line", "branch", "all"):
            raise ValueError(f"{EXCLUSIONS.name} line {number}: expected file, lines, kind, reason")
        first, _, last = parts[1].partition("-")
        rules.append((parts[0], int(first), int(last or first), parts[2], parts[3]))
    return rules


def plan_cover_points():
    """Cover points named in the test plan's coverage table."""
    text = TEST_PLAN.read_text()
    match = re.search(r"\nCoverage\n-+\n(.*?)(\n\S[^\n]*\n-+\n|\Z)", text, re.S)
    if match is None:
        raise ValueError("the test plan has no Coverage section")
    return re.findall(r"^   \* - ``(c_\w+)``", match.group(1), re.M)


def kind_of(fields):
    kind = fields.get("t", "")
    return kind if kind else fields.get("page", "").partition("/")[0].removeprefix("v_")


def relative(source):
    prefix = str(ROOT) + "/"
    return source[len(prefix):] if source.startswith(prefix) else source


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=None)
    parser.add_argument("--no-run", action="store_true",
                        help="report from the data there is, whichever run left it")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    data = build / "coverage" / "data"
    out = build / "coverage"

    # take the data of the last full CI run on these sources, or run the suite for it
    tag_path = data / "run.json"
    tag = json.loads(tag_path.read_text()) if tag_path.exists() else None
    if args.no_run:
        if tag is None:
            log("FAIL, no coverage data")
            return 1
        log("reporting from the data there is, not checked against the sources")
    elif tag is None or tag["sources"] != source_hash() or tag["only"] or tag["regress"]:
        log("no data of a full run on these sources, running the test suite with coverage")
        command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--build", str(build),
                   "--coverage"] + (["--jobs", str(args.jobs)] if args.jobs else [])
        subprocess.run(command, cwd=ROOT)
        tag = json.loads(tag_path.read_text()) if tag_path.exists() else None
        if tag is None:
            log("FAIL, the test suite left no coverage data")
            return 1
    files = sorted(data.glob("*.dat"))
    log(f"{len(files)} data files of {len(tag['tests'])} tests")
    for name in tag.get("uninstrumented", []):
        log(f"{name} ran on the build without coverage and adds no data")
    if tag.get("uninstrumented_baselines"):
        log(f"the baselines of {len(tag['uninstrumented_baselines'])} tests ran on the build "
            "without coverage")
    # a listed failure may stop before its data is written; every other test must leave data
    listed = listed_failures()
    tests_without_data = []
    for name in tag["tests"]:
        if name.startswith("model_") or any(f.name.startswith(name.removesuffix("_known") + "_")
                                            or f.stem == name for f in files):
            continue
        if name in listed:
            log(f"no data from {name}, a listed known failure")
        else:
            log(f"no data from {name}")
            tests_without_data.append(name)

    # merge with verilator_coverage
    merged = out / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        log(f"FAIL, verilator_coverage could not merge the data: {result.stderr.strip()[:400]}")
        return 1
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)],
                   capture_output=True, text=True)

    # fold instances together: a point is hit when any instance of it is hit
    points = defaultdict(int)
    users = defaultdict(int)
    for fields, count in read_points(merged):
        kind = kind_of(fields)
        source = relative(fields.get("f", ""))
        if kind == "user":
            name = fields.get("o", "")
            users[(source, name)] = max(users[(source, name)], count)
        elif kind in ("line", "branch") and source.startswith("rtl/"):
            key = (source, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""), kind)
            points[key] = max(points[key], count)

    # drop the excluded points
    rules = load_exclusions()
    used = set()
    kept = {}
    for key, count in points.items():
        source, line, _, _, kind = key
        rule = next((r for r in rules if r[0] == source and r[1] <= line <= r[2]
                     and r[3] in (kind, "all")), None)
        if rule is None:
            kept[key] = count
        else:
            used.add(rule)
    for rule in rules:
        if rule not in used:
            log(f"exclusion {rule[0]} {rule[1]}-{rule[2]} {rule[3]} matches no point")

    # totals per file and for the whole RTL
    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (source, _, _, _, kind), count in kept.items():
        per_file[source][kind][1] += 1
        per_file[source][kind][0] += count > 0
    rtl_files = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").rglob("*.sv"))
    lines = [f"{'file':58} {'lines':>16} {'branches':>16}"]
    totals = {"line": [0, 0], "branch": [0, 0]}

    def share(hit, total):
        return f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "none"

    for source in rtl_files:
        figures = per_file.get(source)
        if figures is None:
            lines.append(f"{source:58} {'no data' if has_points(ROOT / source) else 'no points':>16}")
            continue
        for kind in totals:
            totals[kind][0] += figures[kind][0]
            totals[kind][1] += figures[kind][1]
        lines.append(f"{source:58} {share(*figures['line']):>16} {share(*figures['branch']):>16}")
    lines.append(f"{'whole RTL':58} {share(*totals['line']):>16} {share(*totals['branch']):>16}")
    (out / "report.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        print(line)
    failures = []
    # a package, or a module of instances and assignments alone, has no line or branch
    missing = [s for s in rtl_files if s not in per_file and has_points(ROOT / s)]
    if missing:
        failures.append(f"{len(missing)} RTL files have no data")
    for kind, name in (("line", "lines"), ("branch", "branches")):
        hit, total = totals[kind]
        figure = 100.0 * hit / total if total else 0.0
        log(f"{name} {figure:.1f}% of {total} (threshold {THRESHOLD:.0f}%)")
        if figure < THRESHOLD:
            failures.append(f"{name} at {figure:.1f}%, below {THRESHOLD:.0f}%")

    # every cover point of the test plan is hit
    planned = plan_cover_points()
    by_name = defaultdict(int)
    for (source, name), count in users.items():
        by_name[name.split(".")[-1]] = max(by_name[name.split(".")[-1]], count)
    for name in planned:
        if name not in by_name:
            failures.append(f"cover point {name} is not in the data")
        elif by_name[name] == 0:
            failures.append(f"cover point {name} is not hit")
        else:
            log(f"cover point {name} hit {by_name[name]} times")
    for name in sorted(set(by_name) - set(planned)):
        if by_name[name] == 0:
            log(f"note: cover point {name}, not in the test plan, is not hit")
    if tests_without_data:
        failures.append(f"{len(tests_without_data)} tests left no data")

    for failure in failures:
        log(f"FAIL, {failure}")
    if not failures:
        log("passed")
        return 0
    log(f"{len(failures)} failures, report in {out / 'report.txt'}")

    # A listed miss of the figures does not fail CI, but missing data always does
    known = known_miss()
    if known and not missing and not tests_without_data:
        log(f"FAIL (known), listed in {KNOWN_FAILURES.relative_to(ROOT)}: {known}")
        return 0
    return 1


def has_points(path):
    """Whether a source file holds procedural code, which line and branch coverage count."""
    if path.name.endswith("_pkg.sv"):
        return False
    return re.search(r"\b(always\w*|initial|function|task)\b", path.read_text()) is not None


def listed_failures():
    """Names in the known-failures list."""
    names = set()
    for line in KNOWN_FAILURES.read_text().splitlines():
        name = line.strip().partition(" ")[0]
        if name and not name.startswith("#"):
            names.add(name)
    return names


def known_miss():
    """Reason given for a coverage miss in the known-failures list, or None."""
    for line in KNOWN_FAILURES.read_text().splitlines():
        name, _, reason = line.strip().partition(" ")
        if name == "make_coverage":
            return reason.strip()
    return None


if __name__ == "__main__":
    sys.exit(main())
