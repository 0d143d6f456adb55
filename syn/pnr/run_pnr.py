#!/usr/bin/env python3
"""Place and route of every block of the reduced build, or of one block, with the OpenROAD flow."""

import argparse
import concurrent.futures
import os
import queue
import shutil
import subprocess
import sys
import time
from pathlib import Path

PNR_DIR = Path(__file__).resolve().parent
REPO_DIR = PNR_DIR.parents[1]
sys.path.insert(0, str(PNR_DIR))

import blocks  # noqa: E402
import report  # noqa: E402

MAX_FLOWS = 2


def log(message):
    print(f"pnr: {message}", flush=True)


def flow_env():
    # Keep the outer make's flags and job server away from each flow
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env


def run_block(block, pnr_dir, cores):
    """Run one block through the flow in a fresh work folder and read its figures."""
    work = pnr_dir / block["name"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    log(f"{block['name']}: flow started on {cores} core{'s' * (cores != 1)}, "
        f"log in {work / 'flow.log'}")
    start = time.monotonic()
    command = ["make", "--no-print-directory", "-f", f"{os.environ['FLOW_HOME']}/Makefile",
               f"DESIGN_CONFIG={PNR_DIR / 'config.mk'}",
               *report.flow_variables(block["unit"], block["path"], block["cut"]),
               f"PNR_PARAMS={block['unit_params']}", f"WORK_HOME={work}", f"NUM_CORES={cores}"]
    with open(work / "flow.log", "w") as flow_log:
        status = subprocess.run(command, cwd=work, env=flow_env(), stdout=flow_log,
                                stderr=subprocess.STDOUT).returncode
    minutes = (time.monotonic() - start) / 60
    if status != 0:
        log(f"{block['name']}: the flow stopped after {minutes:.0f} min, see {work / 'flow.log'}")
        return {"error": f"the flow stopped (exit code {status})"}
    log(f"{block['name']}: flow done in {minutes:.0f} min, reporting")
    try:
        return report.figures(work, block["unit"], block["path"], block["cut"])
    except (OSError, KeyError, ValueError, RuntimeError) as error:
        return {"error": f"no report, {error}"}


def summary(result):
    """The figures of a result in one line, and whether it passes."""
    if "error" in result:
        return f"FAIL, {result['error']}", False
    corners = ", ".join(f"{corner} setup {slack['setup']:+.1f} hold {slack['hold']:+.1f} ps"
                        for corner, slack in sorted(result["corners"].items(), reverse=True))
    reasons = report.failures(result)
    verdict = f"FAIL, {', '.join(reasons)}" if reasons else "pass"
    return (f"{result['cells']:,} cells, utilization {100 * result['utilization']:.1f}%, "
            f"{corners}, unrouted {result['unrouted']}, DRC {result['drc']}, {verdict}"), not reasons


def block_list(args):
    """The one block named on the command line, or every block of a fresh hierarchical synthesis."""
    if args.unit:
        cut = tuple(args.cut.split())
        log(f"parameters of {args.unit} in the reduced build")
        params = blocks.unit_parameters(blocks.elaborate(), args.unit)
        return [{"unit": args.unit, "path": args.block, "cut": cut, "over": False, "same": "",
                 "cells": 0, "label": args.block or args.unit, "unit_params": params,
                 "name": report.design_name(args.unit, args.block, cut)}]

    # The hierarchical synthesis reads the committed RTL and the flow the work tree
    changed = subprocess.run(["git", "status", "--porcelain", "--", "rtl"], cwd=REPO_DIR,
                             check=True, capture_output=True, text=True).stdout
    if changed:
        raise RuntimeError("rtl/ has changes that are not committed")
    log("hierarchical synthesis of every unit of the reduced build")
    synth_dir = args.build / "synth"
    status = subprocess.run([sys.executable, str(REPO_DIR / "syn" / "run_synth.py"),
                             "--build", str(synth_dir), "--config", blocks.CONFIG, "--hierarchy",
                             "--units", *[name for _, name in blocks.UNITS],
                             "--jobs", str(args.jobs)], cwd=REPO_DIR).returncode
    if status != 0:
        raise RuntimeError("the hierarchical synthesis failed")
    commit, table = blocks.partition(synth_dir, blocks.LIMIT)
    log(f"{len(table)} blocks of commit {commit[:7]}, limit {blocks.LIMIT:,} cells")
    for block in table:
        cut = f", cut {' '.join(block['cut'])}" if block["cut"] else ""
        note = ", over the limit" if block["over"] else \
            f", same as {block['same']}" if block["same"] else ""
        log(f"  {block['name']}: {block['cells']:,} cells{cut}{note}")
    return table


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="build folder, work folders go to pnr/")
    parser.add_argument("--jobs", type=int, default=2, help="cores shared by the flows")
    parser.add_argument("--unit", help="lay out this unit or a block of it alone")
    parser.add_argument("--block", default="", help="instance path of the block inside the unit")
    parser.add_argument("--cut", default="",
                        help="instances cut out of the block, by paths relative to it")
    args = parser.parse_args()
    args.build = Path(args.build).resolve()
    pnr_dir = args.build / "pnr"
    if "FLOW_HOME" not in os.environ:
        log("FAIL, FLOW_HOME is not set")
        return 1
    if (args.block or args.cut) and not args.unit:
        log("FAIL, BLOCK and CUT need UNIT")
        return 1
    try:
        table = block_list(args)
    except (OSError, RuntimeError, KeyError, StopIteration, subprocess.CalledProcessError) as exc:
        log(f"FAIL, {exc}")
        return 1

    # Check the register file macro model once before any flow
    log("register file macro model against the RAM array")
    status = subprocess.run([sys.executable, str(PNR_DIR / "check_ram.py"),
                             "--build", str(pnr_dir / "check_ram")], cwd=REPO_DIR).returncode
    if status != 0:
        log("FAIL, the macro model check failed")
        return 1

    # Route each distinct block, largest first, two at a time with the cores split
    routes = sorted((block for block in table if not block["same"] and not block["over"]),
                    key=lambda block: -block["cells"])
    flows = max(1, min(MAX_FLOWS, args.jobs, len(routes)))
    slots = queue.Queue()
    for index in reversed(range(flows)):
        slots.put(max(1, (args.jobs + index) // flows))

    def route(block):
        cores = slots.get()
        try:
            return run_block(block, pnr_dir, cores)
        finally:
            slots.put(cores)

    # Key the results by design name, because labels repeat across units
    with concurrent.futures.ThreadPoolExecutor(max_workers=flows) as pool:
        results = dict(zip([block["name"] for block in routes], pool.map(route, routes)))
    names = {(block["unit"], block["label"]): block["name"] for block in table}
    for block in table:
        if block["over"]:
            results[block["name"]] = {"error": f"{block['cells']:,} cells, over the limit, not routed"}

    # One line per block, and the verdict
    lines = []
    failed = 0
    for block in table:
        source = names[(block["unit"], block["same"])] if block["same"] else block["name"]
        text, passed = summary(results[block["name"] if block["over"] else source])
        if block["same"]:
            text = f"same as {source}, {text}"
        lines.append(f"{block['name']}: {text}")
        failed += not passed
    pnr_dir.mkdir(parents=True, exist_ok=True)
    (pnr_dir / "summary.txt").write_text("".join(line + "\n" for line in lines))
    for line in lines:
        log(line)
    if failed:
        log(f"FAIL, {failed} of {len(table)} block{'s' * (len(table) != 1)}")
        return 1
    log(f"passed, {len(table)} block{'s' * (len(table) != 1)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
