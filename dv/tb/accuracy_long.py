#!/usr/bin/env python3
# =============================================================================
# accuracy_long.py  Long model accuracy runs split over processes
# =============================================================================

import argparse
import math
import os
import re
import subprocess
import sys
import time

RUN_FLAGS = ["+verilator+rand+reset+2", "+verilator+seed+7"]
DISTANCES = (5, 9, 13)

# Seeds of the long runs, far from those of make accuracy (900 + d)
SEED_BASE = 100000
SEED_STEP = 1000

RATE_LINE = re.compile(
    r"^failure rate d = (\d+): (?:no failure in (\d+) rounds \((\d+) patches\)"
    r"|\S+ per round, (\d+) failures? in (\d+) rounds \((\d+) patches\)), .*seed (\d+) \((\d+) s\)$"
)


# -----------------------------------------------------------------------------
# Clopper-Pearson interval
# -----------------------------------------------------------------------------
def binomial_at_most(count, trials, p):
    if p <= 0.0:
        return 1.0
    if p >= 1.0:
        return 1.0 if count >= trials else 0.0
    total = 0.0
    for i in range(min(count, trials) + 1):
        total += math.exp(
            math.lgamma(trials + 1) - math.lgamma(i + 1) - math.lgamma(trials - i + 1)
            + i * math.log(p) + (trials - i) * math.log1p(-p)
        )
    return min(total, 1.0)


def binomial_bound(count, trials, probability):
    low, high = 0.0, 1.0
    for _ in range(200):
        middle = 0.5 * (low + high)
        if binomial_at_most(count, trials, middle) > probability:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


def clopper_pearson(failures, trials):
    lower = 0.0 if failures == 0 else binomial_bound(failures - 1, trials, 0.975)
    upper = 1.0 if failures >= trials else binomial_bound(failures, trials, 0.025)
    return lower, upper


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def plural(count, noun):
    return f"{count} {noun}" + ("" if count == 1 else "s")


def parse_plan(words):
    plan = []
    for word in words:
        fields = word.split(":")
        if len(fields) != 3:
            sys.exit(f"run plan {word!r} is not distance:runs:rounds")
        distance, runs, rounds = (int(field) for field in fields)
        if distance not in DISTANCES or runs < 1 or rounds < 1:
            sys.exit(f"run plan {word!r} is out of range")
        for index in range(runs):
            plan.append((distance, index, rounds))
    return plan


def chunk_name(distance, index):
    return f"accuracy_long_d{distance}_run{index}"


# A chunk log kept from an earlier run is used again only when it ended with
# its PASS line for the same distance, seed and length
def reuse(logs, distance, index, rounds):
    path = os.path.join(logs, chunk_name(distance, index) + ".log")
    if not os.path.exists(path):
        return None
    job = {"name": chunk_name(distance, index), "distance": distance, "path": path, "returncode": 0}
    result, _ = read_counts(job)
    # a run ends on a whole patch of 10d rounds, so it may pass the rounds asked
    if (result is None or result["seed"] != SEED_BASE + SEED_STEP * index + distance
            or not rounds <= result["rounds"] < rounds + 10 * distance):
        return None
    return result


def start(binary, logs, distance, index, rounds):
    name = chunk_name(distance, index)
    environment = dict(os.environ)
    environment["CQ_ACCURACY_DISTANCES"] = str(distance)
    environment[f"CQ_ACCURACY_ROUNDS_D{distance}"] = str(rounds)
    environment["CQ_ACCURACY_SEED"] = str(SEED_BASE + SEED_STEP * index)
    log = open(os.path.join(logs, name + ".log"), "w")
    process = subprocess.Popen([binary, "+test=accuracy_model"] + RUN_FLAGS, stdout=log,
                               stderr=subprocess.STDOUT, env=environment)
    return {"name": name, "distance": distance, "process": process, "log": log,
            "path": os.path.join(logs, name + ".log")}


# One rate line of the run's own distance and its PASS line, or the run fails
def read_counts(job):
    with open(job["path"]) as log:
        lines = log.read().splitlines()
    found = []
    for line in lines:
        if line.startswith("failure rate d = "):
            match = RATE_LINE.match(line)
            if not match:
                return None, f"unparsed line: {line}"
            found.append(match)
    if job["returncode"] != 0 or "PASS accuracy_model" not in "\n".join(lines):
        return None, f"exit status {job['returncode']}, no PASS line"
    if len(found) != 1 or int(found[0].group(1)) != job["distance"]:
        return None, f"{len(found)} rate lines, expected one for d = {job['distance']}"
    match = found[0]
    if match.group(2) is not None:
        failures, rounds, patches = 0, int(match.group(2)), int(match.group(3))
    else:
        failures, rounds, patches = int(match.group(4)), int(match.group(5)), int(match.group(6))
    return {"failures": failures, "rounds": rounds, "patches": patches, "seed": int(match.group(7)),
            "seconds": int(match.group(8))}, ""


def main():
    parser = argparse.ArgumentParser(description="Long model accuracy runs at 0.3 % noise")
    parser.add_argument("--binary", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--resume", action="store_true",
                        help="count finished chunk logs of the same plan instead of running them again")
    parser.add_argument("plan", nargs="+", help="distance:runs:rounds, one per distance")
    arguments = parser.parse_args()

    plan = parse_plan(arguments.plan)
    os.makedirs(arguments.logs, exist_ok=True)
    begin = time.time()
    waiting = list(plan)
    running = []
    counts = {distance: [] for distance in DISTANCES}
    errors = []

    if arguments.resume:
        for run in list(waiting):
            result = reuse(arguments.logs, *run)
            if result is not None:
                waiting.remove(run)
                counts[run[0]].append(result)
                print(f"{chunk_name(run[0], run[1])}: {plural(result['failures'], 'failure')} in {result['rounds']} "
                      f"rounds, seed {result['seed']}, {result['seconds']} s (kept from an earlier run)", flush=True)

    # at most --jobs processes at once, longest distance first
    waiting.sort(key=lambda run: (-run[0], run[1]))
    while waiting or running:
        while waiting and len(running) < arguments.jobs:
            running.append(start(arguments.binary, arguments.logs, *waiting.pop(0)))
        time.sleep(2)
        for job in list(running):
            if job["process"].poll() is None:
                continue
            running.remove(job)
            job["log"].close()
            job["returncode"] = job["process"].returncode
            result, error = read_counts(job)
            elapsed = time.time() - begin
            if result is None:
                errors.append(f"{job['name']}: {error}")
                print(f"FAIL {job['name']}: {error} ({elapsed:.0f} s)", flush=True)
            else:
                counts[job["distance"]].append(result)
                print(f"{job['name']}: {plural(result['failures'], 'failure')} in {result['rounds']} rounds, seed "
                      f"{result['seed']}, {result['seconds']} s ({elapsed:.0f} s)", flush=True)

    # combined counts
    rates = []
    for distance in DISTANCES:
        runs = counts[distance]
        if not runs:
            continue
        failures = sum(run["failures"] for run in runs)
        rounds = sum(run["rounds"] for run in runs)
        patches = sum(run["patches"] for run in runs)
        lower, upper = clopper_pearson(failures, patches)
        per_patch = rounds / patches
        rate = {"distance": distance, "value": failures / rounds, "lower": lower / per_patch,
                "upper": upper / per_patch}
        rates.append(rate)
        seconds = sum(run["seconds"] for run in runs)
        counted = f"{rounds} rounds ({patches} patches, {plural(len(runs), 'run')}, {seconds} s of runs)"
        if failures == 0:
            print(f"failure rate d = {distance}: no failure in {counted}, below {rate['upper']:.3g} at 95%",
                  flush=True)
        else:
            print(f"failure rate d = {distance}: {rate['value']:.3g} per round, {plural(failures, 'failure')} in "
                  f"{counted}, 95% interval {rate['lower']:.3g} to {rate['upper']:.3g}", flush=True)

    # a fall needs the upper bound of the larger patch below the lower bound of the smaller one
    if len(rates) == len(DISTANCES) and not errors:
        steps = []
        shown, risen = True, False
        for smaller, larger in zip(rates, rates[1:]):
            step = f"{smaller['distance']} to {larger['distance']} "
            if larger["upper"] < smaller["lower"]:
                step += "falls"
            elif larger["lower"] > smaller["upper"]:
                step += "rises"
                risen = True
            else:
                step += "lower but not shown at 95%" if larger["value"] < smaller["value"] else "not shown at 95%"
                shown = False
            steps.append(step)
        status = ", MISSED" if risen else "" if shown else ", NOT SHOWN"
        print(f"failure rate with distance: {', '.join(steps)} (target falls from 5 to 9 to 13){status}", flush=True)
    print(f"long accuracy runs: {time.time() - begin:.0f} s", flush=True)

    if errors:
        print(f"long accuracy runs failed: {len(errors)} of {len(plan)}")
        return 1
    if len(rates) != len(DISTANCES):
        print("long accuracy runs failed: not every distance was run")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
