#!/usr/bin/env python3
# =============================================================================
# unit_size.py  Cells and flops per unit from a Yosys stat report
# =============================================================================
"""Print generic cells and flops per unit instance of the top module.

The report is the JSON written by `stat -json` on a design synthesized with
its hierarchy kept. Counts of a module include every module below it.
"""

import json
import re
import sys


def is_flop(cell_type):
    return re.match(r"^\$_(S?DFF|DFFE|SDFFE|SDFFCE|ALDFF|DLATCH)", cell_type) is not None


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: unit_size.py REPORT TOP")
    report_path, top = sys.argv[1], sys.argv[2]
    with open(report_path) as report:
        text = report.read()
    # tee keeps the command echo ahead of the JSON
    modules = json.loads(text[text.index("{"):])["modules"]

    totals = {}

    def total(name):
        if name in totals:
            return totals[name]
        cells = 0
        flops = 0
        macros = 0
        for cell_type, count in modules[name]["num_cells_by_type"].items():
            child = cell_type if cell_type in modules else "\\" + cell_type
            if child in modules:
                child_cells, child_flops, child_macros = total(child)
                cells += count * child_cells
                flops += count * child_flops
                macros += count * child_macros
            elif cell_type.startswith("RM_IHPSG13"):
                macros += count
            else:
                cells += count
                if is_flop(cell_type):
                    flops += count
        totals[name] = (cells, flops, macros)
        return totals[name]

    top_name = top if top in modules else "\\" + top
    if top_name not in modules:
        sys.exit(f"unit_size.py: top module {top} not in {report_path}")

    # Instances of one unit with different parameters are separate modules
    rows = {}
    for cell_type, count in sorted(modules[top_name]["num_cells_by_type"].items()):
        child = cell_type if cell_type in modules else "\\" + cell_type
        if child in modules:
            cells, flops, macros = total(child)
            unit = re.sub(r"^\\", "", child)
            unit = re.sub(r"[$(].*", "", unit)
            row = rows.setdefault(unit, [0, 0, 0, 0])
            row[0] += count
            row[1] += count * cells
            row[2] += count * flops
            row[3] += count * macros
    cells, flops, macros = total(top_name)

    print(f"{'unit':<14} {'instances':>9} {'cells':>10} {'flops':>10} {'macros':>7}")
    for unit, (count, unit_cells, unit_flops, unit_macros) in sorted(rows.items()):
        print(f"{unit:<14} {count:>9} {unit_cells:>10,} {unit_flops:>10,} {unit_macros:>7}")
    print(f"{top:<14} {1:>9} {cells:>10,} {flops:>10,} {macros:>7}")


if __name__ == "__main__":
    main()
