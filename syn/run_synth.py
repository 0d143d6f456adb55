#!/usr/bin/env python3
"""Synthesis and static timing of every unit and the top on ASAP7."""

import argparse
import concurrent.futures
import gzip
import io
import os
import re
import shutil
import subprocess
import sys
import tarfile
import time
from pathlib import Path

SYN_DIR = Path(__file__).resolve().parent
REPO_DIR = SYN_DIR.parent

CORE_PERIOD_PS = 2350

# Slow-corner RVT libraries named by the platform's config.mk
LIBRARY_NAMES = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
]
DFF_LIBRARY = "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"

# Top parameters of the shipped builds
BUILDS = {
    "full": "",
    "reduced": "NUM_HEADS=2 RANGE_FFT_SIZE=256",
}

# Unit instances of the top, largest first so the long runs start early
UNITS = [
    ("u_range", "sfr_range"),
    ("u_doppler", "sfr_doppler"),
    ("u_angle", "sfr_angle"),
    ("u_detect", "sfr_detect"),
    ("u_ingest", "sfr_ingest"),
    ("u_cube_writer", "sfr_cube_writer"),
    ("u_ctrl", "sfr_ctrl"),
    ("u_sched", "sfr_sched"),
    ("u_fabric", "sfr_fabric"),
    ("u_output", "sfr_output"),
]
TOP = "sfr_top"


def log(message):
    print(f"synth: {message}", flush=True)


def run(command, cwd, env, log_path, timeout):
    # Run under GNU time to record the peak memory
    timed = ["/usr/bin/time", "-v", "-o", str(log_path.with_suffix(".time"))] + command
    with open(log_path, "w") as log_file:
        try:
            result = subprocess.run(timed, cwd=cwd, env=env, stdout=log_file,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return f"timed out after {timeout} s"
    if result.returncode != 0:
        return f"exit code {result.returncode}, see {log_path}"
    return None


def peak_memory_gb(log_path):
    match = re.search(r"Maximum resident set size \(kbytes\): (\d+)",
                      log_path.with_suffix(".time").read_text())
    return int(match.group(1)) / 1e6 if match else None


def prepare_sources(build_dir):
    commit = subprocess.run(["git", "rev-parse", "HEAD"], cwd=REPO_DIR, check=True,
                            capture_output=True, text=True).stdout.strip()
    source_dir = build_dir / "src"
    if source_dir.exists():
        shutil.rmtree(source_dir)
    source_dir.mkdir(parents=True)

    # Take the committed RTL so edits in the work tree do not leak in
    archive = subprocess.run(["git", "archive", "HEAD", "rtl"], cwd=REPO_DIR,
                             check=True, capture_output=True).stdout
    with tarfile.open(fileobj=io.BytesIO(archive)) as tar:
        tar.extractall(source_dir)
    return commit, source_dir


def prepare_libraries(build_dir):
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        raise RuntimeError("FLOW_HOME is not set")
    platform_dir = Path(flow_home) / "platforms" / "asap7" / "lib" / "NLDM"
    library_dir = build_dir / "lib"
    library_dir.mkdir(parents=True, exist_ok=True)

    # Unpack a run-time copy, because the mapper reads plain Liberty only
    paths = []
    for name in LIBRARY_NAMES:
        source = platform_dir / name
        if not source.exists():
            raise RuntimeError(f"missing library {source}")
        target = library_dir / name.removesuffix(".gz")
        if not target.exists():
            opener = gzip.open if name.endswith(".gz") else open
            with opener(source, "rb") as reader, open(target, "wb") as writer:
                shutil.copyfileobj(reader, writer)
        paths.append(target)
    return paths


def unit_env(unit, unit_dir, source_dir, params, libraries, netlists, hierarchical=False):
    env = dict(os.environ)
    env.update({
        "SFR_SYN_HIERARCHY": "1" if hierarchical else "0",
        "TMPDIR": "/tmp",
        "SFR_SYN_UNIT": unit,
        "SFR_SYN_UNITS": " ".join(f"{instance} {name}" for instance, name in UNITS),
        "SFR_SYN_PARAMS": params,
        "SFR_SYN_FILELIST": str(source_dir / "rtl" / "sfr_top.f"),
        "SFR_SYN_OUT": str(unit_dir),
        "SFR_SYN_DIR": str(SYN_DIR),
        "SFR_SYN_PERIOD_PS": str(CORE_PERIOD_PS),
        "SFR_SYN_LIBS": " ".join(str(path) for path in libraries),
        "SFR_SYN_DFF_LIB": str(libraries[LIBRARY_NAMES.index(DFF_LIBRARY)]),
        "SFR_SYN_SDC": str(SYN_DIR / "constraints.sdc"),
        "SFR_SYN_NETLISTS": " ".join(str(path) for path in netlists),
    })
    return env


def parse_results(unit_dir):
    stat = (unit_dir / "stat.txt").read_text()
    cells = None
    for match in re.finditer(r"^\s*(\d+)\s+\S+\s+cells\s*$", stat, re.M):
        cells = int(match.group(1))
    area = re.search(r"Chip area for module .*: ([\d.]+)", stat)
    if cells is None or area is None:
        raise RuntimeError("no cell count or area in stat.txt")
    return cells, float(area.group(1))


def parse_timing(unit_dir):
    timing = dict(line.split() for line in (unit_dir / "timing.txt").read_text().splitlines())
    lines = (unit_dir / "worst_paths.txt").read_text().splitlines()
    path = lines[0].split(None, 1)[1] if lines else "-"
    return (float(timing["worst_slack_ps"]), float(timing["total_negative_slack_ps"]),
            float(timing["worst_hold_slack_ps"]), int(timing["instances"]), path)


def parse_hierarchy(unit, unit_dir):
    """Cells of every module instance of a unit kept whole, with the cells below it."""
    own = {}
    module = None
    for line in (unit_dir / "hierarchy.txt").read_text().splitlines():
        header = re.match(r"^=== (.+) ===$", line.strip())
        if header:
            module = header.group(1)
            own.setdefault(module, 0)
            continue
        count = re.match(r"^\s*(\d+)\s+cells$", line)
        if count and module and module != "design hierarchy":
            own[module] = int(count.group(1))
    own.pop("design hierarchy", None)
    if unit not in own:
        raise RuntimeError(f"no section of {unit} in hierarchy.txt")

    # Each child module is named after its instance path under the unit
    paths = {"": unit}
    for name in own:
        if name == unit:
            continue
        match = re.match(rf"^(\w+)\$(?:sfr_top\.\w+|{re.escape(unit)})\.(.+)$", name)
        if not match:
            raise RuntimeError(f"module {name} is not named after an instance path")
        paths[match.group(2)] = name
    rows = []
    for path, name in sorted(paths.items()):
        below = sum(own[other] for key, other in paths.items()
                    if not path or key == path or key.startswith(path + "."))
        rows.append((path or "-", name.split("$")[0], own[name], below))
    total = sum(own.values())
    if rows[0][3] != total:
        raise RuntimeError(f"the instance tree holds {rows[0][3]} of {total} cells")
    width = max(len(row[0]) for row in rows) + 2
    lines = [f"{'Instance':<{width}}{'Module':<28}{'Own cells':>10}{'Cells':>10}"]
    lines += [f"{path:<{width}}{module:<28}{own_cells:>10}{cells:>10}"
              for path, module, own_cells, cells in rows]
    (unit_dir / "children.txt").write_text("\n".join(lines) + "\n")
    return total


def time_netlists(unit, unit_dir, source_dir, libraries, macro_lists, netlists, timeout,
                  buffer=False):
    # Write the RAM macros' timing models and abstracts
    macros = unit_dir / "macros_all.txt"
    macros.write_text("".join(path.read_text() for path in macro_lists))
    ram_library = unit_dir / "rams.lib"
    error = run([sys.executable, str(SYN_DIR / "gen_ram_lib.py"), str(macros), str(ram_library),
                 "--lef", str(unit_dir / "rams.lef")],
                source_dir, dict(os.environ), unit_dir / "gen_ram_lib.log", 60)
    if error:
        return f"RAM models {error}"
    env = unit_env(unit, unit_dir, source_dir, "", list(libraries) + [ram_library], netlists)

    # Buffer the unit netlist as layout would before placement, then time
    if buffer:
        error = run(["openroad", "-no_init", "-no_splash", "-exit", str(SYN_DIR / "buffer.tcl")],
                    source_dir, env, unit_dir / "buffer.log", timeout)
        if error:
            return f"buffering {error}"
    error = run(["sta", "-no_init", "-no_splash", "-exit", str(SYN_DIR / "sta.tcl")],
                source_dir, env, unit_dir / "sta.log", timeout)
    if error:
        return f"timing {error}"
    unlinked = [line for line in (unit_dir / "sta.log").read_text().splitlines()
                if "Creating black box" in line or "not found" in line]
    if unlinked:
        return f"timing found {len(unlinked)} unlinked cells, see sta.log"
    return None


def run_unit(unit, build_dir, source_dir, params, libraries, timeout, sta_only,
             hierarchical=False):
    unit_dir = build_dir / unit
    result = {"unit": unit, "cells": None, "area": None, "worst": None, "total": None,
              "hold": None, "path": None, "memory": None, "error": None}

    # Synthesize, or reuse the netlist of an earlier run
    if not sta_only:
        if unit_dir.exists():
            shutil.rmtree(unit_dir)
        unit_dir.mkdir(parents=True)
        log(f"{unit}: synthesis started")
        start = time.monotonic()
        env = unit_env(unit, unit_dir, source_dir, params, libraries, [], hierarchical)
        error = run(["yosys", "-q", "-l", str(unit_dir / "yosys.log"), "-c",
                     str(SYN_DIR / "synth.tcl")], source_dir, env, unit_dir / "yosys.out", timeout)
        result["memory"] = peak_memory_gb(unit_dir / "yosys.out")
        if error:
            result["error"] = f"synthesis {error}"
            log(f"{unit}: {result['error']}")
            return result
        log(f"{unit}: synthesis done in {time.monotonic() - start:.0f} s, "
            f"peak {result['memory']:.1f} GB")
    elif not (unit_dir / "netlist.v").exists():
        result["error"] = "no netlist from an earlier run"
        return result
    if hierarchical:
        try:
            result["cells"] = parse_hierarchy(unit, unit_dir)
        except (OSError, RuntimeError) as exc:
            result["error"] = f"unreadable hierarchy: {exc}"
        log(f"{unit}: {result['error'] or 'cells of each instance in children.txt'}")
        return result
    try:
        result["cells"], result["area"] = parse_results(unit_dir)
    except (OSError, RuntimeError) as exc:
        result["error"] = f"unreadable results: {exc}"
        return result
    if unit == TOP:
        return result

    # Buffer and time the unit alone
    log(f"{unit}: buffering and timing started")
    error = time_netlists(unit, unit_dir, source_dir, libraries, [unit_dir / "macros.txt"],
                          [unit_dir / "netlist_buffered.v"], timeout, buffer=True)
    if error:
        result["error"] = error
        log(f"{unit}: {result['error']}")
        return result
    return finish_timing(result, unit_dir)


def group_failures(unit_dir):
    # Fold bit and flip-flop suffixes so each failing path shape is one line
    groups = {}
    for line in (unit_dir / "failing_paths.txt").read_text().splitlines():
        slack, path = line.split(None, 1)
        shape = re.sub(r"\$_\w+_(?=/)", "", re.sub(r"\[\d+\]", "[]", path))
        worst, count = groups.get(shape, (float(slack), 0))
        groups[shape] = (min(worst, float(slack)), count + 1)
    lines = [f"{worst:8.1f} {count:6d}  {shape}"
             for shape, (worst, count) in sorted(groups.items(), key=lambda item: item[1][0])]
    (unit_dir / "failing_groups.txt").write_text("".join(line + "\n" for line in lines))
    return len(groups)


def finish_timing(result, unit_dir):
    try:
        (result["worst"], result["total"], result["hold"], _,
         result["path"]) = parse_timing(unit_dir)
        group_failures(unit_dir)
    except (OSError, KeyError, ValueError, IndexError) as exc:
        result["error"] = f"unreadable timing: {exc}"
        log(f"{result['unit']}: {result['error']}")
        return result
    if result["worst"] > CORE_PERIOD_PS:
        result["error"] = "no constrained path was found"
        log(f"{result['unit']}: {result['error']}")
        return result
    log(f"{result['unit']}: {result['cells']} cells, worst slack {result['worst']:.0f} ps "
        f"({result['path']}), worst hold slack {result['hold']:.0f} ps")
    return result


def run_top(top_result, build_dir, source_dir, libraries, timeout):
    # Link the top's own netlist with every unit netlist and time it whole
    if top_result["error"]:
        return top_result
    names = [name for _, name in UNITS]
    failed = [name for name in names if not (build_dir / name / "netlist_buffered.v").exists()]
    if failed:
        top_result["error"] = f"no netlist for {', '.join(failed)}"
        return top_result
    top_dir = build_dir / TOP
    log(f"{TOP}: timing of the linked netlists started")
    start = time.monotonic()
    error = time_netlists(TOP, top_dir, source_dir, libraries,
                          [build_dir / name / "macros.txt" for name in names],
                          [build_dir / name / "netlist_buffered.v" for name in names]
                          + [top_dir / "netlist.v"], timeout)
    top_result["memory"] = max(filter(None, [top_result["memory"],
                                             peak_memory_gb(top_dir / "sta.log")]), default=None)
    if error:
        top_result["error"] = error
        log(f"{TOP}: {error}")
        return top_result
    log(f"{TOP}: timing done in {time.monotonic() - start:.0f} s, "
        f"peak {top_result['memory']:.1f} GB")
    for name in names:
        cells, area = parse_results(build_dir / name)
        top_result["cells"] += cells
        top_result["area"] += area
    return finish_timing(top_result, top_dir)


def timing_met(result):
    return result["worst"] >= 0 and result["hold"] >= 0


def table(results, commit, build):
    lines = [f"Synthesis on ASAP7 RVT slow corner, clk {CORE_PERIOD_PS} ps, "
             f"{build} build, commit {commit}",
             "",
             f"{'Unit':<18}{'Cells':>10}{'Area (um2)':>12}{'WNS (ps)':>10}{'TNS (ps)':>12}"
             f"{'WHS (ps)':>10}{'Mem (GB)':>10}  Result, worst path",
             "-" * 110]
    for result in results:
        memory = f"{result['memory']:.1f}" if result["memory"] else "-"
        if result["error"]:
            lines.append(f"{result['unit']:<18}{'-':>10}{'-':>12}{'-':>10}{'-':>12}{'-':>10}"
                         f"{memory:>10}  FAIL ({result['error']})")
            continue
        if result["worst"] is None:
            lines.append(f"{result['unit']:<18}{result['cells']:>10}{'-':>12}"
                         f"{'-':>10}{'-':>12}{'-':>10}{memory:>10}  hierarchy kept, not timed")
            continue
        verdict = "pass" if timing_met(result) else "FAIL"
        lines.append(f"{result['unit']:<18}{result['cells']:>10}{result['area']:>12.0f}"
                     f"{result['worst']:>10.0f}{result['total']:>12.0f}{result['hold']:>10.0f}"
                     f"{memory:>10}  {verdict}, {result['path']}")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/synth")
    parser.add_argument("--config", choices=sorted(BUILDS), default="full",
                        help="shipped build to measure")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=4 * 3600,
                        help="limit in seconds for each synthesis or timing step, set so that only a hang reaches it")
    parser.add_argument("--units", nargs="*",
                        help="run only these units, and the top only if it is named")
    parser.add_argument("--hierarchy", action="store_true",
                        help="keep each unit's modules and count the cells of every child, without timing")
    parser.add_argument("--sta-only", action="store_true",
                        help="time the netlists of the last run again")
    args = parser.parse_args()

    # Keep the hierarchical run apart from the netlists that the gate-level checks use
    folder = f"{args.config}_hierarchy" if args.hierarchy else args.config
    build_dir = (REPO_DIR / args.build / folder).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    try:
        if args.sta_only:
            commit = (build_dir / "commit.txt").read_text().strip()
            source_dir = build_dir / "src"
        else:
            commit, source_dir = prepare_sources(build_dir)
            (build_dir / "commit.txt").write_text(commit + "\n")
        libraries = prepare_libraries(build_dir)
    except (RuntimeError, OSError, subprocess.CalledProcessError) as exc:
        log(f"cannot start: {exc}")
        return 1
    params = BUILDS[args.config]
    log(f"measuring the {args.config} build ({params or 'default parameters'}) "
        f"at commit {commit}")

    # Synthesize the units and the top around them
    unknown = sorted(set(args.units or []) - {name for _, name in UNITS} - {TOP})
    if unknown:
        log(f"cannot start: no unit named {', '.join(unknown)}")
        return 1
    names = [name for _, name in UNITS if not args.units or name in args.units]
    with_top = not args.units or TOP in args.units
    jobs = names + ([TOP] if with_top else [])
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_unit, name, build_dir, source_dir, params, libraries,
                               args.timeout, args.sta_only, args.hierarchy) for name in jobs]
        results = [future.result() for future in futures]

    # Time the top from the unit netlists
    if with_top:
        results[-1] = run_top(results[-1], build_dir, source_dir, libraries, args.timeout)

    summary = table(results, commit, args.config)
    (build_dir / "summary.txt").write_text(summary + "\n")
    print(summary, flush=True)
    failed = [result for result in results
              if result["error"] or (result["worst"] is not None and not timing_met(result))]
    if failed:
        log(f"failed: {len(failed)} of {len(results)} runs missed timing or did not finish")
        return 1
    log("passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
