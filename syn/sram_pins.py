#!/usr/bin/env python3
# =============================================================================
# sram_pins.py  Cells in front of the SRAM macro pins of one wrapper
# =============================================================================
"""Reads the JSON netlist of sram_pins.tcl and prints, for each macro input
pin name, the most cells between a flop or wrapper input and that pin. The
count for the D pins of the flops that drive B_MEN is printed as well."""

import argparse
import collections
import json
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    args = parser.parse_args()

    module = json.load(open(args.netlist))["modules"]["cq_sram_2p"]
    cells = module["cells"]
    driver = {}
    for name, cell in cells.items():
        for pin, direction in cell.get("port_directions", {}).items():
            if direction == "output":
                for bit in cell["connections"][pin]:
                    driver[bit] = name

    def is_flop(cell):
        return cell["type"].startswith("sg13g2_df") or cell["type"].startswith("sg13g2_sdf")

    depth_of = {}

    def depth(bit):
        if bit in ("0", "1", "x") or bit not in driver:
            return 0
        name = driver[bit]
        cell = cells[name]
        if is_flop(cell) or cell["type"].startswith("RM_IHPSG13"):
            return 0
        if name not in depth_of:
            inputs = [b for pin, d in cell["port_directions"].items() if d == "input"
                      for b in cell["connections"][pin]]
            depth_of[name] = 1 + max((depth(b) for b in inputs), default=0)
        return depth_of[name]

    sys.setrecursionlimit(100000)
    worst = collections.defaultdict(int)
    enable_flops = set()
    macros = 0
    for name, cell in cells.items():
        if not cell["type"].startswith("RM_IHPSG13"):
            continue
        macros += 1
        for pin, direction in cell["port_directions"].items():
            if direction != "input":
                continue
            for bit in cell["connections"][pin]:
                worst[pin] = max(worst[pin], depth(bit))
                if pin == "B_MEN" and bit in driver and is_flop(cells[driver[bit]]):
                    enable_flops.add(driver[bit])

    print(f"{macros} macros")
    for pin in sorted(worst):
        print(f"{pin:12s} {worst[pin]} cells")
    decode = 0
    for name in enable_flops:
        cell = cells[name]
        decode = max(decode, max(depth(b) for b in cell["connections"]["D"]))
    print(f"{len(enable_flops)} B_MEN flops, {decode} cells in front of their D pins")
    return 1 if any(worst.values()) else 0


if __name__ == "__main__":
    sys.exit(main())
