#!/usr/bin/env python3
# =============================================================================
# layout_check.py  Pass or fail of each unit layout
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
VARIANT = "d5"
CORNERS = ("slow", "fast")
MIN_CORE = 100.0
MIN_OFFSET = 20.0
SRAM_SHARE = 0.2
SRAM_PATHS = (("sram_out", "from a macro"), ("sram_in", "to a macro input"))
SRAM_FIGURES = [f"{kind}_{corner}" for corner in CORNERS for kind, _ in SRAM_PATHS]

FIGURES = (["cells", "physical_cells", "macros", "cell_area", "macro_area",
            "core_width", "core_height", "core_offset", "utilization", "nets",
            "unrouted_nets"]
           + [f"setup_wns_{corner}" for corner in CORNERS]
           + [f"hold_worst_{corner}" for corner in CORNERS]
           + ["clock_period"] + SRAM_FIGURES)

ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
STEP_LOG = re.compile(r"^\d_\d?_?[\w]+\.log$")
REQUIRED_LOGS = ("1_synth.log", "2_1_floorplan.log", "2_4_floorplan_pdn.log",
                 "3_3_place_gp.log", "3_5_place_dp.log", "4_1_cts.log",
                 "5_1_grt.log", "5_2_route.log", "5_3_fillcell.log",
                 "6_1_fill.log", "6_report.log")


def seconds(match):
    hours = int(match.group(1) or 0)
    return hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))


def check_unit(work, unit):
    """Return the figures of one unit and the list of its misses."""
    logs = work / "logs" / PLATFORM / unit / VARIANT
    reports = work / "reports" / PLATFORM / unit / VARIANT
    results = work / "results" / PLATFORM / unit / VARIANT
    misses = []
    figures = {}

    if not logs.is_dir():
        return None, ["not run"]

    # Layout figures
    layout = reports / "6_layout.rpt"
    if not layout.is_file():
        misses.append(f"missing {layout.name}")
    else:
        ended = False
        for line in layout.read_text().splitlines():
            fields = line.split()
            if fields == ["end"]:
                ended = True
            elif len(fields) == 2 and fields[0] == "unrouted_net":
                misses.append(f"unrouted net {fields[1]}")
            elif len(fields) == 2 and fields[0] in SRAM_FIGURES and fields[1] == "none":
                figures[fields[0]] = None
            elif len(fields) == 2 and fields[0] in FIGURES:
                try:
                    figures[fields[0]] = float(fields[1])
                except ValueError:
                    misses.append(f"unparsed line in {layout.name}: {line}")
            else:
                misses.append(f"unparsed line in {layout.name}: {line}")
        if not ended:
            misses.append(f"{layout.name} ends early")
        for name in FIGURES:
            if name not in figures:
                misses.append(f"{layout.name} lacks {name}")

    # Router violations, from the last iteration in the log and the report
    route_log = logs / "5_2_route.log"
    route_drc = reports / "5_route_drc.rpt"
    if not route_log.is_file():
        misses.append(f"missing {route_log.name}")
    else:
        counts = VIOLATIONS.findall(route_log.read_text())
        if not counts:
            misses.append(f"{route_log.name} gives no violation count")
        else:
            figures["drc"] = int(counts[-1])
    if not route_drc.is_file():
        misses.append(f"missing {route_drc.name}")
    else:
        text = route_drc.read_text()
        listed = sum(1 for line in text.splitlines() if line.startswith("violation type"))
        if text.strip() and not listed:
            misses.append(f"unparsed {route_drc.name}")
        figures["drc"] = max(figures.get("drc", 0), listed)

    # Run time and errors over every step log
    total = 0.0
    step_logs = sorted(path for path in logs.iterdir() if STEP_LOG.match(path.name))
    names = {path.name for path in step_logs}
    for name in REQUIRED_LOGS:
        if name not in names:
            misses.append(f"missing {name}")
    for path in sorted(logs.glob("*.tmp.log")):
        misses.append(f"unfinished step {path.name}")
    for path in step_logs:
        text = path.read_text(errors="replace")
        times = [ELAPSED.match(line) for line in text.splitlines()]
        times = [match for match in times if match]
        if not times:
            misses.append(f"{path.name} gives no run time")
        else:
            total += seconds(times[-1])
        for line in text.splitlines():
            if line.startswith("[ERROR") or line.startswith("Error:"):
                misses.append(f"{path.name}: {line.strip()}")
    figures["minutes"] = total / 60.0

    if not (results / "6_final.gds").is_file():
        misses.append("missing 6_final.gds")

    # Pass criteria
    if figures.get("unrouted_nets", 0) > 0:
        misses.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if figures.get("drc", 0) > 0:
        misses.append(f"{figures['drc']} router DRC violations")
    for corner in CORNERS:
        for kind in ("setup_wns", "hold_worst"):
            name = f"{kind}_{corner}"
            if figures.get(name, 0.0) < 0.0:
                misses.append(f"negative {kind.split('_')[0]} slack at {corner} corner")

    # A design with macros must have both kinds of SRAM access path
    period = figures.get("clock_period")
    for corner in CORNERS:
        for kind, text in SRAM_PATHS:
            name = f"{kind}_{corner}"
            if name not in figures or period is None:
                continue
            if figures[name] is None:
                if figures.get("macros", 0) > 0:
                    misses.append(f"no SRAM access path {text} at {corner} corner")
            elif figures[name] < SRAM_SHARE * period:
                misses.append(f"SRAM access slack {figures[name]:.3f} ns {text} at {corner}"
                              f" corner, below {SRAM_SHARE * period:.3f} ns")

    for name in ("core_width", "core_height"):
        if figures.get(name, MIN_CORE) < MIN_CORE:
            misses.append(f"{name} below {MIN_CORE:.0f} um")
    if figures.get("core_offset", MIN_OFFSET) < MIN_OFFSET:
        misses.append(f"core less than {MIN_OFFSET:.0f} um inside the die")

    return figures, misses


def row(unit, figures, misses):
    if figures is None:
        return f"{unit:<12} not run"

    def figure(name, form):
        return form.format(figures[name]) if name in figures else "-"

    if "cell_area" in figures and "macro_area" in figures:
        area = f"{figures['cell_area'] + figures['macro_area']:.0f}"
    else:
        area = "-"
    return " ".join([f"{unit:<12}",
                     f"{figure('cells', '{:.0f}'):>8}",
                     f"{figure('macros', '{:.0f}'):>6}",
                     f"{area:>11}",
                     f"{figure('utilization', '{:.1f}'):>6}",
                     f"{figure('setup_wns_slow', '{:.3f}'):>8}",
                     f"{figure('setup_wns_fast', '{:.3f}'):>8}",
                     f"{figure('hold_worst_slow', '{:.3f}'):>8}",
                     f"{figure('hold_worst_fast', '{:.3f}'):>8}",
                     f"{figure('drc', '{}'):>5}",
                     f"{figure('minutes', '{:.1f}'):>7}",
                     "pass" if not misses else "FAIL"])


HEADER = (f"{'unit':<12} {'cells':>8} {'macros':>6} {'area um2':>11} {'util %':>6}"
          f" {'wns slow':>8} {'wns fast':>8} {'hold slo':>8} {'hold fst':>8}"
          f" {'drc':>5} {'minutes':>7} result")


def main():
    parser = argparse.ArgumentParser(description="Check unit layouts")
    parser.add_argument("--summary", action="store_true", help="table of every unit given")
    parser.add_argument("work", type=Path, help="flow work folder")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    failed = False
    lines = [HEADER]
    for unit in args.units:
        figures, misses = check_unit(args.work, unit)
        failed |= bool(misses)
        lines.append(row(unit, figures, misses))
        if not args.summary:
            lines.extend(f"  miss: {miss}" for miss in misses)
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
