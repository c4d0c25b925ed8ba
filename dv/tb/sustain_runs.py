#!/usr/bin/env python3
# =============================================================================
# sustain_runs.py  Sustained-window runs side by side with summary
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time


# A run is test:plusarg=value,... and runs on the binary of --binary, or on
# that of another build when written build/test:...
def parse_run(text, builds):
    build, _, rest = text.rpartition("/")
    if build and build not in builds:
        raise SystemExit(f"run {text}: no --build {build}=PATH given")
    name, _, args = rest.partition(":")
    plusargs = [f"+{item}" for item in args.split(",") if item]
    label = name + "".join("_" + item.replace("=", "").replace("distance", "d") for item in args.split(",") if item)
    return builds[build], name, plusargs, label


RESULT_PREFIXES = ("sustain result: ", "recovery result: ")


def run_one(flags, logs, run):
    binary, name, plusargs, label = run
    log = os.path.join(logs, label + ".log")
    start = time.monotonic()
    with open(log, "w") as output:
        status = subprocess.call([binary, f"+test={name}"] + plusargs + flags, stdout=output, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    result = None
    line = ""
    with open(log) as text:
        for row in text:
            for prefix in RESULT_PREFIXES:
                if row.startswith(prefix):
                    result = dict(item.split("=", 1) for item in row[len(prefix):].split())
                    result["kind"] = prefix.split()[0]
            if re.match(r"^(PASS|FAIL) ", row):
                line = row.strip()
    return label, status, result, line, log, seconds


# A run without a result line is listed with the sustained runs
def is_recovery(outcome):
    result = outcome[2]
    return result is not None and result["kind"] == "recovery"


def top_table(outcomes):
    header = ("run", "rounds", "exact", "dropped", "OVERRUN", "over bound", "worst stall/bound", "backlog",
              "by quarter", "WORST_BACKLOG", "WORST_LATENCY", "dispatch mean/max", "input stalls", "result")
    rows = [header]
    for label, status, result, line, log, seconds in outcomes:
        if result is None:
            rows.append((label,) + ("-",) * 12 + ("FAIL (no result line, log " + log + ")",))
            continue
        rows.append((
            label,
            result["rounds"],
            f"{result['exact']} of {result['records']}",
            result["dropped"],
            result["overrun"],
            f"{result['over']} of {result['checked']}",
            f"{result['stall']}/{result['bound']}",
            result["backlog"],
            " ".join(result[q] for q in ("q1", "q2", "q3", "q4")),
            result["worst_backlog"],
            result["worst_latency"],
            f"{result['dispatch_mean']}/{result['dispatch_max']}",
            result["input_stalls"],
            "PASS" if status == 0 and result["pass"] == "1" else "FAIL",
        ))
    return rows


def recovery_table(outcomes):
    header = ("run", "seed", "rounds", "exact", "dropped", "before/in/after hold", "at the end", "runs",
              "last dropped", "fewest ahead full/shedding", "OVERRUN rise/clear/end", "end backlog/limit",
              "largest backlog", "WORST_BACKLOG", "result")
    rows = [header]
    for label, status, result, line, log, seconds in outcomes:
        if result is None:
            rows.append((label,) + ("-",) * 13 + ("FAIL (no result line, log " + log + ")",))
            continue
        rows.append((
            label,
            result["seed"],
            result["rounds"],
            f"{result['exact']} of {result['records']}",
            result["dropped"],
            f"{result['lead']}/{result['hold']}/{result['after']}",
            f"{result['quiet']} from round {result['quiet_from']}",
            result["runs"],
            result["last_drop"],
            f"{result['fewest_full']}/{result['fewest_shedding']}",
            f"{result['overrun_released']}/{result['overrun_cleared']}/{result['overrun_end']}",
            f"{result['end_backlog']}/{result['limit']}",
            result["backlog"],
            result["worst_backlog"],
            "PASS" if status == 0 and result["pass"] == "1" else "FAIL",
        ))
    return rows


def sweep_table(outcomes):
    points = {}
    for label, status, result, line, log, seconds in outcomes:
        if result is None:
            key = (int(re.search(r"_d(\d+)_", label + "_").group(1)), None)
            points.setdefault(key, []).append((status, None))
            continue
        points.setdefault((int(result["d"]), int(result["w"])), []).append((status, result))

    header = ("d", "w", "banks passing", "worst stall/bound", "dropped rounds", "worst backlog", "note")
    rows = [header]
    for distance in sorted({key[0] for key in points}):
        for key in sorted((k for k in points if k[0] == distance), key=lambda k: -(k[1] or 0)):
            entries = points[key]
            measured = [r for s, r in entries if r is not None]
            passing = sum(1 for s, r in entries if r is not None and s == 0 and r["pass"] == "1")
            worst = max(measured, key=lambda r: int(r["stall"]) / max(int(r["bound"]), 1), default=None)
            rows.append((
                str(distance),
                str(key[1]) if key[1] is not None else "?",
                f"{passing} of {len(entries)}",
                f"{worst['stall']}/{worst['bound']}" if worst else "-",
                str(sum(int(r["dropped"]) for r in measured)) if measured else "-",
                str(max(int(r["backlog"]) for r in measured)) if measured else "-",
                "" if len(measured) == len(entries) else f"{len(entries) - len(measured)} without a result line",
            ))
        rows.append((str(distance), str(distance - 1), "not run", "-", "-", "-", "rejected with SUSTAIN, cannot be armed"))
    return rows


def print_rows(rows):
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--build", action="append", default=[], help="name=binary for runs written name/test")
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--flags", default="")
    parser.add_argument("--sweep", action="store_true")
    parser.add_argument("runs", nargs="+", help="test:plusarg=value,...")
    options = parser.parse_args()

    os.makedirs(options.logs, exist_ok=True)
    builds = {"": options.binary}
    for item in options.build:
        name, _, path = item.partition("=")
        builds[name] = path
    runs = [parse_run(text, builds) for text in options.runs]
    flags = options.flags.split()
    print(f"{len(runs)} runs, {options.jobs} side by side, logs in {options.logs}", flush=True)

    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_one, flags, options.logs, run) for run in runs]
        for future in concurrent.futures.as_completed(futures):
            outcome = future.result()
            print(f"{outcome[0]}: {outcome[3] or 'FAIL (no result line)'}", flush=True)
            outcomes.append(outcome)
    order = {run[3]: index for index, run in enumerate(runs)}
    outcomes.sort(key=lambda outcome: order[outcome[0]])

    print()
    if options.sweep:
        print_rows(sweep_table(outcomes))
    else:
        sustained = [o for o in outcomes if not is_recovery(o)]
        recovering = [o for o in outcomes if is_recovery(o)]
        if sustained:
            print_rows(top_table(sustained))
        if sustained and recovering:
            print()
        if recovering:
            print_rows(recovery_table(recovering))
    print()
    print("run times: " + ", ".join(f"{o[0]} {o[5]:.0f} s" for o in outcomes))
    failed = [o[0] for o in outcomes if o[1] != 0 or o[2] is None or o[2]["pass"] != "1"]
    if failed:
        print(f"failed: {' '.join(failed)}")
    print(f"{len(outcomes) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
