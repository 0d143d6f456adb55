# Pipeline rules of the elaborated design, run by yosys -y

import os
import sys
from collections import deque

from pyosys import libyosys as ys

REPO_DIR = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

FLOP_PREFIXES = ("$dff", "$adff", "$sdff", "$aldff", "$dffsr", "$dlatch", "$adlatch", "$ff",
                 "$_DFF", "$_SDFF", "$_ALDFF", "$_DLATCH")
ARITHMETIC = {"$add", "$sub", "$mul", "$neg", "$alu", "$macc", "$macc_v2", "$div", "$mod",
              "$divfloor", "$modfloor", "$pow", "$lt", "$le", "$gt", "$ge", "$fa", "$lcu"}
MEMORIES = {"$mem", "$mem_v2"}

# Largest array that the layout flow takes as flip-flops
ARRAY_BITS_MAX = 4096


def log(message):
    print(f"check_pipeline: {message}", flush=True)


def is_flop(cell_type):
    return cell_type.startswith(FLOP_PREFIXES)


def name(obj):
    return obj.name.str().lstrip("\\")


def run_pass(command, design):
    try:
        ys.run_pass(command, design)
    except Exception:
        log(f"failed: {command}")
        raise


def elaborate(filelist, top, params):
    design = ys.Design()
    param_args = " ".join(f"-G {setting}" for setting in params)
    run_pass(f"read_slang -f {filelist} --top {top} -D SYNTHESIS --ignore-assertions "
                f"{param_args}", design)
    run_pass(f"hierarchy -check -top {top}", design)
    run_pass("proc", design)
    run_pass("memory_collect", design)

    # Arrays outside the RAM wrapper, which become flip-flops
    module = design.top_module()
    arrays = []
    for cell in module.cells_.values():
        if cell.type.str() in MEMORIES and not name(cell).endswith(".u_array.mem"):
            bits = cell.getParam(ys.IdString("\\WIDTH")).as_int() \
                * cell.getParam(ys.IdString("\\SIZE")).as_int()
            arrays.append((name(cell), bits))

    # Turn them into registers, keep the wrapped arrays
    run_pass("memory_map t:$mem_v2 */*.u_array.mem %d", design)
    run_pass("opt_expr", design)
    run_pass("opt_clean", design)
    run_pass("opt_dff", design)
    run_pass("opt_clean", design)
    return design, arrays


class Netlist:
    def __init__(self, module):
        self.module = module

        # Join the bits that module-level connections make equal
        self.parent = {}
        self.constant = set()
        for lhs, rhs in module.connections():
            for left, right in zip(lhs.to_sigbit_vector(), rhs.to_sigbit_vector()):
                left_key = self.raw_key(left)
                right_key = self.raw_key(right)
                if left_key is None and right_key is None:
                    continue
                if left_key is None or right_key is None:
                    self.constant.add(self.find(left_key or right_key))
                    continue
                self.union(left_key, right_key)
        self.constant = {self.find(key) for key in self.constant}

        self.drivers = {}
        self.readers = {}
        for cell in module.cells_.values():
            for port, sig in cell.connections_.items():
                for key in self.keys(sig):
                    if key is None:
                        continue
                    if cell.output(port):
                        self.drivers[key] = (cell, port.str())
                    if cell.input(port):
                        self.readers.setdefault(key, []).append((cell, port.str()))

    @staticmethod
    def raw_key(bit):
        return None if bit.wire is None else (name(bit.wire), bit.offset)

    def find(self, key):
        root = key
        while self.parent.get(root, root) != root:
            root = self.parent[root]
        while self.parent.get(key, key) != root:
            self.parent[key], key = root, self.parent[key]
        return root

    def union(self, left, right):
        left_root = self.find(left)
        right_root = self.find(right)
        if left_root != right_root:
            self.parent[left_root] = right_root

    def keys(self, sig):
        """Canonical bit keys, None for a constant bit."""
        result = []
        for bit in sig.to_sigbit_vector():
            key = self.raw_key(bit)
            if key is not None:
                key = self.find(key)
                if key in self.constant:
                    key = None
            result.append(key)
        return result


def check_multiplies(net):
    failures = []
    count = 0
    for cell in net.module.cells_.values():
        if cell.type.str() != "$mul":
            continue
        count += 1
        label = name(cell)
        connections = {port.str(): sig for port, sig in cell.connections_.items()}

        # Operands come from registers or constants
        for port in ("\\A", "\\B"):
            for key in net.keys(connections[port]):
                if key is None:
                    continue
                driver = net.drivers.get(key)
                if driver is None or not is_flop(driver[0].type.str()):
                    failures.append(f"{label}: operand {port[1:]} bit {key[0]}[{key[1]}] is "
                                    f"not a register ({driver[0].type.str() if driver else 'port'})")
                    break

        # Two register stages after the product
        stage_bits = set(net.keys(connections["\\Y"])) - {None}
        for stage in (1, 2):
            next_bits = set()
            problem = None
            for key in sorted(stage_bits):
                for reader, port in net.readers.get(key, []):
                    if not is_flop(reader.type.str()) or port != "\\D":
                        problem = (f"{label}: product read after {stage - 1} register(s) by "
                                   f"{reader.type.str()} {name(reader)} (bit {key[0]}[{key[1]}])")
                        break
                    reader_ports = {p.str(): sig for p, sig in reader.connections_.items()}
                    next_bits.update(net.keys(reader_ports["\\Q"]))
                if problem:
                    break
            if problem:
                failures.append(problem)
                break
            stage_bits = next_bits - {None}
    return count, failures


def check_ram_paths(net):
    failures = []
    arrays = [cell for cell in net.module.cells_.values() if cell.type.str() in MEMORIES]
    wires = {name(wire): wire for wire in net.module.wires_.values()}

    # Start from every wrapper's read data at once, each bit remembering one source
    queue = deque()
    origin = {}
    for array in arrays:
        wrapper = name(array).rsplit(".u_array.", 1)[0]
        wire = wires.get(f"{wrapper}.rd_data")
        if wire is None:
            failures.append(f"{name(array)}: no read data wire {wrapper}.rd_data")
            continue
        for key in net.keys(ys.SigSpec(wire)):
            if key is not None and (key, False) not in origin:
                origin[(key, False)] = wrapper
                queue.append((key, False))
    sources = len({source for source in origin.values()})

    # Walk forward within the cycle, remembering whether an arithmetic cell was passed
    hits = {}
    while queue:
        key, arithmetic = queue.popleft()
        source = origin[(key, arithmetic)]
        for reader, port in net.readers.get(key, []):
            reader_type = reader.type.str()
            if is_flop(reader_type):
                continue
            if reader_type in MEMORIES:
                if arithmetic:
                    hits.setdefault((name(reader), port[1:]), source)
                continue
            passed = arithmetic or reader_type in ARITHMETIC
            for out_port, sig in reader.connections_.items():
                if not reader.output(out_port):
                    continue
                for next_key in net.keys(sig):
                    if next_key is not None and (next_key, passed) not in origin:
                        origin[(next_key, passed)] = source
                        queue.append((next_key, passed))
    for (sink, port), source in sorted(hits.items()):
        failures.append(f"{source}.rd_data through arithmetic into {sink} ({port}), "
                        f"one source shown")
    return len(arrays), sources, failures


def main():
    params = [arg for arg in os.environ.get("SFR_CHECK_PARAMS", "").split() if arg]
    report_path = os.path.abspath(os.environ.get("SFR_CHECK_REPORT", "pipeline_check.txt"))
    os.chdir(REPO_DIR)
    filelist = os.environ.get("SFR_CHECK_FILELIST", "rtl/sfr_top.f")
    top = os.environ.get("SFR_CHECK_TOP", "sfr_top")
    log(f"elaborating {top} {' '.join(params) or '(default parameters)'}")
    design, arrays = elaborate(filelist, top, params)
    array_failures = [f"{label}: array of {bits} bits outside the RAM wrapper"
                      for label, bits in sorted(arrays) if bits > ARRAY_BITS_MAX]
    log(f"{len(arrays)} arrays outside the RAM wrapper, {len(array_failures)} over "
        f"{ARRAY_BITS_MAX} bits")
    net = Netlist(design.top_module())

    log("checking multiplies")
    multiplies, mul_failures = check_multiplies(net)
    log(f"{multiplies} multiplies, {len(mul_failures)} violations")
    for line in mul_failures:
        log(line)

    log("checking paths from RAM read data to RAM inputs")
    arrays, sources, ram_failures = check_ram_paths(net)
    log(f"{arrays} RAM arrays, {sources} read data sources, {len(ram_failures)} violations")

    with open(report_path, "w") as report:
        report.write(f"multiplies {multiplies}\n")
        report.write(f"multiply_violations {len(mul_failures)}\n")
        report.write(f"ram_arrays {arrays}\n")
        report.write(f"ram_path_violations {len(ram_failures)}\n")
        report.write(f"large_arrays {len(array_failures)}\n")
        for line in array_failures + mul_failures + ram_failures:
            report.write(line + "\n")
    for line in array_failures + ram_failures:
        log(line)
    if multiplies == 0 or arrays == 0 or sources != arrays:
        log("failed: the netlist has no multiplies or RAMs to check, or a RAM was not found")
        sys.exit(1)
    if array_failures or mul_failures or ram_failures:
        log("failed")
        sys.exit(1)
    log("passed")


main()
