#!/usr/bin/env python3
# =============================================================================
# mutants.py  Draws and runs the one-line RTL mutants
# =============================================================================
"""Draw and run one-line RTL mutants.

draw  picks lines once with shuf, half in control logic, and appends rows to
      the table, optionally from named files only or from lines changed
      since a revision. Existing rows are never changed.
run   applies each enabled row (yes, equivalent, waived or known), or the
      named ones, to a copy of rtl/ and runs its test there. An equivalent
      row runs an eqy proof of the original unit against the copy instead.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "enabled", "note"]

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'1\b", "'0"),
    (r"'0\b", "'1"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " | "),
]

# =============================================================================
# Equivalence proofs
# =============================================================================

# Units are read at the reduced build, with interface ports left at the top
PROOF_UNITS = {
    "status": ("cq_status", [
        "rtl/cq_pkg.sv", "rtl/if/cq_status_if.sv", "rtl/if/cq_reg_if.sv",
        "rtl/units/cq_status.sv"]),
    "uf": ("cq_uf", [
        "rtl/cq_pkg.sv", "rtl/units/cq_uf_pkg.sv", "rtl/if/cq_uf_if.sv",
        "rtl/common/cq_fifo.sv", "rtl/common/cq_sram_pkg.sv", "rtl/common/cq_sram_2p.sv",
        "rtl/units/cq_uf_bank.sv", "rtl/units/cq_uf_walker.sv", "rtl/units/cq_uf_side.sv",
        "rtl/units/cq_uf_assign.sv", "rtl/units/cq_uf_schedule.sv", "rtl/units/cq_uf_commit.sv",
        "rtl/units/cq_uf.sv"]),
    "uf_schedule": ("cq_uf_schedule", [
        "rtl/cq_pkg.sv", "rtl/units/cq_uf_pkg.sv", "rtl/units/cq_uf_schedule.sv"]),
    "peel_marks": ("cq_peel_marks", [
        "rtl/cq_pkg.sv", "rtl/common/cq_sram_pkg.sv", "rtl/common/cq_sram_2p.sv",
        "rtl/units/cq_peel_marks.sv"]),
    "uf_commit": ("cq_uf_commit", [
        "rtl/cq_pkg.sv", "rtl/units/cq_uf_pkg.sv", "rtl/units/cq_uf_commit.sv"]),
    "peel_release": ("cq_peel_release", [
        "rtl/cq_pkg.sv", "rtl/units/cq_peel_pkg.sv", "rtl/common/cq_fifo.sv",
        "rtl/units/cq_peel_release.sv"]),
}

# Row: unit, unchanged modules kept as black boxes, nets that are no cut
# point, and whether undefined values read as zero in both designs. A net
# whose driver the mutant changes must not be a cut point, or eqy reports the
# difference there even when no output sees it.
#
# m46 and m71 read one entry past a packed array. That read returns x, and an if
# whose condition is x takes its else branch, as a zero does. The proof holds
# for that reading, not for a synthesis tool free to pick any value.
#
# The sides, the assignment and the schedule of the walker pool are black
# boxes for m41 and m46 as well. Read in full, they split the unit into
# some 11,000 partitions, and the proof of m46 did not finish within its
# time limit.
#
# m67 sets the diagonal of the age matrix of cq_uf_schedule, which the
# hand-off and bank arbiters never read since they compare each pair once.

# m60 writes one entry past an unpacked array, which the language ignores.
# Verilator folds that write onto entry 0 and the engine bench then fails,
# so the row is proved equivalent instead of counted as killed. The RAM
# wrapper is read, not black-boxed, because a black box takes the default
# width.
PROOFS = {
    "m16": ("status", [], ["read_value", "mapped"], False),
    "m41": ("uf", ["cq_uf_walker", "cq_uf_side", "cq_uf_assign", "cq_uf_schedule", "cq_uf_commit",
                   "cq_sram_2p"], [], False),
    "m60": ("peel_marks", [], [], False),
    "m46": ("uf", ["cq_uf_bank", "cq_uf_walker", "cq_uf_side", "cq_uf_assign", "cq_uf_schedule",
                   "cq_uf_commit"], [], True),
    "m71": ("uf", ["cq_uf_bank", "cq_uf_walker", "cq_uf_side", "cq_uf_assign", "cq_uf_schedule",
                   "cq_uf_commit"], [], True),
    "m67": ("uf_schedule", [], ["older"], False),
    "m77": ("uf_commit", [], [], False),
    "m86": ("peel_release", [], [], False),
    "m87": ("peel_release", [], [], False),
}

PROOF_TIME_LIMIT = 1200

CONTROL = re.compile(r"\b(if|case|state|valid|ready|done|start|last|pending|claim|lock|full|empty|count)\b|_valid|_ready|_state")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|inout|parameter|localparam|typedef|`|\)|\(|end\b|begin\b|else\s*$)")


def unit_of(path):
    name = os.path.basename(path)
    match = re.match(r"cq_([a-z]+)", name)
    return match.group(1) if match else "common"


def mutate(text):
    for pattern, replacement in OPERATORS:
        new_text, count = re.subn(pattern, replacement, text, count=1)
        if count:
            return new_text
    return None


def candidates(only=None):
    rows = []
    unit_dir = os.path.join(ROOT, "rtl", "units")
    for name in sorted(os.listdir(unit_dir)):
        if not name.endswith(".sv"):
            continue
        if only and not any(name.startswith(prefix) for prefix in only):
            continue
        path = os.path.join("rtl", "units", name)
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                body = text.rstrip("\n")
                if SKIP.match(body) or not body.strip():
                    continue
                code = body.split("//")[0]
                if mutate(code) is None:
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((path, number, code, kind))
    return rows


def shuffled(lines, seed):
    source = subprocess.run(
        ["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
        input=b"\0" * 65536, capture_output=True, check=True).stdout
    seed_file = os.path.join(ROOT, "build", "mutants", "seed.bin")
    os.makedirs(os.path.dirname(seed_file), exist_ok=True)
    with open(seed_file, "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", f"--random-source={seed_file}"],
                            input="\n".join(lines) + "\n", capture_output=True,
                            text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults applied to a copy of rtl/\n")
        handle.write("# and run against the named test. Never applied to the product.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


# Code lines of rtl/units at a revision, compared without indentation, so
# that a line moved into another file or module does not count as new
def lines_at(revision):
    listing = subprocess.run(["git", "ls-tree", "--name-only", f"{revision}:rtl/units"], cwd=ROOT,
                             capture_output=True, text=True, check=True).stdout.split()
    known = set()
    for name in listing:
        if name.endswith(".sv"):
            text = subprocess.run(["git", "show", f"{revision}:rtl/units/{name}"], cwd=ROOT,
                                  capture_output=True, text=True, check=True).stdout
            known.update(line.split("//")[0].strip() for line in text.splitlines())
    return known


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates(args.only) if (c[0], str(c[1])) not in taken]
    if args.since:
        known = lines_at(args.since)
        pool = [c for c in pool if c[2].strip() not in known]
    keys = {f"{path}:{number}": (path, number, code, kind) for path, number, code, kind in pool}
    control = shuffled([k for k, v in keys.items() if v[3] == "control"], args.seed)
    data = shuffled([k for k, v in keys.items() if v[3] == "data"], args.seed + 1)
    picked = control[: args.count // 2] + data[: args.count - args.count // 2]
    next_id = len(rows) + 1
    for key in picked:
        path, number, code, kind = keys[key]
        rows.append({
            "id": f"m{next_id:02d}", "unit": unit_of(path), "kind": kind,
            "file": path, "line": str(number), "old": code.strip(),
            "new": mutate(code).strip(), "test": args.default_test.get(unit_of(path), "top_d5"),
            "enabled": "no", "note": ""})
        next_id += 1
    write_table(rows)
    print(f"{len(picked)} rows drawn, {len(rows)} in table")


def apply(row, target):
    if os.path.exists(target):
        shutil.rmtree(target)
    for folder in ("rtl", "dv", "sw"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(target, folder))
    path = os.path.join(target, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    # Edits above a row move its line, so a line found once elsewhere in the
    # file is still the row's line
    if index >= len(lines) or row["old"] not in lines[index]:
        found = [number for number, text in enumerate(lines) if row["old"] in text]
        if len(found) != 1:
            return False
        index = found[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def eqy_config(row, target):
    unit, blackboxes, unmatched, zero_undefined = PROOFS[row["id"]]
    top, files = PROOF_UNITS[unit]
    flags = ["--allow-toplevel-iface-ports", "--no-synthesis-define", "-D", "CQ_MAX_DISTANCE=5"]
    flags += [f"--blackboxed-module {name}" for name in blackboxes]
    lines = []
    for side, base in (("gold", ROOT), ("gate", target)):
        sources = " ".join(os.path.join(base, name) for name in files)
        lines += [f"[{side}]", f"read_slang {' '.join(flags)} {sources} --top {top}",
                  f"prep -top {top}"]
        if zero_undefined:
            lines += ["setundef -zero", "opt -keepdc"]
        lines.append("")
    if unmatched:
        lines.append("[match *]")
        for net in unmatched:
            lines += [f"gold-nomatch {net}", f"gate-nomatch {net}"]
        lines.append("")

    # Most partitions are plain logic that sat closes at once. The few it
    # cannot close within the time limit go to abc pdr, whose structural
    # hashing merges the unchanged cones.
    lines += ["[strategy sat]", "use sat", "depth 5", "timeout 2", "",
              "[strategy pdr]", "use sby", "engine abc pdr", ""]
    return "\n".join(lines)


def prove_row(row, target):
    config = os.path.join(target, "proof.eqy")
    with open(config, "w") as handle:
        handle.write(eqy_config(row, target))
    log = os.path.join(target, "proof.log")
    # The proof of m41 splits cq_uf into about 7,700 partitions, which two
    # workers did not finish within the limit beside the other targets
    command = ["eqy", "-f", "-j", "4", "-d", os.path.join(target, "eqy"), config]
    with open(log, "w") as handle:
        try:
            process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except OSError:
            return "NOBUILD"
        try:
            status = process.wait(timeout=PROOF_TIME_LIMIT)
        except subprocess.TimeoutExpired:
            # eqy leaves its make and solver children behind unless the whole
            # session is stopped
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            return "TIMEOUT"
    with open(log) as handle:
        passed = "DONE (PASS, rc=0)" in handle.read()
    return "PROVED" if status == 0 and passed else "UNPROVED"


def tidy(target):
    """Keeps the logs of a finished row and removes its copy and builds.

    A copy with its builds takes 0.2 to 0.9 GB, so a run that kept all of
    them would need tens of GB of disk.
    """
    if not os.path.isdir(target):
        return
    for name in os.listdir(target):
        path = os.path.join(target, name)
        if os.path.isdir(path):
            shutil.rmtree(path, ignore_errors=True)
        elif not name.endswith((".log", ".eqy")):
            os.remove(path)


def run_row(row):
    target = os.path.join(ROOT, "build", "mutants", row["id"])
    try:
        if not apply(row, target):
            return row, "GONE"
        if row["enabled"] == "equivalent":
            if row["id"] not in PROOFS:
                return row, "UNPROVED"
            return row, prove_row(row, target)
        status = subprocess.run(
            [os.path.join(ROOT, "dv", "mutants", "run_one.sh"), target, row["test"]]).returncode
        return row, {0: "SURVIVED", 1: "KILLED", 4: "TIMEOUT"}.get(status, "NOBUILD")
    finally:
        tidy(target)


def run(args):
    rows = [row for row in read_table() if row["enabled"] in ("yes", "equivalent", "waived", "known")]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("FAIL no enabled mutant rows")
        return 1
    counts = {"KILLED": 0, "PROVED": 0, "SURVIVED": 0, "UNPROVED": 0, "WAIVED": 0, "KNOWN": 0,
              "NOBUILD": 0, "GONE": 0, "TIMEOUT": 0}
    # Proofs and rows expected to survive run their whole test or proof, so
    # they start first and do not end the run alone. Results are still
    # printed in table order.
    long_rows = [row for row in rows if row["enabled"] in ("equivalent", "waived", "known")]
    short_rows = [row for row in rows if row["enabled"] == "yes"]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {row["id"]: pool.submit(run_row, row) for row in long_rows + short_rows}
        for row, outcome in (futures[row["id"]].result() for row in rows):
            # A waived row is an equivalent mutant with its reason in the note.
            # A known row survived when it was drawn, or after a change of
            # the design, and is a listed known issue until a test kills it.
            if outcome == "SURVIVED" and row["enabled"] == "waived":
                outcome = "WAIVED"
            if outcome == "SURVIVED" and row["enabled"] == "known":
                outcome = "KNOWN"
            counts[outcome] += 1
            print(f"{outcome} {row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"'{row['old']}' -> '{row['new']}' ({row['test']})", flush=True)
    print(f"mutants: {counts['KILLED']} killed, {counts['PROVED']} proved equivalent, "
          f"{counts['SURVIVED']} survived, {counts['UNPROVED']} not proved, "
          f"{counts['WAIVED']} waived, {counts['KNOWN']} known survivors, "
          f"{counts['NOBUILD']} did not build, {counts['GONE']} lines gone, "
          f"{counts['TIMEOUT']} timed out")
    failed = (counts["SURVIVED"] + counts["UNPROVED"] + counts["NOBUILD"] + counts["GONE"]
              + counts["TIMEOUT"])
    passed = counts["KILLED"] + counts["PROVED"] + counts["WAIVED"]
    print(f"{passed} passed, {failed} failed, {counts['KNOWN']} known survivors")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=2026)
    draw_parser.add_argument("--only", nargs="*", help="file name prefixes under rtl/units")
    draw_parser.add_argument("--since", help="only lines that are new or changed since this git revision")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) * 5 // 8))
    run_parser.add_argument("--ids", nargs="*", help="run these rows only")
    args = parser.parse_args()
    if args.command == "draw":
        args.default_test = {"uf": "unit_uf", "graph": "unit_engine",
                             "grow": "unit_engine", "peel": "unit_engine"}
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
