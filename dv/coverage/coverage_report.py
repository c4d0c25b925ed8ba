#!/usr/bin/env python3
# =============================================================================
# coverage_report.py  Line, branch and cover point summary
# =============================================================================

import argparse
import math
import os
import re
import sys
from collections import defaultdict

# Verilator counts the statements of processes and the decisions of
# functions. A shipped file without either has nothing to count.
PROCESS = re.compile(r"\b(always|always_ff|always_comb|always_latch|initial|final)\b")
SUBROUTINE = re.compile(r"\b(function|task)\b(.*?)\bend(function|task)\b", re.DOTALL)
DECISION = re.compile(r"\b(if|case|casez|casex)\b|\?")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)
STRING = re.compile(r'"(?:\\.|[^"\\])*"')
# Verilator's line points name the lines of a statement block; its branch
# points and the case items of the line points are the arms of a decision
KINDS = {
    "line": {"block", "if", "else", "elsif", "case"},
    "branch": {"if", "else", "cond_then", "cond_else"},
}
COVER_LABEL = re.compile(r"^\s*(cover_[A-Za-z0-9_]+)\s*:\s*$")
LINE_SPEC = re.compile(r"^(\d+)(?:-(\d+))?$")
RECORD = re.compile(r"^C '(.*)' (\d+)$")
REGIONS_SHOWN = 15
# A reason is a sentence, not a placeholder
MIN_REASON_WORDS = 3
# The top-level runs and the engine bench drive the units as cq_top does. The
# root table bench sends traffic that the engine never sends, so a point hit
# there alone counts only as a listed bench point.
PRODUCT_BENCHES = {"top", "unit_engine"}

# Exit codes: a miss is a result, a failure means the figures cannot be trusted
EXIT_MISS = 1
EXIT_FAILURE = 2


class CoverageError(Exception):
    pass


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def parse_lines(text):
    lines = set()
    for item in text.split(","):
        match = LINE_SPEC.match(item.strip())
        if not match:
            raise CoverageError(f"unreadable line list '{text}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def relative_path(root, path):
    # Bench files are named relative to their own build folder, so only files
    # that are counted are checked for existence
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return os.path.normpath(path)


def check_exists(root, path):
    if not os.path.isfile(os.path.join(root, path)):
        raise CoverageError(f"coverage names a file that does not exist: {path}")


def read_points(path, root):
    """Points keyed by (file, line, column, kind), counts summed over instances and runs."""
    points = {}
    with open(path, encoding="utf-8", errors="strict") as handle:
        header = handle.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            raise CoverageError(f"{path}: unknown header '{header}'")
        for number, raw in enumerate(handle, start=2):
            text = raw.rstrip("\n")
            if not text:
                continue
            match = RECORD.match(text)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line")
            fields = {}
            for pair in match.group(1).split("\x01"):
                if not pair:
                    continue
                key, separator, value = pair.partition("\x02")
                if not separator:
                    raise CoverageError(f"{path}:{number}: unparsed field '{pair}'")
                fields[key] = value
            for key in ("f", "l", "t", "o", "page"):
                if key not in fields:
                    raise CoverageError(f"{path}:{number}: point without '{key}'")
            if not fields["l"].isdigit():
                raise CoverageError(f"{path}:{number}: line '{fields['l']}' is not a number")

            file_name = relative_path(root, fields["f"])
            key = (file_name, int(fields["l"]), fields.get("n", "0"), fields["o"], fields["t"])
            point = points.setdefault(key, {
                "count": 0,
                "lines": set(),
                "modules": set(),
            })
            point["count"] += int(match.group(2))
            point["lines"].update(parse_lines(fields.get("S", fields["l"])))
            point["modules"].add(fields["page"].partition("/")[2])
    return points


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path, root):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            text = raw.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 3:
                raise CoverageError(f"{path}:{number}: want file, lines and reason separated by tabs")
            file_name, lines, reason = (column.strip() for column in columns)
            if len(reason.split()) < MIN_REASON_WORDS:
                raise CoverageError(f"{path}:{number}: exclusion without a reason")
            if not os.path.isfile(os.path.join(root, file_name)):
                raise CoverageError(f"{path}:{number}: no such file {file_name}")

            # A whole file, for a shipped file that has no point in the data
            if lines == "file":
                rows.append({"where": f"{path}:{number}", "file": os.path.normpath(file_name),
                             "first": None, "last": None, "used": 0, "reason": reason})
                continue
            match = LINE_SPEC.match(lines)
            if not match:
                raise CoverageError(f"{path}:{number}: line or range '{lines}' not understood")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            if last < first:
                raise CoverageError(f"{path}:{number}: range runs backwards")
            rows.append({"where": f"{path}:{number}", "file": os.path.normpath(file_name),
                         "first": first, "last": last, "used": 0, "reason": reason})
    return rows


def excluded(rows, file_name, line):
    hit = False
    for row in rows:
        if row["first"] is None:
            continue
        if row["file"] == file_name and row["first"] <= line <= row["last"]:
            row["used"] += 1
            hit = True
    return hit


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def check_runs(path):
    failures = []
    misses = []
    known = []
    count = 0
    data_files = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            text = raw.rstrip("\n")
            if not text:
                continue
            columns = text.split("\t")
            if len(columns) != 3:
                raise CoverageError(f"{path}:{number}: unparsed run line")
            name, result, data = columns
            count += 1
            if result in ("nobuild", "norun"):
                failures.append(f"{name} did not run ({result})")
            elif not os.path.isfile(data):
                failures.append(f"{name} wrote no coverage data ({result})")
            elif result == "fail":
                misses.append(f"{name} failed, its coverage is counted up to the failure")
            elif result == "known":
                known.append(f"{name} failed on a listed known issue, its coverage is counted up to the failure")
            elif result != "pass":
                raise CoverageError(f"{path}:{number}: unknown result '{result}'")
            if os.path.isfile(data):
                data_files.append((name, data))
    if count == 0:
        failures.append("no run was recorded")
    return count, failures, misses, known, data_files


def bench_of(run_name):
    """Top-level runs are named after their build, unit runs after the bench and part."""
    if re.match(r"^d[0-9]+_", run_name):
        return "top"
    unit = re.match(r"^unit_[a-z]+", run_name)
    return unit.group(0) if unit else run_name


# -----------------------------------------------------------------------------
# Cover points by bench
# -----------------------------------------------------------------------------
def read_bench_points(path, labels):
    """Cover points that only a unit bench can hit, with the bench and reason."""
    points = {}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            text = raw.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 3:
                raise CoverageError(f"{path}:{number}: want label, bench and reason separated by tabs")
            label, bench, reason = (column.strip() for column in columns)
            if label not in labels:
                raise CoverageError(f"{path}:{number}: no cover point '{label}'")
            if bench == "top" or not bench:
                raise CoverageError(f"{path}:{number}: '{label}' needs the unit bench that hits it")
            if len(reason.split()) < MIN_REASON_WORDS:
                raise CoverageError(f"{path}:{number}: bench point without a reason")
            if label in points:
                raise CoverageError(f"{path}:{number}: '{label}' listed twice")
            points[label] = bench
    return points


def user_hits_by_bench(data_files, source_name, root):
    """Benches in which each cover point was hit, read from every run's own file."""
    where = defaultdict(set)
    for run_name, data in data_files:
        with open(data, encoding="utf-8", errors="strict") as handle:
            for raw in handle:
                if "\x01t\x02user" not in raw:
                    continue
                match = RECORD.match(raw.rstrip("\n"))
                if not match:
                    raise CoverageError(f"{data}: unparsed user point")
                fields = dict(pair.partition("\x02")[::2] for pair in match.group(1).split("\x01") if pair)
                if relative_path(root, fields.get("f", "")) != source_name:
                    continue
                if int(match.group(2)) > 0:
                    where[fields.get("o", "")].add(bench_of(run_name))
    return where


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def shown(value):
    # Rounded down, so a figure just under the target never prints as the target
    return f"{math.floor(value * 10) / 10:5.1f}%"


NAME_WIDTH = 34


def table_row(name, counts):
    lines_total, lines_hit, arms_total, arms_hit = counts
    return (f"{name:<{NAME_WIDTH}} {lines_hit:>5}/{lines_total:<5} {shown(percent(lines_hit, lines_total))}"
            f" {arms_hit:>5}/{arms_total:<5} {shown(percent(arms_hit, arms_total))}"
            f" {lines_hit + arms_hit:>5}/{lines_total + arms_total:<5}"
            f" {shown(percent(lines_hit + arms_hit, lines_total + arms_total))}")


def directory_of(file_name):
    directory = os.path.dirname(file_name)
    return directory if directory != "rtl" else file_name


# -----------------------------------------------------------------------------
# Shipped files
# -----------------------------------------------------------------------------
def read_file_list(root, name, files, seen):
    """Source files of a Verilator file list and of the lists it includes."""
    if name in seen:
        raise CoverageError(f"file list {name} includes itself")
    seen.add(name)
    path = os.path.join(root, name)
    if not os.path.isfile(path):
        raise CoverageError(f"no file list {name}")
    with open(path, encoding="utf-8") as handle:
        words = COMMENT.sub("", handle.read()).split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            if index + 1 == len(words):
                raise CoverageError(f"{name}: -f without a file list")
            read_file_list(root, os.path.normpath(words[index + 1]), files, seen)
            index += 2
            continue
        if word.startswith(("+define+", "+incdir+")):
            pass
        elif word.startswith(("-", "+")):
            raise CoverageError(f"{name}: option '{word}' not understood")
        else:
            file_name = os.path.normpath(word)
            check_exists(root, file_name)
            if file_name not in files:
                files.append(file_name)
        index += 1
    seen.discard(name)


def shipped_files(root, lists):
    files = []
    for name in lists:
        read_file_list(root, os.path.normpath(name), files, set())
    if not files:
        raise CoverageError("the file lists name no source")
    return files


def countable(root, file_name):
    """Whether the file holds a process, or a decision in a function or
    task, that Verilator gives a point."""
    with open(os.path.join(root, file_name), encoding="utf-8") as handle:
        text = STRING.sub('""', COMMENT.sub("", handle.read()))
    if PROCESS.search(text):
        return True
    return any(DECISION.search(body.group(2)) for body in SUBROUTINE.finditer(text))


def is_arm(point_type, kind):
    return point_type == "branch" or kind == "case"


def regions(lines, arms):
    """Runs of uncovered lines with no covered line between them, with the
    arms missed inside them; a missed arm outside every run stands alone."""
    found = []
    for file_name in sorted({file_name for file_name, _ in lines}):
        numbers = sorted(line for name, line in lines if name == file_name)
        run = []
        for line in numbers + [None]:
            if line is not None and not lines[(file_name, line)]["covered"]:
                run.append(line)
                continue
            if run:
                found.append({"file": file_name, "first": run[0], "last": run[-1],
                              "lines": len(run), "arms": 0, "modules": set()})
                for number in run:
                    found[-1]["modules"].update(lines[(file_name, number)]["modules"])
                run = []

    for (file_name, line), arm in sorted(arms.items()):
        if arm["missed"] == 0:
            continue
        home = None
        for region in found:
            if region["file"] == file_name and region["first"] <= line <= region["last"]:
                home = region
        if home is None:
            home = {"file": file_name, "first": line, "last": line, "lines": 0, "arms": 0,
                    "modules": set()}
            found.append(home)
        home["arms"] += arm["missed"]
        home["modules"].update(arm["modules"])

    found.sort(key=lambda region: (-(region["lines"] + region["arms"]), region["file"], region["first"]))
    return found


def scope_points(all_points, rows, root, scope):
    """Lines and decision arms of the shipped files, less the excluded points."""
    lines = {}
    arms = {}
    excluded_count = 0
    for key, point in all_points.items():
        file_name, line, _, kind, point_type = key
        if file_name not in scope:
            continue
        check_exists(root, file_name)
        if point_type not in KINDS or kind not in KINDS[point_type]:
            raise CoverageError(f"{file_name}:{line}: unknown coverage point '{point_type}/{kind}'")
        if excluded(rows, file_name, line):
            excluded_count += 1
            continue

        hit = point["count"] > 0
        if point_type == "line":
            for number in point["lines"]:
                entry = lines.setdefault((file_name, number), {"covered": False, "modules": set()})
                entry["covered"] |= hit
                entry["modules"].update(point["modules"])
        if is_arm(point_type, kind):
            entry = arms.setdefault((file_name, line), {"points": 0, "missed": 0, "modules": set()})
            entry["points"] += 1
            entry["missed"] += 0 if hit else 1
            entry["modules"].update(point["modules"])

    stale = [row["where"] for row in rows if row["used"] == 0 and row["first"] is not None]
    if stale:
        raise CoverageError("exclusions that match no coverage point: " + ", ".join(stale))
    return lines, arms, excluded_count


def cover_points(all_points, source, source_name, root):
    """Labels of the checker source in order, and their hits over every run."""
    check_exists(root, source_name)
    with open(source, encoding="utf-8") as handle:
        labels = [match.group(1) for match in map(COVER_LABEL.match, handle) if match]
    if not labels:
        raise CoverageError(f"no cover point label in {source_name}")
    hits = defaultdict(int)
    for (file_name, _, _, kind, point_type), point in all_points.items():
        if point_type == "user" and file_name == source_name:
            if kind not in labels:
                raise CoverageError(f"cover point '{kind}' in the data is not in {source_name}")
            hits[kind] += point["count"]
    return labels, hits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-source", required=True)
    parser.add_argument("--bench-points", required=True)
    parser.add_argument("--file-lists", nargs="+", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    root = os.path.abspath(args.root)

    all_points = read_points(args.data, root)
    rows = read_exclusions(args.exclusions, root)
    run_count, run_failures, run_misses, run_known, data_files = check_runs(args.runs)
    shipped = shipped_files(root, args.file_lists)
    lines, arms, excluded_count = scope_points(all_points, rows, root, set(shipped))

    # A shipped file is counted, holds nothing that Verilator counts, or is
    # excluded whole because Verilator writes no point of it
    with_points = {key[0] for key in all_points}
    whole = {row["file"]: row for row in rows if row["first"] is None}
    stale = [row["where"] for name, row in whole.items() if name in with_points or name not in shipped]
    if stale:
        raise CoverageError("whole-file exclusions of a file with points or of no shipped file: "
                            + ", ".join(stale))
    uncounted = [name for name in shipped if name not in with_points]
    missing = [name for name in uncounted if name not in whole and countable(root, name)]
    declarations = [name for name in uncounted if name not in whole and name not in missing]

    by_file = defaultdict(lambda: [0, 0, 0, 0])
    for (file_name, _), entry in lines.items():
        by_file[file_name][0] += 1
        by_file[file_name][1] += 1 if entry["covered"] else 0
    for (file_name, _), entry in arms.items():
        by_file[file_name][2] += entry["points"]
        by_file[file_name][3] += entry["points"] - entry["missed"]
    by_directory = defaultdict(lambda: [0, 0, 0, 0])
    for file_name, counts in by_file.items():
        by_directory[directory_of(file_name)] = [a + b for a, b in zip(by_directory[directory_of(file_name)], counts)]
    sums = [sum(counts[index] for counts in by_file.values()) for index in range(4)]
    header = f"  {'':<{NAME_WIDTH}} {'lines':>17} {'branch arms':>17} {'total':>17}"

    print(f"Line and branch coverage of the {len(shipped)} files of {', '.join(args.file_lists)}")
    print()
    print(header.replace(" " * (NAME_WIDTH + 2), "  file" + " " * (NAME_WIDTH - 4), 1))
    for file_name in sorted(by_file):
        print("  " + table_row(file_name, by_file[file_name]))
    print()
    print(header.replace(" " * (NAME_WIDTH + 2), "  directory" + " " * (NAME_WIDTH - 9), 1))
    for directory in sorted(by_directory):
        print("  " + table_row(directory, by_directory[directory]))
    print("  " + table_row("all", sums))
    lines_total, lines_hit, arms_total, arms_hit = sums
    line_figure = percent(lines_hit, lines_total)
    arm_figure = percent(arms_hit, arms_total)
    print()
    print(f"  {excluded_count} points excluded by {len(rows)} exclusion rows, {run_count} runs merged")

    # The checkers are bound in simulation only and are not shipped. Their
    # counters are off, and only the cover points below are read from them.
    print()
    print(f"Shipped files without a point, holding declarations, instances and continuous"
          f" assignments only ({len(declarations)})")
    print()
    for name in declarations:
        print(f"  {name}")
    print()
    print(f"Shipped files excluded whole ({len(whole)})")
    print()
    for name, row in sorted(whole.items()):
        print(f"  {name:<{NAME_WIDTH}} {row['reason']}")
    print()
    print("rtl/check is not shipped, its checkers count only through the cover points")

    print()
    print("Largest uncovered regions (lines, missed arms)")
    print()
    for region in regions(lines, arms)[:REGIONS_SHOWN]:
        span = f"{region['file']}:{region['first']}"
        if region["last"] != region["first"]:
            span += f"-{region['last']}"
        print(f"  {span:<40} {region['lines']:>4} {region['arms']:>4}  {', '.join(sorted(region['modules']))}")

    source_name = relative_path(root, os.path.abspath(args.cover_source))
    labels, hits = cover_points(all_points, args.cover_source, source_name, root)
    bench_points = read_bench_points(args.bench_points, labels)
    where = user_hits_by_bench(data_files, source_name, root)

    # A point counts when a bench that drives the units as cq_top does hit
    # it. A listed bench point counts when its own bench hit it, and a
    # listing that such a bench makes stale is an error, as a stale
    # exclusion is.
    unhit = []
    notes = {}
    for label in labels:
        benches = where[label]
        if label in bench_points:
            if benches & PRODUCT_BENCHES:
                raise CoverageError(f"{label} is listed as a bench point but was hit in "
                                    + ", ".join(sorted(benches & PRODUCT_BENCHES)))
            if bench_points[label] not in benches:
                unhit.append(label)
            notes[label] = f"bench point of {bench_points[label]}"
        elif not benches & PRODUCT_BENCHES:
            unhit.append(label)
            if benches:
                notes[label] = "hit only in " + ", ".join(sorted(benches)) + ", not listed as a bench point"
    if hits and sum(hits.values()) > 0 and not where:
        raise CoverageError("no cover point hit in any run's own file, though the merged data has hits")

    print()
    print(f"Cover points of {source_name}, with the benches that hit them")
    print()
    for label in labels:
        shown_hits = hits[label] if label not in unhit else "MISS"
        benches = ", ".join(sorted(where[label])) or "-"
        note = f"  ({notes[label]})" if label in notes else ""
        print(f"  {label:<40} {shown_hits:>8}  {benches}{note}")
    print()
    print(f"  {len(labels) - len(unhit)} of {len(labels)} cover points hit, "
          f"{len(bench_points)} of them bench points")

    print()
    for name in missing:
        print(f"FAIL {name} is shipped and holds a process or decision, but has no point in the data")
    for message in run_failures:
        print(f"FAIL {message}")
    for message in run_misses:
        print(f"FAIL {message}")
    for message in run_known:
        print(f"KNOWN {message}")
    for label in unhit:
        print(f"MISS {label}" + (f" ({notes[label]})" if label in notes else ""))

    # The target is on the totals, a file below it is shown but passes
    for file_name in sorted(by_file):
        file_lines = percent(by_file[file_name][1], by_file[file_name][0])
        file_arms = percent(by_file[file_name][3], by_file[file_name][2])
        if file_lines < args.target or file_arms < args.target:
            print(f"BELOW {file_name}: lines {shown(file_lines).strip()}, branches {shown(file_arms).strip()}")
    if line_figure < args.target:
        print(f"MISS line coverage below {args.target:g}%")
    if arm_figure < args.target:
        print(f"MISS branch coverage below {args.target:g}%")
    if run_failures:
        print(f"coverage: could not run: {len(run_failures)} of {run_count} runs left no usable data")
        return EXIT_FAILURE
    if missing:
        print(f"coverage: could not run: {len(missing)} shipped files missing from the count")
        return EXIT_FAILURE
    print(f"coverage: lines {math.floor(line_figure * 10) / 10:.1f}%, branches "
          f"{math.floor(arm_figure * 10) / 10:.1f}% (target {args.target:g}% of each)")

    if run_misses or unhit or line_figure < args.target or arm_figure < args.target:
        return EXIT_MISS
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"coverage: could not run: {error}")
        sys.exit(EXIT_FAILURE)
