#!/usr/bin/env python3
# =============================================================================
# list_shapes.py  Lists the RAM wrapper shapes of the elaborated builds
# =============================================================================

"""Elaborate cq_top with Verilator for each build, collect the WORDS and
WIDTH of every cq_sram_2p, and write them as an include file for the wrapper
testbench. With --check the file is compared instead of written, and a
difference fails."""

import argparse
import json
import pathlib
import subprocess
import sys
import tempfile

BUILDS = (17, 5)
RULE = "// " + "=" * 77


def shapes_of(root, distance, verilator):
    """Return {(words, width): instance count} for one build."""
    with tempfile.TemporaryDirectory() as folder:
        command = [verilator, "--json-only", "--top-module", "cq_top",
                   "rtl/common/cq_sim_pkg.sv", "-f", f"rtl/cq_d{distance}.f", "--Mdir", folder]
        result = subprocess.run(command, cwd=root, capture_output=True, text=True)
        if result.returncode != 0:
            sys.exit(f"elaboration of d{distance} failed:\n{result.stderr}")
        tree = json.loads((pathlib.Path(folder) / "Vcq_top.tree.json").read_text())

    # Cells are listed per module definition, so instance counts are carried
    # down the hierarchy from cq_top.
    shapes = {}
    children = {}
    names = {}
    top = None

    def parameters(module):
        values = {}
        for statement in module.get("stmtsp", []):
            if statement.get("type") == "VAR" and statement.get("isGParam"):
                constant = statement["valuep"][0]["name"]
                values[statement["name"]] = int(constant.split("h")[-1], 16)
        return values

    def cells_below(node, found):
        if isinstance(node, dict):
            if node.get("type") == "CELL":
                found.append(node.get("modp"))
            for value in node.values():
                if isinstance(value, (dict, list)):
                    cells_below(value, found)
        elif isinstance(node, list):
            for item in node:
                cells_below(item, found)

    for module in tree["modulesp"]:
        if module.get("type") not in ("MODULE", "IFACE"):
            continue
        names[module["addr"]] = module["name"]
        if module.get("origName") == "cq_top":
            top = module["addr"]
        if module.get("origName") == "cq_sram_2p":
            values = parameters(module)
            shapes[module["addr"]] = (values["WORDS"], values["WIDTH"])
        found = []
        cells_below(module.get("stmtsp", []), found)
        children[module["addr"]] = found

    counts = {}

    def visit(address, multiplicity):
        if address in shapes:
            counts[shapes[address]] = counts.get(shapes[address], 0) + multiplicity
        for child in children.get(address, []):
            visit(child, multiplicity)

    if top is None:
        sys.exit(f"no cq_top in the elaboration of d{distance}")
    visit(top, 1)
    if not counts:
        sys.exit(f"no cq_sram_2p found in d{distance}")
    return counts


def render(per_build):
    shapes = sorted({shape for counts in per_build.values() for shape in counts})
    lines = [
        RULE,
        "// sram_shapes.svh  RAM wrapper shapes of the d17 and d5 builds",
        RULE,
        "",
        "// Written by dv/sram/list_shapes.py from a Verilator elaboration",
        "",
        "// Words  Width  Instances in d17  Instances in d5",
    ]
    for words, width in shapes:
        lines.append(f"// {words:5d}  {width:5d}  {per_build[17].get((words, width), 0):16d}"
                     f"  {per_build[5].get((words, width), 0):15d}")
    lines += [
        "",
        f"localparam int Shapes = {len(shapes)};",
        "localparam int ShapeWords[Shapes] = '{"
        + ", ".join(str(words) for words, _ in shapes) + "};",
        "localparam int ShapeWidth[Shapes] = '{"
        + ", ".join(str(width) for _, width in shapes) + "};",
    ]
    # Formatted by Verible, as every other source file
    result = subprocess.run(["verible-verilog-format", "-"], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output")
    parser.add_argument("--check", action="store_true")
    parser.add_argument("--verilator", default="verilator")
    arguments = parser.parse_args()
    root = pathlib.Path(__file__).resolve().parents[2]
    text = render({distance: shapes_of(root, distance, arguments.verilator)
                   for distance in BUILDS})
    output = pathlib.Path(arguments.output)
    if arguments.check:
        if not output.exists() or output.read_text() != text:
            sys.exit(f"{output} does not match the elaborated shapes, "
                     "run dv/sram/list_shapes.py to update it:\n" + text)
        print(f"{output} matches the elaborated shapes")
    else:
        output.write_text(text)


if __name__ == "__main__":
    main()
