#!/usr/bin/env python3
"""Blocks for place and route: each unit of the reduced build, or its child instances and rests, within a cell limit."""

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

PNR_DIR = Path(__file__).resolve().parent
REPO_DIR = PNR_DIR.parents[1]
sys.path.insert(0, str(REPO_DIR / "syn"))
sys.path.insert(0, str(PNR_DIR))

from run_synth import BUILDS, UNITS  # noqa: E402
from report import design_name  # noqa: E402

CONFIG = "reduced"
LIMIT = 40000


def log(message):
    print(f"blocks: {message}", flush=True)


def read_children(path):
    """Rows of a children.txt that run_synth.py --hierarchy wrote: path, module, own cells, cells."""
    rows = {}
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("Instance"):
        raise RuntimeError(f"{path} has no header line")
    for line in lines[1:]:
        fields = line.split()
        if len(fields) != 4:
            raise RuntimeError(f"unparsed line in {path}: {line!r}")
        instance, module, own, cells = fields
        rows["" if instance == "-" else instance] = (module, int(own), int(cells))
    return rows


def elaborate():
    """Port parameters of every instance of the reduced top, by instance path, from slang's AST."""
    files = [str(REPO_DIR / line.strip())
             for line in (REPO_DIR / "rtl" / "sfr_top.f").read_text().splitlines() if line.strip()]
    params = [f"-G{setting}" for setting in BUILDS[CONFIG].split()]
    with tempfile.TemporaryDirectory() as folder:
        ast_path = Path(folder) / "ast.json"
        result = subprocess.run(["slang", "-q", "--top", "sfr_top", "-D", "SYNTHESIS",
                                 "--compat=vcs", *params, "--ast-json", str(ast_path), *files],
                                capture_output=True, text=True)
        if result.returncode != 0:
            raise RuntimeError(f"slang failed: {result.stdout[-400:]}{result.stderr[-400:]}")
        design = json.loads(ast_path.read_text())["design"]

    # slang writes a body shared by identical instances once and refers to it by address
    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[str(node["addr"])] = node
            for value in node.values():
                collect(value)
        elif isinstance(node, list):
            for value in node:
                collect(value)

    collect(design)
    instances = {}

    def walk(members, path):
        for member in members:
            kind = member.get("kind")
            if kind == "Instance":
                here = join_path(path, member["name"])
                body = member["body"]
                if isinstance(body, str):
                    body = bodies[body.split()[0]]
                # Keep a type parameter by slang's type symbol, so FIFOs of
                # different payloads are never taken for identical instances
                values = {}
                for item in body.get("members", []):
                    if not item.get("isPort") or item.get("isLocal"):
                        continue
                    if item.get("kind") == "Parameter":
                        values[item["name"]] = item.get("value")
                    elif item.get("kind") == "TypeParameter":
                        values[item["name"]] = item.get("type")
                instances[here] = (body["name"], values)
                walk(body.get("members", []), here)
            elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
                walk(member.get("members", []), join_path(path, member["name"]) if member["name"] else path)
            elif kind == "GenerateBlockArray":
                genvar = member["loopVariable"].split()[-1]
                for block in member.get("members", []):
                    if block.get("kind") != "GenerateBlock" or block.get("isUninstantiated"):
                        continue
                    index = next(item["value"] for item in block["members"]
                                 if item.get("kind") == "Parameter" and item["name"] == genvar)
                    walk(block["members"], f"{join_path(path, member['name'])}[{index}]")

    top = next(member for member in design["members"] if member.get("kind") == "Instance")
    walk(top["body"]["members"], "")
    return instances


def unit_parameters(instances, unit):
    """Parameters that the reduced top passes a unit, in the form of config.mk's PNR_PARAMS."""
    instance = next(name for name, module in UNITS if module == unit)
    return " ".join(f"{name} {value}" for name, value in instances[instance][1].items())


def parent_of(path, rows):
    """The nearest enclosing instance of a path that has a row."""
    parts = path.split(".")
    for length in range(len(parts) - 1, 0, -1):
        candidate = ".".join(parts[:length])
        if candidate in rows:
            return candidate
    return ""


def join_path(instance, child):
    return f"{instance}.{child}" if instance else child


def split_unit(rows, limit, identity):
    """Blocks of one unit as (instance path, cut children relative to it, cells). A block over
    the limit has its children cut out, largest first, until the rest fits, and each cut child
    is split the same way. An instance identical to one already split is cut like it."""
    children = {path: [] for path in rows}
    for path in rows:
        if path:
            children[parent_of(path, rows)].append(path)
    decided = {}
    blocks = []

    def split(path):
        cells = rows[path][2]

        # A leaf over the limit stays a block, which the table marks
        if cells <= limit or not children[path]:
            blocks.append((path, (), cells))
            return
        key = identity(path)
        if key not in decided:
            cut, rest = [], cells
            for child in sorted(children[path], key=lambda child: (-rows[child][2], child)):
                if rest <= limit:
                    break
                cut.append(child[len(path) + 1:] if path else child)
                rest -= rows[child][2]
            decided[key] = tuple(sorted(cut))
        cut = decided[key]
        rest = cells - sum(rows[join_path(path, child)][2] for child in cut)
        blocks.append((path, cut, rest))
        for child in cut:
            split(join_path(path, child))

    split("")
    return blocks


def parameter_text(values):
    if not values:
        return "none"

    # Drop the symbol address that leads a type
    return ", ".join(f"{name} = {re.sub(r'^[0-9]+ ', '', str(value))}"
                     for name, value in values.items())


def partition(hierarchy, limit):
    """Commit of the hierarchical synthesis and every block of the reduced build, as dicts."""
    folder = Path(hierarchy).resolve() / f"{CONFIG}_hierarchy"
    commit = (folder / "commit.txt").read_text().strip()
    instances = elaborate()
    table = []
    for instance, unit in UNITS:
        rows = read_children(folder / unit / "children.txt")

        # Every synthesized instance must be found in the elaborated design
        missing = [child for child in rows if child and join_path(instance, child) not in instances]
        if missing:
            raise RuntimeError(f"{unit}: {len(missing)} instances not in the elaborated design, "
                               f"first {missing[0]}")

        def lookup(path):
            return instances[join_path(instance, path)] if path else (unit, {})

        def identity(path):
            module, values = lookup(path)
            return module, json.dumps(values, sort_keys=True)

        # Identical instances have the same module and parameters, and are routed once
        first = {}
        for path, cut, cells in split_unit(rows, limit, identity):
            module, values = lookup(path)
            label = f"{path or unit} rest" if cut else path or "(whole unit)"
            same = first.setdefault((identity(path), cut), label)
            table.append({"unit": unit, "path": path, "cut": cut, "label": label,
                          "module": module, "unit_params": unit_parameters(instances, unit),
                          "parameters": parameter_text(values) if path else "reduced build",
                          "cells": cells, "over": cells > limit,
                          "same": "" if same == label else same,
                          "name": design_name(unit, path, cut)})

    # Each routed block needs a work folder and a design of its own
    names = [block["name"] for block in table]
    clashes = sorted({name for name in names if names.count(name) > 1})
    if clashes:
        raise RuntimeError(f"blocks share the design names {', '.join(clashes)}")
    return commit, table


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--hierarchy", required=True,
                        help="build folder of run_synth.py --hierarchy (holding reduced_hierarchy/)")
    parser.add_argument("--limit", type=int, default=LIMIT, help="most cells in one block")
    parser.add_argument("--out", help="write the table here as reStructuredText as well")
    args = parser.parse_args()

    try:
        commit, table = partition(args.hierarchy, args.limit)
    except (OSError, RuntimeError, KeyError, StopIteration) as exc:
        log(f"FAIL, {exc}")
        return 1
    log(f"hierarchical synthesis of commit {commit[:7]}, limit {args.limit} cells")

    # List every block, then each unit's count
    for block in table:
        note = ", over the limit" if block["over"] else \
            f", same as {block['same']}" if block["same"] else ""
        cut = f", cut {' '.join(block['cut'])}" if block["cut"] else ""
        log(f"{block['unit']:<16} {block['label']:<48} {block['module']:<22} "
            f"{block['cells']:>7} cells{note}{cut}")
    for _, unit in UNITS:
        blocks = [block for block in table if block["unit"] == unit]
        routes = [block for block in blocks if not block["same"] and not block["over"]]
        log(f"{unit}: {len(blocks)} block{'s' * (len(blocks) != 1)}, "
            f"{len(routes)} route{'s' * (len(routes) != 1)}, "
            f"{sum(block['cells'] for block in blocks):,} cells")
    routes = [block for block in table if not block["same"] and not block["over"]]
    over = [block for block in table if block["over"]]
    log(f"{len(table)} blocks, {len(routes)} routes after identical instances, "
        f"{len(over)} over the limit")
    if args.out:
        write_rst(Path(args.out), table, commit, args.limit)
    return 0


def rst_label(label, unit):
    if label.endswith(" rest"):
        path = label.removesuffix(" rest")
        return "rest of the unit" if path == unit else f"``{path}`` rest"
    return f"``{label}``"


def write_rst(path, table, commit, limit):
    lines = [f".. Generated by syn/pnr/blocks.py from the hierarchical synthesis of commit "
             f"{commit[:7]}, limit {limit} cells", "",
             ".. list-table::", "   :header-rows: 1", "",
             "   * - Unit", "     - Block (instance path)", "     - Module", "     - Parameters",
             "     - Cut instances", "     - Cells", "     - Routed as"]
    for block in table:
        unit = block["unit"]
        routed = "not routed, over the limit" if block["over"] else \
            f"same as {rst_label(block['same'], unit)}" if block["same"] else "itself"
        lines += [f"   * - ``{unit}``", f"     - {rst_label(block['label'], unit)}",
                  f"     - ``{block['module']}``", f"     - {block['parameters']}",
                  f"     - {', '.join(f'``{child}``' for child in block['cut']) or '-'}",
                  f"     - {block['cells']:,}", f"     - {routed}"]
    path.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    sys.exit(main())
