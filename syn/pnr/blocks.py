#!/usr/bin/env python3
"""Blocks for place and route: each unit of the reduced build, or its child instances, within a cell limit."""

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

from run_synth import BUILDS, UNITS  # noqa: E402

CONFIG = "reduced"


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

    def join(path, name):
        return f"{path}.{name}" if path else name

    def walk(members, path):
        for member in members:
            kind = member.get("kind")
            if kind == "Instance":
                here = join(path, member["name"])
                body = member["body"]
                if isinstance(body, str):
                    body = bodies[body.split()[0]]
                values = {item["name"]: item.get("value")
                          for item in body.get("members", [])
                          if item.get("kind") == "Parameter" and item.get("isPort")
                          and not item.get("isLocal")}
                instances[here] = (body["name"], values)
                walk(body.get("members", []), here)
            elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
                walk(member.get("members", []), join(path, member["name"]) if member["name"] else path)
            elif kind == "GenerateBlockArray":
                genvar = member["loopVariable"].split()[-1]
                for block in member.get("members", []):
                    if block.get("kind") != "GenerateBlock" or block.get("isUninstantiated"):
                        continue
                    index = next(item["value"] for item in block["members"]
                                 if item.get("kind") == "Parameter" and item["name"] == genvar)
                    walk(block["members"], f"{join(path, member['name'])}[{index}]")

    top = next(member for member in design["members"] if member.get("kind") == "Instance")
    walk(top["body"]["members"], "")
    return instances


def parent_of(path, rows):
    """The nearest enclosing instance of a path that has a row."""
    parts = path.split(".")
    for length in range(len(parts) - 1, 0, -1):
        candidate = ".".join(parts[:length])
        if candidate in rows:
            return candidate
    return ""


def split_unit(rows, limit):
    """Blocks of one unit: the unit when it fits, else the largest instances that fit, and the
    glue of every instance that had to be split."""
    children = {path: [] for path in rows}
    for path in rows:
        if path:
            children[parent_of(path, rows)].append(path)
    blocks, glue = [], []

    def split(path):
        # A leaf over the limit stays a block, which the table marks
        if rows[path][2] <= limit or not children[path]:
            blocks.append(path)
            return
        glue.append(path)
        for child in sorted(children[path]):
            split(child)

    split("")
    return blocks, glue


def parameter_text(values):
    if not values:
        return "none"
    return ", ".join(f"{name} = {value}" for name, value in values.items())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--hierarchy", required=True,
                        help="build folder of run_synth.py --hierarchy (holding reduced_hierarchy/)")
    parser.add_argument("--limit", type=int, default=40000, help="most cells in one block")
    parser.add_argument("--out", help="write the table here as reStructuredText as well")
    args = parser.parse_args()

    folder = Path(args.hierarchy).resolve() / f"{CONFIG}_hierarchy"
    try:
        commit = (folder / "commit.txt").read_text().strip()
        instances = elaborate()
    except (OSError, RuntimeError, KeyError, StopIteration) as exc:
        log(f"FAIL, {exc}")
        return 1
    log(f"hierarchical synthesis of commit {commit[:7]}, limit {args.limit} cells")

    table = []
    failed = False
    for instance, unit in UNITS:
        path = folder / unit / "children.txt"
        try:
            rows = read_children(path)
        except (OSError, RuntimeError) as exc:
            log(f"FAIL, {unit}: {exc}")
            failed = True
            continue

        # Every synthesized instance must be found in the elaborated design
        missing = [child for child in rows if child and join_path(instance, child) not in instances]
        if missing:
            log(f"FAIL, {unit}: {len(missing)} instances not in the elaborated design, "
                f"first {missing[0]}")
            failed = True
            continue
        blocks, glue = split_unit(rows, args.limit)

        # Identical instances have the same module and parameters, and are routed once
        first = {}
        for block in blocks:
            module, values = instances[join_path(instance, block)] if block else (unit, {})
            key = (module, json.dumps(values, sort_keys=True))
            same = first.setdefault(key, block)
            routed = "" if same == block else same
            if rows[block][2] > args.limit:
                routed = "over the limit"
            table.append((unit, block or "(whole unit)", module, parameter_text(values),
                          rows[block][2], routed))
        for path in glue:
            module, values = instances[join_path(instance, path)] if path else (unit, {})
            key = ("glue", module, json.dumps(values, sort_keys=True))
            same = first.setdefault(key, path)
            table.append((unit, f"{path or unit} glue", "-", "-", rows[path][1],
                          "" if same == path else f"{same} glue"))

    for unit, block, module, values, cells, same in table:
        note = f", {same}" if same == "over the limit" else f", same as {same}" if same else ""
        log(f"{unit:<16} {block:<44} {module:<22} {cells:>7} cells{note}  ({values})")
    routes = [row for row in table if not row[5]]
    over = [row for row in table if row[5] == "over the limit"]
    log(f"{len(table)} blocks, {len(routes)} routes after identical instances, "
        f"{len(over)} leaf instances over the limit")
    if args.out:
        write_rst(Path(args.out), table, commit, args.limit)
    if failed:
        log("FAIL")
        return 1
    return 0


def join_path(instance, child):
    return f"{instance}.{child}" if child else instance


def write_rst(path, table, commit, limit):
    lines = [f".. Generated by syn/pnr/blocks.py from the hierarchical synthesis of commit "
             f"{commit[:7]}, limit {limit} cells", "",
             ".. list-table::", "   :header-rows: 1", "",
             "   * - Unit", "     - Block (instance path)", "     - Module", "     - Parameters",
             "     - Cells", "     - Routed as"]
    for unit, block, module, values, cells, same in table:
        lines += [f"   * - ``{unit}``", f"     - ``{block}``" if module != "-" else f"     - {block}",
                  f"     - ``{module}``" if module != "-" else "     - -",
                  f"     - {values}", f"     - {cells:,}",
                  "     - not routed, over the limit" if same == "over the limit"
                  else f"     - same as ``{same}``" if same else "     - itself"]
    path.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    sys.exit(main())
