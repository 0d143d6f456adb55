#!/usr/bin/env python3
"""Synthesis and static timing of every unit and the top on ASAP7."""

import argparse
import concurrent.futures
import gzip
import os
import re
import shutil
import subprocess
import sys
import tarfile
import io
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

UNITS = [
    ("sfr_fft", "MAX_LOG2=10"),
    ("sfr_range", ""),
    ("sfr_ingest", ""),
    ("sfr_cube_writer", ""),
    ("sfr_doppler", ""),
    ("sfr_detect", ""),
    ("sfr_angle", ""),
    ("sfr_output", ""),
    ("sfr_fabric", ""),
    ("sfr_sched", ""),
    ("sfr_ctrl", ""),
]
TOP = ("sfr_top", "")

# Zero-delay clocked boundary for a RAM black box. The access and setup times
# of a real macro are not known here, so they are left out.
RAM_OUTPUT_SLEW_PS = 20.0
RAM_INPUT_CAP_FF = 1.0


def log(message):
    print(f"synth: {message}", flush=True)


def run(command, cwd, env, log_path, timeout):
    with open(log_path, "w") as log_file:
        try:
            result = subprocess.run(command, cwd=cwd, env=env, stdout=log_file,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return f"timed out after {timeout} s"
    if result.returncode != 0:
        return f"exit code {result.returncode}, see {log_path}"
    return None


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

    # Swap the RAM wrapper for the stub
    lines = (source_dir / "rtl" / "sfr_top.f").read_text().splitlines()
    wrapper = "rtl/common/sfr_ram_1r1w.sv"
    if wrapper not in lines:
        raise RuntimeError(f"{wrapper} is not in rtl/sfr_top.f")
    lines = [str(SYN_DIR / "sfr_ram_1r1w_stub.sv") if line == wrapper else line
             for line in lines]
    (source_dir / "synth.f").write_text("\n".join(lines) + "\n")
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


def ram_interfaces(rams_path):
    modules = {}
    current = None
    for line in rams_path.read_text().splitlines():
        line = line.strip()
        match = re.match(r"module\s+\\?(\S+)", line)
        if match:
            current = match.group(1)
            modules[current] = []
            continue
        match = re.match(r"(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", line)
        if match and current is not None:
            direction, msb, lsb, name = match.groups()
            width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 0
            modules[current].append((direction, name, width, msb, lsb))
    return modules


def rename_rams(unit_dir, modules):
    # Give the black boxes plain names, because the timer reads escaped names
    # with brackets differently from the Liberty cell names
    names = {}
    for index, module in enumerate(sorted(modules)):
        names[module] = f"sfr_ram_macro_{index}"
    netlist_path = unit_dir / "netlist.v"
    netlist = netlist_path.read_text()
    for module, name in names.items():
        netlist = netlist.replace(f"\\{module} ", f"{name} ")
    netlist_path.write_text(netlist)
    with open(unit_dir / "ram_names.txt", "w") as listing:
        for module, name in names.items():
            listing.write(f"{name} {module}\n")
    return {names[module]: ports for module, ports in modules.items()}


def ram_liberty(modules, path):
    widths = sorted({port[2] for ports in modules.values() for port in ports if port[2]})
    text = ["library (sfr_ram_boundary) {",
            "  delay_model : table_lookup;",
            "  time_unit : \"1ps\";",
            "  voltage_unit : \"1V\";",
            "  current_unit : \"1mA\";",
            "  capacitive_load_unit (1, ff);",
            "  pulling_resistance_unit : \"1kohm\";",
            "  leakage_power_unit : \"1nW\";",
            "  nom_voltage : 0.63;",
            "  nom_temperature : 100;",
            "  nom_process : 1;",
            "  default_max_transition : 320;"]
    for width in widths:
        text += [f"  type (bus{width}) {{",
                 "    base_type : array;",
                 "    data_type : bit;",
                 f"    bit_width : {width};",
                 f"    bit_from : {width - 1};",
                 "    bit_to : 0;",
                 "    downto : true;",
                 "  }"]

    def pin_body(direction, name):
        if name == "clk":
            return ["      direction : input;", "      clock : true;",
                    f"      capacitance : {RAM_INPUT_CAP_FF};"]
        if direction == "input":
            body = ["      direction : input;", f"      capacitance : {RAM_INPUT_CAP_FF};"]
            if name == "rst_n":
                return body
            for kind in ("setup_rising", "hold_rising"):
                body += ["      timing () {", "        related_pin : \"clk\";",
                         f"        timing_type : {kind};",
                         "        rise_constraint (scalar) { values (\"0\"); }",
                         "        fall_constraint (scalar) { values (\"0\"); }",
                         "      }"]
            return body
        return ["      direction : output;",
                "      timing () {", "        related_pin : \"clk\";",
                "        timing_type : rising_edge;",
                "        cell_rise (scalar) { values (\"0\"); }",
                "        cell_fall (scalar) { values (\"0\"); }",
                f"        rise_transition (scalar) {{ values (\"{RAM_OUTPUT_SLEW_PS}\"); }}",
                f"        fall_transition (scalar) {{ values (\"{RAM_OUTPUT_SLEW_PS}\"); }}",
                "      }"]

    for module, ports in modules.items():
        text += [f"  cell (\"{module}\") {{", "    dont_use : true;", "    area : 0;"]
        for direction, name, width, _, _ in ports:
            if width:
                text += [f"    bus ({name}) {{", f"      bus_type : bus{width};"]
            else:
                text += [f"    pin ({name}) {{"]
            text += pin_body(direction, name)
            text += ["    }"]
        text += ["  }"]
    text += ["}"]
    path.write_text("\n".join(text) + "\n")


def parse_results(unit_dir):
    stat = (unit_dir / "stat.txt").read_text()
    cells = None
    for match in re.finditer(r"^\s*(\d+)\s+\S+\s+cells\s*$", stat, re.M):
        cells = int(match.group(1))
    area = re.search(r"Chip area for module .*: ([\d.]+)", stat)
    if cells is None or area is None:
        raise RuntimeError("no cell count or area in stat.txt")
    timing = dict(line.split() for line in (unit_dir / "timing.txt").read_text().splitlines())
    worst = float(timing["worst_slack_ps"])
    total = float(timing["total_negative_slack_ps"])
    return cells, float(area.group(1)), worst, total


def synthesize(unit, unit_dir, source_dir, env, timeout):
    log(f"{unit}: synthesis started")
    error = run(["yosys", "-q", "-l", str(unit_dir / "yosys.log"), "-c", str(SYN_DIR / "synth.tcl")],
                source_dir, env, unit_dir / "yosys.out", timeout)
    if error:
        return f"synthesis {error}"

    # A black box that kept its default widths would cut port bits
    resized = [line for line in (unit_dir / "yosys.log").read_text().splitlines()
               if "Resizing cell port" in line]
    if resized:
        return f"synthesis resized {len(resized)} ports, see yosys.log"
    return None


def run_unit(unit, params, build_dir, source_dir, libraries, timeout, sta_only):
    unit_dir = build_dir / unit
    if not sta_only:
        if unit_dir.exists():
            shutil.rmtree(unit_dir)
        unit_dir.mkdir(parents=True)
    env = dict(os.environ)
    env.update({
        "TMPDIR": "/tmp",
        "SFR_SYN_TOP": unit,
        "SFR_SYN_PARAMS": params,
        "SFR_SYN_FILELIST": str(source_dir / "synth.f"),
        "SFR_SYN_OUT": str(unit_dir),
        "SFR_SYN_PERIOD_PS": str(CORE_PERIOD_PS),
        "SFR_SYN_LIBS": " ".join(str(path) for path in libraries),
        "SFR_SYN_DFF_LIB": str(libraries[LIBRARY_NAMES.index(DFF_LIBRARY)]),
        "SFR_SYN_SDC": str(SYN_DIR / "constraints.sdc"),
    })
    result = {"unit": unit, "cells": None, "area": None, "worst": None, "total": None, "error": None}

    # Synthesize, or reuse the netlist of an earlier run
    start = time.monotonic()
    if sta_only:
        if not (unit_dir / "netlist.v").exists():
            result["error"] = "no netlist from an earlier run"
            return result
    else:
        error = synthesize(unit, unit_dir, source_dir, env, timeout)
        if error:
            result["error"] = error
            log(f"{unit}: {result['error']}")
            return result
        log(f"{unit}: synthesis done in {time.monotonic() - start:.0f} s")

    # Model the RAM black boxes as clocked boundaries
    modules = rename_rams(unit_dir, ram_interfaces(unit_dir / "rams.v"))
    ram_library = unit_dir / "rams.lib"
    ram_liberty(modules, ram_library)
    env["SFR_SYN_LIBS"] += f" {ram_library}"

    # Time
    start = time.monotonic()
    error = run(["sta", "-no_init", "-no_splash", "-exit", str(SYN_DIR / "sta.tcl")],
                source_dir, env, unit_dir / "sta.log", timeout)
    if error:
        result["error"] = f"timing {error}"
        log(f"{unit}: {result['error']}")
        return result
    unlinked = [line for line in (unit_dir / "sta.log").read_text().splitlines()
                if "Creating black box" in line]
    if unlinked:
        result["error"] = f"timing found {len(unlinked)} cells without a model, see sta.log"
        log(f"{unit}: {result['error']}")
        return result
    try:
        (result["cells"], result["area"], result["worst"],
         result["total"]) = parse_results(unit_dir)
    except (OSError, KeyError, ValueError, RuntimeError) as exc:
        result["error"] = f"unreadable results: {exc}"
        log(f"{unit}: {result['error']}")
        return result
    if result["worst"] > CORE_PERIOD_PS:
        result["error"] = "no constrained path was found"
        log(f"{unit}: {result['error']}")
        return result
    log(f"{unit}: timing done in {time.monotonic() - start:.0f} s, "
        f"{result['cells']} cells, worst slack {result['worst']:.0f} ps")
    return result


def table(results, commit):
    lines = [f"Synthesis on ASAP7 RVT slow corner, clk {CORE_PERIOD_PS} ps, commit {commit}",
             "",
             f"{'Unit':<18}{'Cells':>10}{'Area (um2)':>12}{'WNS (ps)':>10}{'TNS (ps)':>12}  Result",
             "-" * 72]
    for result in results:
        if result["error"]:
            lines.append(f"{result['unit']:<18}{'-':>10}{'-':>12}{'-':>10}{'-':>12}"
                         f"  FAIL ({result['error']})")
            continue
        verdict = "pass" if result["worst"] >= 0 else "FAIL"
        lines.append(f"{result['unit']:<18}{result['cells']:>10}{result['area']:>12.0f}"
                     f"{result['worst']:>10.0f}{result['total']:>12.0f}  {verdict}")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/synth")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=2400,
                        help="limit in seconds for each synthesis or timing step")
    parser.add_argument("--top-timeout", type=int, default=1800,
                        help="limit in seconds for each step of the full build")
    parser.add_argument("--units", nargs="*", help="run only these units")
    parser.add_argument("--sta-only", action="store_true",
                        help="time the netlists of the last run again")
    parser.add_argument("--no-top", action="store_true", help="leave out the full build")
    args = parser.parse_args()

    build_dir = (REPO_DIR / args.build).resolve()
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
    log(f"measuring commit {commit}")

    # Start the full build first, since it takes longest
    jobs = [] if args.no_top else [TOP]
    jobs += [unit for unit in UNITS if not args.units or unit[0] in args.units]
    if args.units:
        jobs = [unit for unit in jobs if unit[0] in args.units]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_unit, unit, params, build_dir, source_dir, libraries,
                               args.top_timeout if unit == TOP[0] else args.timeout,
                               args.sta_only)
                   for unit, params in jobs]
        results = [future.result() for future in futures]

    summary = table(results, commit)
    (build_dir / "summary.txt").write_text(summary + "\n")
    print(summary, flush=True)
    failed = [result for result in results if result["error"] or result["worst"] < 0]
    if failed:
        log(f"failed: {len(failed)} of {len(results)} runs missed timing or did not finish")
        return 1
    log("passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
