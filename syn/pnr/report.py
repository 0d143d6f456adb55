#!/usr/bin/env python3
"""Figures of one unit's or block's place and route: cells, utilization, slack per corner, unrouted nets, DRC."""

import argparse
import json
import os
import re
import subprocess
import sys
from pathlib import Path

PNR_DIR = Path(__file__).resolve().parent
REPO_DIR = PNR_DIR.parents[1]
STAGE_FILES = {"finish": ("6_final.odb", "6_final.sdc"), "grt": ("5_1_grt.odb", "4_cts.sdc")}


def log(message):
    print(f"pnr: {message}", flush=True)


def metric(path, key):
    data = json.loads(path.read_text())
    if key not in data:
        raise KeyError(f"{path.name} has no {key}")
    return data[key]


def design_name(unit, block="", cut=()):
    """The flow's name of a unit or a block, as config.mk derives it from the instance path."""
    name = unit
    if block:
        name += f"_{block.replace('[', '').replace(']', '').replace('.', '_')}"
    return f"{name}_rest" if cut else name


def flow_variables(unit, block="", cut=()):
    """The make variables that select a block in config.mk."""
    return [f"UNIT={unit}", f"BLOCK={block or ''}", f"CUT={' '.join(cut)}"]


def corner_report(work, unit, block, cut, stage):
    """Run the corner script in the flow's environment and parse every line it prints."""
    odb, sdc = STAGE_FILES[stage]
    command = ["make", "-f", f"{os.environ['FLOW_HOME']}/Makefile",
               f"DESIGN_CONFIG={PNR_DIR / 'config.mk'}", *flow_variables(unit, block, cut),
               f"WORK_HOME={work}",
               "run", f"RUN_SCRIPT={PNR_DIR / 'corners.tcl'}", f"SFR_PNR_ODB={odb}",
               f"SFR_PNR_SDC={sdc}"]
    result = subprocess.run(command, cwd=work, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"the corner script failed: {result.stdout[-400:]}{result.stderr[-400:]}")
    lines = result.stdout.splitlines()
    if lines.count("sfr_pnr begin") != 1 or lines.count("sfr_pnr end") != 1:
        raise ValueError("the corner script printed no complete report")
    corners = {}
    unrouted = None
    corner = None
    kind = 0
    for line in lines[lines.index("sfr_pnr begin") + 1:lines.index("sfr_pnr end")]:
        text = line.strip()
        if line.startswith("sfr_pnr corner "):
            corner, kind = line.split()[2], -1
            corners[corner] = {"setup": None, "hold": None}
        elif line.startswith("sfr_pnr unrouted "):
            unrouted = int(line.split()[2])
        elif corner and re.match(r"^Group\s+Slack$", text):
            kind += 1
            if kind > 1:
                raise ValueError(f"corner {corner} has more than a setup and a hold report")
        elif corner and kind >= 0 and re.match(r"^\S.*\s+-?\d+(\.\d+)?$", text):
            name = ("setup", "hold")[kind]
            value = float(text.split()[-1])
            old = corners[corner][name]
            corners[corner][name] = value if old is None else min(old, value)
        elif text and not re.match(r"^-+$", text):
            raise ValueError(f"unparsed line in the corner report: {line!r}")
    for name, figures in corners.items():
        if None in figures.values():
            raise ValueError(f"corner {name} has no setup or hold slack in the report")
    if sorted(corners) != ["BC", "WC"] or unrouted is None:
        raise ValueError(f"the corner script printed corners {sorted(corners)} and "
                         f"{'no' if unrouted is None else 'an'} unrouted count, not WC, BC and a count")
    return corners, unrouted


def figures(work, unit, block="", cut=(), stage="finish"):
    """Cells, utilization, slack of each corner, unrouted nets and DRC of one block's run."""
    work = Path(work).resolve()
    logs = work / "logs" / "asap7" / design_name(unit, block, cut) / "base"
    if stage == "finish":
        cells = metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
        utilization = metric(logs / "6_report.json", "finish__design__instance__utilization")
        drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    else:
        cells = metric(logs / "5_1_grt.json", "globalroute__design__instance__count__stdcell")
        utilization = metric(logs / "5_1_grt.json", "globalroute__design__instance__utilization")
        drc = None
    corners, unrouted = corner_report(work, unit, block, cut, stage)
    return {"cells": cells, "utilization": utilization, "corners": corners,
            "unrouted": unrouted, "drc": drc}


def failures(result):
    """The reasons a block misses the pass condition, empty when it passes."""
    reasons = [f"{corner} {kind} {value:+.1f} ps"
               for corner, slack in sorted(result["corners"].items())
               for kind, value in slack.items() if value < 0]
    if result["unrouted"] != 0:
        reasons.append(f"{result['unrouted']} unrouted nets")
    if result["drc"] is None:
        reasons.append("not routed")
    elif result["drc"] != 0:
        reasons.append(f"{result['drc']} DRC violations")
    return reasons


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="the flow's WORK_HOME of the unit")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--block", default="", help="instance path of a child routed alone")
    parser.add_argument("--cut", default="", help="instances cut out of the block, relative to it")
    parser.add_argument("--stage", choices=sorted(STAGE_FILES), default="finish",
                        help="report after the whole flow, or after global route")
    args = parser.parse_args()
    cut = args.cut.split()
    name = design_name(args.unit, args.block, cut)
    try:
        result = figures(args.work, args.unit, args.block, cut, args.stage)
    except (OSError, KeyError, ValueError, RuntimeError) as error:
        log(f"FAIL, {error}")
        return 1

    log(f"{name} after {args.stage}: {result['cells']} cells, "
        f"utilization {100 * result['utilization']:.1f}%")
    for corner, slack in result["corners"].items():
        log(f"  corner {corner}: setup slack {slack['setup']:+.1f} ps, hold slack {slack['hold']:+.1f} ps")
    drc = result["drc"]
    log(f"  unrouted nets {result['unrouted']}, router DRC violations "
        f"{'not routed' if drc is None else drc}")
    reasons = failures(result)
    log(f"FAIL, {', '.join(reasons)}" if reasons else "passed")
    return 1 if reasons else 0


if __name__ == "__main__":
    sys.exit(main())
