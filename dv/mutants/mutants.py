#!/usr/bin/env python3
# =============================================================================
# mutants.py  Draws, picks and runs the one-line RTL mutants
# =============================================================================
"""Draw, pick and run one-line RTL mutants.

draw  picks lines once with shuf, half in control logic, and appends rows to
      the table, optionally from named files only or from lines changed
      since a revision. Existing rows are never changed.
pick  runs rows whose test names a whole bench, or the named ones, against
      each test of that bench or of the bench given by --bench alone,
      cheapest first, and names the first test that kills the mutant. With
      --write the test column of the row is set to it.
run   applies each enabled row (yes, equivalent, waived or known), or the
      named ones, to a copy of rtl/ and runs its test there. An equivalent
      or waived row runs its equivalence proof instead.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
RUN_ONE = os.path.join(ROOT, "dv", "mutants", "run_one.sh")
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

CONTROL = re.compile(r"\b(if|case|state|valid|ready|done|start|last|pending|claim|lock|full|empty|count)\b|_valid|_ready|_state")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|inout|parameter|localparam|typedef|`|\)|\(|end\b|begin\b|else\s*$)")

# =============================================================================
# Equivalence proofs with eqy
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
    "grow_support": ("cq_grow_support", [
        "rtl/cq_pkg.sv", "rtl/common/cq_sram_pkg.sv", "rtl/units/cq_grow_pkg.sv",
        "rtl/common/cq_sram_2p.sv", "rtl/units/cq_grow_support.sv"]),
}

# Row: unit, unchanged modules kept as black boxes, nets that are no cut
# point, and whether undefined values read as zero in both designs. A net
# whose driver the mutant changes must not be a cut point, or eqy reports the
# difference there even when no output sees it.
#
# m60 writes one entry past an unpacked array, which the language ignores.
# Verilator folds that write onto entry 0 and the engine bench then fails,
# so the row is proved equivalent instead of counted as killed. The RAM
# wrapper is read, not black-boxed, because a black box takes the default
# width.
PROOFS = {
    "m16": ("status", [], ["read_value", "mapped"], False),
    "m60": ("peel_marks", [], [], False),
    "m77": ("uf_commit", [], [], False),
    "m86": ("peel_release", [], [], False),
    "m87": ("peel_release", [], [], False),
    "m107": ("grow_support", [], [], False),
}

PROOF_TIME_LIMIT = 1200

# Workers of one eqy proof. The proofs share the slots of the run, so more
# workers only add cores that the other rows need.
PROOF_WORKERS = 2

# =============================================================================
# Equivalence proofs with SymbiYosys miters
# =============================================================================
# The original and the mutated unit are read side by side and joined in a
# Yosys miter with the same inputs. Reset is applied in the first cycle, and
# every register starts at the same free value in both copies. One assertion
# requires every output to be equal, and every register of the two copies to
# be equal except the free ones and relations of the row, which is a stronger
# claim than equal outputs and lets induction close. Undefined values read as
# zero in both copies. Induction runs on bitwuzla, which closed the m24 and
# m92 steps in seconds where yices took more than ten minutes.
#
# The RAM wrappers are cut out. Their inputs are asserted equal in both
# copies, and their read data is one free value shared by both, so the proof
# holds for any RAM contents.
MITER_UNITS = {
    "cfg_ingress": ("cq_cfg_ingress_pair", [
        "rtl/cq_pkg.sv", "rtl/common/cq_sram_pkg.sv", "rtl/if/cq_bank_if.sv", "rtl/if/cq_arm_if.sv",
        "rtl/if/cq_status_if.sv", "rtl/if/cq_reg_if.sv", "rtl/if/cq_desc_if.sv", "rtl/common/cq_fifo.sv",
        "rtl/common/cq_sram_2p.sv", "rtl/units/cq_cfg_bank.sv", "rtl/units/cq_cfg_validate.sv",
        "rtl/units/cq_cfg.sv", "rtl/units/cq_ingress_events.sv", "rtl/units/cq_ingress_queue.sv",
        "rtl/units/cq_ingress.sv", "dv/mutants/cq_cfg_ingress_pair.sv"]),
    "uf": PROOF_UNITS["uf"],
    "uf_schedule": PROOF_UNITS["uf_schedule"],
    "grow": ("cq_grow", [
        "rtl/cq_pkg.sv", "rtl/common/cq_sram_pkg.sv", "rtl/units/cq_grow_pkg.sv", "rtl/if/cq_defect_if.sv",
        "rtl/if/cq_graph_if.sv", "rtl/if/cq_uf_if.sv", "rtl/if/cq_edge_if.sv", "rtl/common/cq_fifo.sv",
        "rtl/common/cq_sram_2p.sv", "rtl/units/cq_grow_collapse.sv", "rtl/units/cq_grow_collect.sv",
        "rtl/units/cq_grow_lane.sv", "rtl/units/cq_grow_queue.sv", "rtl/units/cq_grow_wide_queue.sv",
        "rtl/units/cq_grow_support.sv", "rtl/units/cq_grow_reach.sv", "rtl/units/cq_grow_datapath.sv",
        "rtl/units/cq_grow.sv"]),
    "peel_reverse": ("cq_peel_reverse", [
        "rtl/cq_pkg.sv", "rtl/units/cq_peel_pkg.sv", "rtl/common/cq_sram_pkg.sv", "rtl/common/cq_fifo.sv",
        "rtl/common/cq_sram_2p.sv", "rtl/units/cq_peel_reverse.sv"]),
}

CUT_MODULES = ["cq_sram_2p"]

# Unchanged submodules of the root table, cut out like the RAMs
UF_CUTS = ["cq_uf_walker", "cq_uf_side", "cq_uf_assign", "cq_uf_schedule", "cq_uf_commit"]

# Row: unit, modules cut out besides the RAM wrappers, free registers,
# relations and the proof. A relation names a register that may differ for a
# while: ("state", register, state register, value) lets it differ while the
# state register holds the value, ("settled", register, cycles) for the
# given cycles after each reset, and ("field", register, elements, low,
# width, guard) lets bits low to low + width - 1 of each element of an array
# differ while the guard bit of that element is low. The proof is
# ("induction", depth) for k-induction, ("pdr",) for abc pdr or ("bmc",
# depth) for a bounded check with abc bmc3.
#
# m24 changes the reset value of armed_bank_q, which cq_cfg shows as
# pending_bank on the arming interface. cq_ingress reads it only in a claim,
# so the miter holds cq_cfg and cq_ingress joined as in cq_top and compares
# every other port. armed_bank_q is equal in both copies whenever the arming
# state is not IDLE (0).
#
# m41 changes halve_accept of cq_uf_bank, a port that cq_uf connects only
# to the checker, so the miter holds cq_uf.
#
# m67 sets the diagonal of the age matrix of cq_uf_schedule, which the
# hand-off and bank arbiters never read since they compare each pair once.
#
# m71 reads one entry past a packed array. That read returns x, and an if
# whose condition is x takes its else branch, as a zero does. The proof holds
# for that reading, not for a synthesis tool free to pick any value.
#
# m92 sets join_tail at reset, and the empty join collector clears it in the
# first cycle after reset.
#
# m119 sets to_top_q at reset. Reset also sets segment_fresh, which makes the
# window top count start from the window of the bank, and the first accepted
# round writes to_top_q, so the reset value is never read.
#
# m110 ties the hint of the peel port to ones instead of zeros. The entries
# of the peel port store it with hint_valid low, and every read of a hint is
# qualified by hint_valid. The assignment and the commit stage read the
# whole request, so they stay in the miter. At MAX_DISTANCE 5 an entry holds
# the 7-bit hint in its low bits and hint_valid above it.
MITERS = {
    "m24": ("cfg_ingress", [], [], [("state", "u_cfg.armed_bank_q", "u_cfg.arm_state_q", 0)], ("induction", 3)),
    "m41": ("uf", UF_CUTS, [], [], ("induction", 1)),
    "m67": ("uf_schedule", [], [], [], ("induction", 1)),
    "m71": ("uf", UF_CUTS + ["cq_uf_bank"], [], [], ("induction", 1)),
    "m48": ("peel_reverse", [], ["recent_q"], [], ("induction", 8)),
    "m92": ("grow", [], [], [("settled", "join_tail", 1)], ("induction", 4)),
    "m119": ("cfg_ingress", [], [], [("state", "u_ingress.to_top_q", "u_ingress.segment_fresh", 1)],
             ("induction", 3)),
    "m110": ("uf", ["cq_uf_walker", "cq_uf_side", "cq_uf_schedule", "cq_uf_bank"], [],
             [("field", "entry_req", 16, 0, 7, 7)], ("induction", 1)),
}

MITER_FLAGS = "--allow-toplevel-iface-ports --no-synthesis-define -D CQ_MAX_DISTANCE=5 --best-effort-hierarchy"

# =============================================================================
# Benches
# =============================================================================
# A test column names a bench and, after a colon, the one test that kills
# the row: top_d5:TEST, unit_uf:TEST, unit_engine:PART:TEST,
# unit_engine_d5:PART:TEST or unit_support:support_random. A bench name alone
# runs every test of the bench until the first failure.
#
# unit_engine_d5 is the engine bench built at d = 5, which costs a fraction
# of the d = 17 build and runs only the tests that fit that size. A row is
# run there whenever one of those tests kills it, and keeps a d = 17 test
# only where none does.
#
# Every bench is built once from a clean copy before any row, with the same
# flags and the same layout under its copy, so that a row finds the C++ of
# every unchanged file in the compiler cache. The clean build also runs each
# named test once, which must pass, so that a kill comes from the mutant and
# not from the build flags or the random start state.
BUILDS = {
    "top_d5": "build/tb_d5/Vcq_top",
    "unit_uf": "build/unit_uf/Vuf_wrap",
    "unit_engine": "build/unit_engine/Vengine_wrap",
    "unit_engine_events": "build/unit_engine_events/Vengine_wrap",
    "unit_engine_d5": "build/unit_engine_d5/Vengine_wrap",
    "unit_support": "build/unit_support/Vsupport_tb",
}

# Cost order of the builds, for the start order of the run
BUILD_COST = {"unit_engine": 4, "unit_engine_events": 4, "top_d5": 3, "unit_engine_d5": 2, "unit_uf": 2,
              "unit_support": 1}


def split_test(test):
    """Returns the build and the test name of a test column."""
    bench, _, name = test.partition(":")
    if bench == "unit_engine" and name.startswith("events:"):
        return "unit_engine_events", name
    if bench == "unit_engine" and not name:
        return "unit_engine", ""
    return bench, name


def builds_of(test):
    build, name = split_test(test)
    if build == "unit_engine" and not name:
        return ["unit_engine", "unit_engine_events"]
    return [build]


# =============================================================================
# Table
# =============================================================================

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
    seed_file = os.path.join(WORK, "seed.bin")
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


# Code lines of rtl/units at a revision, compared without spacing, so that a
# line moved into another file or module or formatted anew does not count as new
def lines_at(revision):
    listing = subprocess.run(["git", "ls-tree", "--name-only", f"{revision}:rtl/units"], cwd=ROOT,
                             capture_output=True, text=True, check=True).stdout.split()
    known = set()
    for name in listing:
        if name.endswith(".sv"):
            text = subprocess.run(["git", "show", f"{revision}:rtl/units/{name}"], cwd=ROOT,
                                  capture_output=True, text=True, check=True).stdout
            known.update(re.sub(r"\s+", "", line.split("//")[0]) for line in text.splitlines())
    return known


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates(args.only) if (c[0], str(c[1])) not in taken]
    if args.since:
        known = lines_at(args.since)
        pool = [c for c in pool if re.sub(r"\s+", "", c[2]) not in known]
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


# =============================================================================
# Copies and measured runs
# =============================================================================

def make_copy(target):
    if os.path.exists(target):
        shutil.rmtree(target)
    for folder in ("rtl", "dv", "sw"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(target, folder))


def loose(text):
    """Pattern of a code text that matches it whatever its spacing."""
    return re.compile(r"\s*".join(re.escape(char) for char in text if not char.isspace()))


def apply(row, target):
    make_copy(target)
    path = os.path.join(target, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1

    # The formatter may change the spacing of a row's text, and edits above a
    # row move its line, so the nearest line with the text is the row's line
    # when no other lies as near
    pattern = loose(row["old"])
    if index >= len(lines) or not pattern.search(lines[index]):
        found = sorted((abs(number - index), number) for number, text in enumerate(lines)
                       if pattern.search(text))
        if not found or (len(found) > 1 and found[0][0] == found[1][0]):
            return False
        index = found[0][1]
    match = pattern.search(lines[index])
    lines[index] = lines[index][:match.start()] + row["new"] + lines[index][match.end():]
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def measured(command, log, limit=None, cwd=None, env=None):
    """Runs a command to a log. Returns its status (None past the wall-clock
    limit) and the CPU seconds of the command and all its children."""
    with open(log, "w") as handle:
        try:
            process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd, env=env,
                                       start_new_session=True)
        except OSError as error:
            handle.write(f"{error}\n")
            return 127, 0.0
    expired = threading.Event()

    # The whole session is stopped, because eqy and the benches leave their
    # make and solver children behind otherwise
    def stop():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGTERM)
        except ProcessLookupError:
            pass

    timer = threading.Timer(limit, stop) if limit else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    if timer:
        timer.cancel()
    return (None if expired.is_set() else process.returncode), usage.ru_utime + usage.ru_stime


class Outcome:
    def __init__(self, result, seconds=0.0, cpu=0.0, detail=""):
        self.result = result
        self.seconds = seconds
        self.cpu = cpu
        self.detail = detail


# =============================================================================
# eqy proofs
# =============================================================================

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


def prove_eqy(row, target):
    config = os.path.join(target, "proof.eqy")
    with open(config, "w") as handle:
        handle.write(eqy_config(row, target))
    log = os.path.join(target, "proof.log")
    command = ["eqy", "-f", "-j", str(PROOF_WORKERS), "-d", os.path.join(target, "eqy"), config]
    status, cpu = measured(command, log, PROOF_TIME_LIMIT)
    if status is None:
        return "TIMEOUT", cpu, f"eqy past {PROOF_TIME_LIMIT} s"
    with open(log) as handle:
        passed = "DONE (PASS, rc=0)" in handle.read()
    return ("PROVED" if status == 0 and passed else "UNPROVED"), cpu, "eqy"


# =============================================================================
# Miter proofs
# =============================================================================

def miter_script(row, target):
    unit, cuts = MITERS[row["id"]][:2]
    top, files = MITER_UNITS[unit]
    lines = []
    for side, base in (("gold", ROOT), ("gate", target)):
        sources = " ".join(os.path.join(base, name) for name in files)
        lines += [f"read_slang {MITER_FLAGS} {sources} --top {top}",
                  f"hierarchy -top {top}",
                  "proc"]
        lines += [f"blackbox {name}*" for name in CUT_MODULES + cuts]
        lines += ["flatten", "memory_map", "opt_clean", "setundef -zero -undriven",
                  f"rename {top} {side}", f"design -stash {side}"]
    lines += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              "design -copy-from gold =A:blackbox",
              "miter -equiv -flatten gold gate miter",
              "hierarchy -top miter", "opt_clean",
              f"write_rtlil {os.path.join(target, 'miter_raw.il')}", ""]
    return "\n".join(lines)


def rtlil_binary(kind, name, a, b, y, width_a=1, width_b=1):
    return (f"  cell ${kind} \\{name}\n    parameter \\A_SIGNED 0\n    parameter \\B_SIGNED 0\n"
            f"    parameter \\A_WIDTH {width_a}\n    parameter \\B_WIDTH {width_b}\n"
            f"    parameter \\Y_WIDTH 1\n    connect \\A {a}\n    connect \\B {b}\n"
            f"    connect \\Y {y}\n  end\n")


def rtlil_unary(kind, name, a, y, width=1):
    return (f"  cell ${kind} \\{name}\n    parameter \\A_SIGNED 0\n    parameter \\A_WIDTH {width}\n"
            f"    parameter \\Y_WIDTH 1\n    connect \\A {a}\n    connect \\Y {y}\n  end\n")


def register_name(signal_text):
    """\\gold.u_cfg.armed_bank_q [3:0] -> u_cfg.armed_bank_q"""
    return signal_text.split(" ")[0][len("\\gold."):]


def settled_counter(index, cycles):
    """Cycles since the last reset, held at its limit. Drives
    cq_relation_<index>_off while fewer than the given cycles have passed."""
    width = max(1, cycles.bit_length())
    name = f"cq_relation_{index}"
    limit = f"{width}'" + format(cycles, f"0{width}b")
    zero = f"{width}'" + "0" * width
    return (f"  wire width {width} \\{name}_count\n  wire width {width} \\{name}_plus\n"
            f"  wire width {width} \\{name}_held\n  wire width {width} \\{name}_next\n"
            f"  wire \\{name}_done\n"
            f"  cell $add \\{name}_add\n    parameter \\A_SIGNED 0\n    parameter \\B_SIGNED 0\n"
            f"    parameter \\A_WIDTH {width}\n    parameter \\B_WIDTH 1\n    parameter \\Y_WIDTH {width}\n"
            f"    connect \\A \\{name}_count\n    connect \\B 1'1\n    connect \\Y \\{name}_plus\n  end\n"
            + rtlil_binary("eq", f"{name}_limit", f"\\{name}_count", limit, f"\\{name}_done", width, width)
            + f"  cell $mux \\{name}_hold\n    parameter \\WIDTH {width}\n"
            f"    connect \\A \\{name}_plus\n    connect \\B \\{name}_count\n"
            f"    connect \\S \\{name}_done\n    connect \\Y \\{name}_held\n  end\n"
            f"  cell $mux \\{name}_reset\n    parameter \\WIDTH {width}\n"
            f"    connect \\A {zero}\n    connect \\B \\{name}_held\n"
            f"    connect \\S \\in_rst_n\n    connect \\Y \\{name}_next\n  end\n"
            f"  cell $dff \\{name}_counter\n    parameter \\CLK_POLARITY 1\n    parameter \\WIDTH {width}\n"
            f"    connect \\CLK \\in_clk\n    connect \\D \\{name}_next\n"
            f"    connect \\Q \\{name}_count\n  end\n"
            + rtlil_unary("logic_not", f"{name}_early", f"\\{name}_done", f"\\{name}_off"))


def field_relation(index, relation, text):
    """Drives cq_relation_<index>_ok for a field relation. The register is an
    array of equal elements, and the field bits of an element may differ
    while the guard bit of the element is low in the original copy."""
    _, register, elements, low, width, guard = relation
    match = re.search(r"wire width (\d+) \\gold\.%s\n" % re.escape(register), text)
    if match is None:
        raise ValueError(f"relation on {register} names no wire")
    total = int(match.group(1))
    if total % elements or low + width > total // elements or guard >= total // elements:
        raise ValueError(f"relation on {register} does not fit {elements} elements of {total} bits")
    size = total // elements
    gold, gate = f"\\gold.{register}", f"\\gate.{register}"
    name = f"cq_relation_{index}"

    def bits(wire, picks):
        return "{ " + " ".join(f"{wire} [{bit}]" for bit in reversed(picks)) + " }"

    fixed = [bit for bit in range(total) if not low <= bit % size < low + width]
    cells = f"  wire \\{name}_fixed\n  wire width {elements} \\{name}_part\n  wire \\{name}_ok\n"
    cells += rtlil_binary("eq", f"{name}_fixed_eq", bits(gold, fixed), bits(gate, fixed), f"\\{name}_fixed",
                          len(fixed), len(fixed))
    for element in range(elements):
        base = element * size
        field = list(range(base + low, base + low + width))
        cells += f"  wire \\{name}_same_{element}\n  wire \\{name}_off_{element}\n"
        cells += rtlil_binary("eq", f"{name}_eq_{element}", bits(gold, field), bits(gate, field),
                              f"\\{name}_same_{element}", width, width)
        cells += rtlil_unary("logic_not", f"{name}_guard_{element}", f"{gold} [{base + guard}]",
                             f"\\{name}_off_{element}")
        cells += rtlil_binary("logic_or", f"{name}_or_{element}", f"\\{name}_off_{element}",
                              f"\\{name}_same_{element}", f"\\{name}_part [{element}]")
    cells += (f"  cell $reduce_and \\{name}_all\n    parameter \\A_SIGNED 0\n"
              f"    parameter \\A_WIDTH {elements + 1}\n    parameter \\Y_WIDTH 1\n"
              f"    connect \\A {{ \\{name}_fixed \\{name}_part }}\n    connect \\Y \\{name}_ok\n  end\n")
    return cells


def miter_checks(row, text):
    """Adds the start state, the cut RAMs and the one assertion to the raw
    miter. Returns the new text or raises ValueError."""
    _, _, free, relations, _ = MITERS[row["id"]]
    gate_of = lambda name: name.replace("\\gold.", "\\gate.", 1)

    # Ports of the cut modules
    ports = {}
    for module in re.finditer(r"module (\S+)\n(.*?)\nend\n", text, re.S):
        for wire in re.finditer(r"wire (?:width (\d+) )?(input|output) \d+ (\S+)", module.group(2)):
            ports.setdefault(module.group(1), {})[wire.group(3)] = (wire.group(2), int(wire.group(1) or 1))
    cut_types = {name for name in ports if name != "\\miter"}

    # Cells of the miter: registers by output, cut RAMs by name
    gold_registers = {}
    gate_registers = set()
    cut_cells = {}
    for cell in re.finditer(r"  cell (\S+) (\S+)\n(.*?)\n  end\n", text, re.S):
        kind, name, body = cell.groups()
        if kind in cut_types:
            cut_cells[name] = (kind, dict(re.findall(r"connect (\S+) (.+)", body)), cell.group(0))
            continue
        output = re.search(r"connect \\Q (.+)", body)
        if output is None:
            continue
        if "dff" not in kind and kind not in ("$ff", "$dlatch"):
            raise ValueError(f"state cell of type {kind}")
        if kind == "$dlatch":
            raise ValueError("latch in the unit")
        width = int(re.search(r"parameter \\WIDTH (\d+)", body).group(1))
        signal_text = output.group(1)
        if signal_text.startswith("\\gold."):
            gold_registers[signal_text] = width
        elif signal_text.startswith("\\gate."):
            gate_registers.add(signal_text)
        else:
            raise ValueError(f"register {signal_text} in neither copy")
    if set(map(gate_of, gold_registers)) != gate_registers:
        raise ValueError("the registers of the two copies differ")
    missing = [name for name in free if not any(register_name(g) == name for g in gold_registers)]
    if missing:
        raise ValueError(f"no register {', '.join(missing)}")

    cells = ""
    checks = []

    # cut RAMs
    for name, (kind, connections, whole) in sorted(cut_cells.items()):
        if not name.startswith("\\gold."):
            continue
        peer_kind, peer_connections, peer_whole = cut_cells[gate_of(name)]
        text = text.replace(whole, "").replace(peer_whole, "")
        for port, signal_text in sorted(connections.items()):
            direction, width = ports[kind][port]
            label = re.sub(r"[^A-Za-z0-9_]", "_", name[len("\\gold."):] + port[1:])
            if direction == "output":
                cells += (f"  cell $anyseq \\cq_read_{label}\n    parameter \\WIDTH {width}\n"
                          f"    connect \\Y {signal_text}\n  end\n")
                cells += f"  connect {peer_connections[port]} {signal_text}\n"
            else:
                cells += f"  wire \\cq_port_{label}\n"
                cells += rtlil_binary("eq", f"cq_port_{label}_eq", signal_text, peer_connections[port],
                                      f"\\cq_port_{label}", width, width)
                checks.append(f"\\cq_port_{label}")
    for kind in cut_types:
        text = re.sub(r"(attribute [^\n]*\n)*module %s\n.*?\nend\n" % re.escape(kind), "", text, flags=re.S)

    # start state
    golds = sorted(gold_registers)
    total = sum(gold_registers.values())
    cells += "".join(f"  wire \\cq_{name}\n" for name in
                     ("first", "same_start", "in_reset", "start_ok", "later", "start_assumed"))
    cells += "  cell $initstate \\cq_initstate\n    connect \\Y \\cq_first\n  end\n"
    if golds:
        cells += rtlil_binary("eq", "cq_start_eq", "{ " + " ".join(golds) + " }",
                              "{ " + " ".join(map(gate_of, golds)) + " }", "\\cq_same_start", total, total)
    else:
        cells += "  connect \\cq_same_start 1'1\n"
    # A unit without a reset port starts from the shared state alone
    if re.search(r"wire input \d+ \\in_rst_n\n", text):
        cells += rtlil_unary("logic_not", "cq_reset_low", "\\in_rst_n", "\\cq_in_reset")
    elif relations:
        raise ValueError("relation in a unit without rst_n")
    else:
        cells += "  connect \\cq_in_reset 1'1\n"
    cells += rtlil_binary("logic_and", "cq_start", "\\cq_same_start", "\\cq_in_reset", "\\cq_start_ok")
    cells += rtlil_unary("logic_not", "cq_not_first", "\\cq_first", "\\cq_later")
    cells += rtlil_binary("logic_or", "cq_start_or", "\\cq_later", "\\cq_start_ok", "\\cq_start_assumed")
    cells += "  cell $assume \\cq_start_state\n    connect \\A \\cq_start_assumed\n    connect \\EN 1'1\n  end\n"

    # registers
    related = {relation[1] for relation in relations}
    for index, signal_text in enumerate(golds):
        if register_name(signal_text) in free or register_name(signal_text) in related:
            continue
        width = gold_registers[signal_text]
        cells += f"  wire \\cq_register_{index}\n"
        cells += rtlil_binary("eq", f"cq_register_{index}_eq", signal_text, gate_of(signal_text),
                              f"\\cq_register_{index}", width, width)
        checks.append(f"\\cq_register_{index}")
    for index, relation in enumerate(relations):
        if relation[0] == "field":
            cells += field_relation(index, relation, text)
            checks.append(f"\\cq_relation_{index}_ok")
            continue
        register = [g for g in golds if register_name(g) == relation[1]]
        if len(register) != 1:
            raise ValueError(f"relation on {relation[1]} names no single register")
        width = gold_registers[register[0]]
        cells += "".join(f"  wire \\cq_relation_{index}_{part}\n" for part in ("same", "off", "ok"))
        cells += rtlil_binary("eq", f"cq_relation_{index}_eq", register[0], gate_of(register[0]),
                              f"\\cq_relation_{index}_same", width, width)
        if relation[0] == "state":
            state_register = [g for g in golds if register_name(g) == relation[2]]
            if len(state_register) != 1:
                raise ValueError(f"relation state {relation[2]} names no single register")
            state_width = gold_registers[state_register[0]]
            constant = f"{state_width}'" + format(relation[3], f"0{state_width}b")
            cells += rtlil_binary("eq", f"cq_relation_{index}_state", state_register[0], constant,
                                  f"\\cq_relation_{index}_off", state_width, state_width)
        else:
            cells += settled_counter(index, relation[2])
        cells += rtlil_binary("logic_or", f"cq_relation_{index}_or", f"\\cq_relation_{index}_off",
                              f"\\cq_relation_{index}_same", f"\\cq_relation_{index}_ok")
        checks.append(f"\\cq_relation_{index}_ok")

    # one assertion
    cells += "  wire \\cq_outputs_equal\n  wire \\cq_all_equal\n"
    cells += rtlil_unary("logic_not", "cq_no_trigger", "\\trigger", "\\cq_outputs_equal")
    every = ["\\cq_outputs_equal"] + checks
    cells += (f"  cell $reduce_and \\cq_every\n    parameter \\A_SIGNED 0\n    parameter \\A_WIDTH {len(every)}\n"
              f"    parameter \\Y_WIDTH 1\n    connect \\A {{ {' '.join(every)} }}\n"
              f"    connect \\Y \\cq_all_equal\n  end\n")
    cells += "  cell $assert \\cq_equal\n    connect \\A \\cq_all_equal\n    connect \\EN 1'1\n  end\n"

    start = text.index("module \\miter")
    end = text.index("\nend\n", start)
    return text[:end] + "\n" + cells + text[end:]


def miter_sby(row):
    method = MITERS[row["id"]][4]
    if method[0] == "induction":
        options, engine = f"mode prove\ndepth {method[1]}", "smtbmc bitwuzla"
    elif method[0] == "pdr":
        options, engine = "mode prove", "abc pdr"
    else:
        options, engine = f"mode bmc\ndepth {method[1]}", "abc bmc3"
    return (f"[options]\n{options}\n\n[engines]\n{engine}\n\n[script]\nread_rtlil miter.il\n"
            f"prep -top miter\n\n[files]\nmiter.il\n")


def method_text(row):
    method = MITERS[row["id"]][4]
    return {"induction": f"miter, k-induction depth {method[-1]}", "pdr": "miter, abc pdr",
            "bmc": f"miter, bounded depth {method[-1]}"}[method[0]]


def prove_miter(row, target):
    script = os.path.join(target, "miter.ys")
    with open(script, "w") as handle:
        handle.write(miter_script(row, target))
    status, cpu = measured(["yosys", "-q", "-l", os.path.join(target, "miter_yosys.log"), script],
                           os.path.join(target, "miter_read.log"), PROOF_TIME_LIMIT)
    if status != 0:
        return "UNPROVED", cpu, "the miter did not build"
    try:
        with open(os.path.join(target, "miter_raw.il")) as handle:
            text = miter_checks(row, handle.read())
    except ValueError as error:
        return "UNPROVED", cpu, f"miter: {error}"
    with open(os.path.join(target, "miter.il"), "w") as handle:
        handle.write(text)
    with open(os.path.join(target, "miter.sby"), "w") as handle:
        handle.write(miter_sby(row))
    status, proof_cpu = measured(["sby", "-f", "miter.sby"], os.path.join(target, "proof.log"),
                                 PROOF_TIME_LIMIT, cwd=target)
    cpu += proof_cpu
    if status is None:
        return "TIMEOUT", cpu, f"{method_text(row)} past {PROOF_TIME_LIMIT} s"
    with open(os.path.join(target, "proof.log")) as handle:
        log = handle.read()
    if status == 0 and "DONE (PASS, rc=0)" in log:
        return "PROVED", cpu, method_text(row)
    if "DONE (FAIL" in log:
        return "DIFFERS", cpu, f"{method_text(row)}, the copies differ (trace in {target}/miter)"
    return "UNPROVED", cpu, method_text(row)


# =============================================================================
# Simulation rows
# =============================================================================

def build_bench(copy, build):
    status, cpu = measured([RUN_ONE, "build", copy, build], os.path.join(copy, f"run_one_{build}.log"))
    return status == 0, cpu


def run_test(copy, test, log_name):
    status, cpu = measured([RUN_ONE, "test", copy, test], os.path.join(copy, log_name))
    outcome = {0: "SURVIVED", 1: "KILLED", 3: "NOBUILD", 4: "TIMEOUT"}.get(status, "ERROR")
    return outcome, cpu


def tidy(target):
    """Keeps the logs of a finished row and removes its copy and builds.

    A copy with its builds takes 0.2 to 0.9 GB, so a run that kept all of
    them would need tens of GB of disk.
    """
    if not os.path.isdir(target):
        return
    for name in os.listdir(target):
        path = os.path.join(target, name)
        if os.path.isdir(path) and name != "miter":
            shutil.rmtree(path, ignore_errors=True)
        elif os.path.isfile(path) and not name.endswith((".log", ".eqy", ".sby", ".ys")):
            os.remove(path)


def run_row(row, clean):
    target = os.path.join(WORK, row["id"])
    start = time.time()
    cpu = 0.0
    try:
        if not apply(row, target):
            return Outcome("GONE", time.time() - start)
        if row["enabled"] in ("equivalent", "waived") and row["id"] in MITERS:
            result, cpu, detail = prove_miter(row, target)
            return Outcome(result, time.time() - start, cpu, detail)
        # A waived row without a miter rests on the reason in its note, which
        # names the proofs of make formal that it relies on, so it is not run
        if row["enabled"] == "waived":
            return Outcome("WAIVED", time.time() - start, 0.0, "not run, the note gives the reason")
        if row["enabled"] == "equivalent":
            if row["id"] not in PROOFS:
                return Outcome("UNPROVED", time.time() - start, 0.0, "no proof for the row")
            result, cpu, detail = prove_eqy(row, target)
            return Outcome(result, time.time() - start, cpu, detail)

        # The clean build of the bench must be there and pass the test first
        for build in builds_of(row["test"]):
            if not clean[build].result():
                return Outcome("NOCLEAN", time.time() - start, 0.0, f"clean build {build} failed")
        for build in builds_of(row["test"]):
            built, build_cpu = build_bench(target, build)
            cpu += build_cpu
            if not built:
                return Outcome("NOBUILD", time.time() - start, cpu, build)
        result, test_cpu = run_test(target, row["test"], "test_run.log")
        return Outcome(result, time.time() - start, cpu + test_cpu)
    finally:
        tidy(target)


def clean_build(build, lock, problems):
    """Builds one bench in the clean copy. Returns whether it built."""
    copy = os.path.join(WORK, "clean")
    start = time.time()
    built, cpu = build_bench(copy, build)
    with lock:
        if not built:
            problems.append(f"clean build {build}")
        print(f"{'BUILT' if built else 'NOBUILD'} clean {build} ({time.time() - start:.0f} s, cpu {cpu:.0f} s)",
              flush=True)
    return built


def control(test, built, lock, problems):
    """Runs one named test on the clean build, where it must pass."""
    copy = os.path.join(WORK, "clean")
    if not all(built[build].result() for build in builds_of(test)):
        return
    start = time.time()
    log_name = "control_" + re.sub(r"[^A-Za-z0-9_]", "_", test) + ".log"
    result, cpu = run_test(copy, test, log_name)
    with lock:
        if result != "SURVIVED":
            problems.append(f"control {test}")
        print(f"{'PASS' if result == 'SURVIVED' else 'FAIL'} control {test} ({time.time() - start:.0f} s, "
              f"cpu {cpu:.0f} s)", flush=True)


# =============================================================================
# Run
# =============================================================================

ENABLED = ("yes", "equivalent", "waived", "known")


def is_proof(row):
    return (row["enabled"] == "equivalent") or (row["enabled"] == "waived" and row["id"] in MITERS)


def run(args):
    started = time.time()
    rows = [row for row in read_table() if row["enabled"] in ENABLED]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("FAIL no enabled mutant rows")
        return 1
    os.makedirs(WORK, exist_ok=True)
    lock = threading.Lock()
    problems = []

    # Clean builds of every bench that a simulation row needs, longest first
    simulated = [row for row in rows if not is_proof(row)]
    builds = sorted({build for row in simulated for build in builds_of(row["test"])},
                    key=lambda build: -BUILD_COST[build])
    named_tests = sorted({row["test"] for row in simulated if split_test(row["test"])[1]})
    if simulated:
        make_copy(os.path.join(WORK, "clean"))

    # Proofs and rows expected to survive run their whole test or proof, so
    # they start early and do not end the run alone. Results are still
    # printed in table order.
    long_rows = [row for row in rows if is_proof(row) or row["enabled"] in ("waived", "known")]
    short_rows = [row for row in rows if row not in long_rows]
    short_rows.sort(key=lambda row: -BUILD_COST[builds_of(row["test"])[0]])

    counts = {name: 0 for name in ("KILLED", "PROVED", "SURVIVED", "UNPROVED", "DIFFERS", "WAIVED", "KNOWN",
                                   "NOBUILD", "NOCLEAN", "GONE", "TIMEOUT", "ERROR")}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        clean = {build: pool.submit(clean_build, build, lock, problems) for build in builds}
        futures = {row["id"]: pool.submit(run_row, row, clean) for row in long_rows}
        controls = [pool.submit(control, test, clean, lock, problems) for test in named_tests]
        futures.update({row["id"]: pool.submit(run_row, row, clean) for row in short_rows})
        for row in rows:
            outcome = futures[row["id"]].result()
            result = outcome.result
            # A waived row without a proof is an equivalent mutant with its
            # reason in the note. A known row survived when it was drawn, or
            # after a change of the design, and is a listed known issue until
            # a test kills it.
            if result == "SURVIVED" and row["enabled"] == "waived":
                result = "WAIVED"
            if result == "SURVIVED" and row["enabled"] == "known":
                result = "KNOWN"
            counts[result] += 1
            detail = f", {outcome.detail}" if outcome.detail else ""
            with lock:
                print(f"{result} {row['id']} {row['unit']} {row['file']}:{row['line']} "
                      f"'{row['old']}' -> '{row['new']}' ({row['test']}{detail}; "
                      f"{outcome.seconds:.0f} s, cpu {outcome.cpu:.0f} s)", flush=True)
        for future in controls:
            future.result()

    print(f"mutants: {counts['KILLED']} killed, {counts['PROVED']} proved equivalent, "
          f"{counts['SURVIVED']} survived, {counts['UNPROVED']} not proved, "
          f"{counts['DIFFERS']} not equivalent, "
          f"{counts['WAIVED']} waived, {counts['KNOWN']} known survivors, "
          f"{counts['NOBUILD'] + counts['NOCLEAN']} did not build, {counts['GONE']} lines gone, "
          f"{counts['TIMEOUT']} timed out, {counts['ERROR']} ended without a result")
    known = [row["id"] for row in rows if row["enabled"] == "known"]
    if known:
        print(f"known survivors: {' '.join(known)}")
    if problems:
        print(f"clean copy failed: {', '.join(problems)}")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime
    print(f"mutants cpu: {usage.ru_utime:.0f} s user, {usage.ru_stime:.0f} s system, "
          f"{cpu / 60:.1f} core-minutes in {time.time() - started:.0f} s")
    failed = (counts["SURVIVED"] + counts["UNPROVED"] + counts["DIFFERS"] + counts["NOBUILD"]
              + counts["NOCLEAN"] + counts["GONE"] + counts["TIMEOUT"] + counts["ERROR"] + len(problems))
    passed = counts["KILLED"] + counts["PROVED"] + counts["WAIVED"]
    print(f"{passed} passed, {failed} failed, {counts['KNOWN']} known survivors")
    return 0 if failed == 0 else 1


# =============================================================================
# Pick
# =============================================================================
# The tests of a bench and their cost on the clean build, measured once and
# kept in build/mutants/costs. The top-level build lists its tests, the
# others print a PASS line for each test of a whole run.

# Top-level tests of the reduced build listed as known failures, which fail
# on the clean design and so cannot tell a mutant apart
def known_top_d5():
    with open(os.path.join(ROOT, "dv", "tests", "known_failures.txt")) as handle:
        names = [line.split()[0] for line in handle if line.strip() and not line.startswith("#")]
    return {name[len("d5_"):] for name in names if name.startswith("d5_")}


def bench_tests(build, copy):
    binary = os.path.join(copy, BUILDS[build])
    if build == "top_d5":
        known = known_top_d5()
        return [f"top_d5:{name}" for name in
                subprocess.run([binary, "+list"], capture_output=True, text=True, check=True).stdout.split()
                if name not in known]
    if build == "unit_support":
        return ["unit_support:support_random"]
    bench = "unit_engine" if build in ("unit_engine", "unit_engine_events") else build
    measured([RUN_ONE, "test", copy, bench], os.path.join(copy, f"whole_{build}.log"))

    # run_one.sh keeps the output of the bench in a log of its own
    with open(os.path.join(copy, f"test_{bench}.log")) as handle:
        names = re.findall(r"^PASS (\w+)", handle.read(), re.M)
    if bench == "unit_uf":
        return [f"unit_uf:{name}" for name in names]
    parts = dict(re.findall(r'\{"(\w+)",\s*"(\w+)"\}', open(os.path.join(
        ROOT, "dv", "unit", "engine", "engine_tb.cpp")).read()))
    return [f"{bench}:{parts[name]}:{name}" for name in names if name in parts]


def test_costs(build, copy):
    folder = os.path.join(WORK, "costs")
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, f"{build}.tsv")
    if os.path.exists(path):
        with open(path) as handle:
            return [(line.split("\t")[0], float(line.split("\t")[1])) for line in handle if line.strip()]
    costs = []
    for test in bench_tests(build, copy):
        result, cpu = run_test(copy, test, "cost.log")
        if result != "SURVIVED":
            raise SystemExit(f"{test} does not pass on the clean build")
        costs.append((test, cpu))
    costs.sort(key=lambda entry: entry[1])
    with open(path, "w") as handle:
        handle.writelines(f"{test}\t{cost:.2f}\n" for test, cost in costs)
    return costs


def pick_row(row, costs, bench):
    target = os.path.join(WORK, row["id"])
    try:
        if not apply(row, target):
            return row, None, "line gone"
        built_now = set()
        for test, cost in costs:
            for build in builds_of(test):
                if build not in built_now:
                    built, _ = build_bench(target, build)
                    if not built:
                        return row, None, f"{build} did not build"
                    built_now.add(build)
            result, _ = run_test(target, test, "pick.log")
            if result == "KILLED":
                return row, test, f"{cost:.1f} s on the clean build"
            if result not in ("SURVIVED",):
                return row, None, f"{test} ended {result}"
        return row, None, f"no test of {bench} kills it"
    finally:
        tidy(target)


def pick(args):
    rows = read_table()
    chosen = [row for row in rows if row["enabled"] == "yes" and (
        row["id"] in args.ids if args.ids else ":" not in row["test"])]
    if not chosen:
        print("no rows to pick")
        return 0
    copy = os.path.join(WORK, "clean")
    make_copy(copy)
    def bench_of(row):
        return args.bench or row["test"].split(":")[0]

    benches = sorted({bench_of(row) for row in chosen})
    costs = {}
    for bench in benches:
        # The events part has a build of its own and one test, which is
        # named by hand where no other test kills a row
        builds = [bench]
        for build in builds:
            if not build_bench(copy, build)[0]:
                raise SystemExit(f"clean build {build} failed")
        costs[bench] = [entry for build in builds for entry in test_costs(build, copy)]
        costs[bench].sort(key=lambda entry: entry[1])
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: pick_row(row, costs[bench_of(row)], bench_of(row)), chosen))
    for row, test, detail in results:
        print(f"{row['id']} {test or 'NONE'} ({detail})", flush=True)
        if test and args.write:
            row["test"] = test
    if args.write:
        write_table(rows)
    return 0 if all(test for _, test, _ in results) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=2026)
    draw_parser.add_argument("--only", nargs="*", help="file name prefixes under rtl/units")
    draw_parser.add_argument("--since", help="only lines that are new or changed since this git revision")
    for name in ("run", "pick"):
        command_parser = sub.add_parser(name)
        command_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) * 3 // 8))
        command_parser.add_argument("--ids", nargs="*", help="these rows only")
        if name == "pick":
            command_parser.add_argument("--write", action="store_true", help="set the test column")
            command_parser.add_argument("--bench", help="try the tests of this bench instead of the row's own")
    args = parser.parse_args()
    if args.command == "draw":
        args.default_test = {"uf": "unit_uf", "graph": "unit_engine",
                             "grow": "unit_engine", "peel": "unit_engine"}
        draw(args)
        return 0
    if args.command == "pick":
        return pick(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
