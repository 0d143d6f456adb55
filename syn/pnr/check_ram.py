#!/usr/bin/env python3
"""Map RAM arrays of several shapes to register file macros and simulate them against the RTL array."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

PNR_DIR = Path(__file__).resolve().parent
REPO_DIR = PNR_DIR.parents[1]
MAX_BITS = 4096

# Depth and width of each case: one bank, several banks, banks and slices, a depth below a
# macro's rows that is no power of two, and an array left to the flow
SHAPES = [(64, 170), (1024, 39), (512, 121), (31, 221), (64, 64)]


def log(message):
    print(f"check_ram: {message}", flush=True)


def expected_macros(depth, width):
    if depth * width <= MAX_BITS:
        return 0
    return -(-depth // 128) * -(-width // 64)


def map_array(depth, width, work):
    """Run the flow's mapping on one array and return the netlist and its macro count."""
    netlist = work / f"mapped_{depth}x{width}.v"
    script = work / f"map_{depth}x{width}.tcl"
    script.write_text("\n".join([
        "yosys -import",
        f"read_liberty -lib {os.environ['FLOW_HOME']}/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib",
        f"read_slang {REPO_DIR}/rtl/common/sfr_ram_array.sv --top sfr_ram_array "
        f"-G WIDTH={width} -G DEPTH={depth} --blackboxed-module fakeregfile_128x64",
        "hierarchy -top sfr_ram_array",
        f"source {PNR_DIR / 'ram_macros.tcl'}",
        "yosys rename sfr_ram_array sfr_ram_mapped",
        "yosys proc",
        "select sfr_ram_mapped",
        f"write_verilog -noattr -selected {netlist}",
        "",
    ]))
    env = dict(os.environ, SYNTH_MEMORY_MAX_BITS=str(MAX_BITS))
    result = subprocess.run(["yosys", "-q", "-c", str(script)], capture_output=True, text=True,
                            env=env, cwd=work)
    (work / f"map_{depth}x{width}.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        raise RuntimeError(f"yosys failed on {depth}x{width}: {result.stderr.strip()[-300:]}")
    counts = re.findall(r"^sfr_pnr: (\d+) fakeregfile_128x64 macros in ", result.stdout, re.M)
    if len(counts) != 1:
        raise RuntimeError(f"yosys printed {len(counts)} macro counts for {depth}x{width}")
    return netlist, int(counts[0])


def simulate(depth, width, netlist, work):
    """Build and run the testbench, and return its result line."""
    binary = work / f"tb_{depth}x{width}.vvp"
    sources = [REPO_DIR / "rtl/common/sfr_ram_array.sv", PNR_DIR / "sim/fakeregfile_128x64.v",
               netlist, PNR_DIR / "sim/regfile_tb.sv"]
    build = subprocess.run(["iverilog", "-g2012", "-o", str(binary), "-s", "regfile_tb",
                            f"-Pregfile_tb.WIDTH={width}", f"-Pregfile_tb.DEPTH={depth}",
                            *map(str, sources)], capture_output=True, text=True)
    if build.returncode != 0:
        raise RuntimeError(f"iverilog failed on {depth}x{width}: {build.stderr.strip()[-400:]}")
    run = subprocess.run(["vvp", "-n", str(binary)], capture_output=True, text=True, timeout=600)
    (work / f"tb_{depth}x{width}.log").write_text(run.stdout + run.stderr)
    lines = [line for line in run.stdout.splitlines() if re.match(r"^regfile_tb: (passed|FAIL)", line)]
    if run.returncode != 0 or len(lines) != 1:
        raise RuntimeError(f"the testbench of {depth}x{width} gave no result line")
    return lines[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="work folder")
    args = parser.parse_args()
    work = Path(args.build).resolve()
    work.mkdir(parents=True, exist_ok=True)

    failed = 0
    for depth, width in SHAPES:
        try:
            netlist, macros = map_array(depth, width, work)
            if macros != expected_macros(depth, width):
                raise RuntimeError(f"{macros} macros, expected {expected_macros(depth, width)}")
            result = simulate(depth, width, netlist, work)
        except (RuntimeError, OSError, subprocess.TimeoutExpired) as error:
            log(f"{depth} x {width}: FAIL, {error}")
            failed += 1
            continue
        log(f"{depth} x {width} with {macros} macros: {result.removeprefix('regfile_tb: ')}")
        failed += not result.startswith("regfile_tb: passed")

    log("FAIL" if failed else "passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
