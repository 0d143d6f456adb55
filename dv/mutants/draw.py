#!/usr/bin/env python3
"""Draw the RTL lines for the mutant table and pick each line's fault."""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
]

CONTROL_HINT = re.compile(r"(==|!=|&&|\|\||>=|\bif\b|1'b[01])")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|typedef|logic|input|output|function|endfunction|assign\s+unused)")

# Unit directory to the test that exercises it
UNIT_TEST = {
    "fft": "unit_fft",
    "range": "unit_fft",
    "sched": "unit_sched",
    "fabric": "unit_fabric",
    "angle": "unit_angle",
    "ingest": "unit_ingest",
    "detect": "unit_detect",
    "output": "unit_output",
}
DEFAULT_TEST = "top_smallest_sizes"


def candidates():
    lines = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        rel = path.relative_to(ROOT).as_posix()
        text = path.read_text().splitlines()
        if any("generated" in t.lower() for t in text[:3]):
            continue
        for number, line in enumerate(text, start=1):
            if SKIP.match(line) or not line.strip() or "rst_n" in line:
                continue
            code = line.split("//")[0]
            if any(old in code for old, _ in OPERATORS):
                lines.append((rel, number, code.rstrip()))
    return lines


def shuffle(items, count, seed):
    data = "\n".join(f"{i}" for i in range(len(items))) + "\n"
    source = f"/tmp/sfr_mutant_seed_{seed}"
    pathlib.Path(source).write_bytes((str(seed) * 4096).encode())
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input=data, capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def mutate(code):
    for old, new in OPERATORS:
        if old in code:
            return old, new
    return None


def row(index, kind, rel, number, code):
    old, new = mutate(code)
    unit = rel.split("/")[1] if rel.count("/") >= 2 else "top"
    return (f"M{index:02d}\t{kind}\t{rel}\t{number}\t{old}\t{new}\t"
            f"{UNIT_TEST.get(unit, DEFAULT_TEST)}\t{code.strip()}")


def add_rows(args, pool):
    """Append newly drawn rows to the table, away from the lines it already holds."""
    path = pathlib.Path(args.out)
    lines = path.read_text().splitlines()
    rows = [line.split("\t") for line in lines if line.startswith("M")]
    taken = {(r[2], r[7]) for r in rows}
    pool = [c for c in pool if (c[0], c[2].strip()) not in taken]
    control = [c for c in pool if CONTROL_HINT.search(c[2])]
    datapath = [c for c in pool if not CONTROL_HINT.search(c[2])]
    drawn = [("control", c) for c in shuffle(control, args.control, args.seed)] + \
        [("datapath", c) for c in shuffle(datapath, args.datapath, args.seed + 1)]
    start = max(int(r[0][1:]) for r in rows) + 1
    added = [row(start + i, kind, *c) for i, (kind, c) in enumerate(drawn)]
    path.write_text("\n".join(lines + added) + "\n")
    print(f"draw: added {len(added)} rows to {path} from seed {args.seed}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--out", default=str(ROOT / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--add", action="store_true",
                        help="append --control and --datapath new rows to the table")
    parser.add_argument("--control", type=int, default=0)
    parser.add_argument("--datapath", type=int, default=0)
    args = parser.parse_args()

    pool = candidates()
    if args.add:
        return add_rows(args, pool)
    control = [c for c in pool if CONTROL_HINT.search(c[2])]
    datapath = [c for c in pool if not CONTROL_HINT.search(c[2])]
    print(f"draw: {len(control)} control and {len(datapath)} datapath candidate lines")
    drawn = shuffle(control, args.count // 2, args.seed) + \
        shuffle(datapath, args.count - args.count // 2, args.seed + 1)

    rows = []
    for index, (rel, number, code) in enumerate(drawn, start=1):
        kind = "control" if index <= args.count // 2 else "datapath"
        rows.append(row(index, kind, rel, number, code))
    header = "id\tkind\tfile\tline\told\tnew\ttest\tline_text"
    note = ("# Deliberate test bugs: each row is a one-line fault that dv/mutants/run.py applies to a copy of\n"
            "# the repository, never to the product, and the test that must catch it. Drawn once by draw.py.\n")
    pathlib.Path(args.out).write_text(note + header + "\n" + "\n".join(rows) + "\n")
    print(f"draw: wrote {len(rows)} rows to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
