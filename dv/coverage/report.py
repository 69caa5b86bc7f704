#!/usr/bin/env python3
"""Line, branch and cover-point report of a merged Verilator coverage file."""
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "../.."))
FILE_LIST = "rtl/cza_acl.f"
EXCLUSIONS = "dv/coverage/exclusions.txt"
KNOWN_FAILURES = "dv/tests/known_failures.txt"
COVER_POINTS = "dv/coverage/cza_cover_points.sv"
BRANCH_ARMS = {"case", "elsif", "if", "else"}
problems = []


def problem(message):
    problems.append(message)
    print("ERROR " + message)


def expand(lines):
    numbers = set()
    for part in lines.split(","):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def read_points(path):
    # a point is a key of \x01 field \x02 value pairs and a count
    points = []
    with open(path, encoding="latin-1") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-"):
        problem(f"{path}: no coverage header")
        return points
    for number, text in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            problem(f"{path}:{number}: line not understood: {text[:80]!r}")
            continue
        items = [item.split("\x02", 1) for item in match.group(1).split("\x01")[1:]]
        fields = dict(item for item in items if len(item) == 2)
        if len(fields) != len(items) or not {"f", "l", "t", "o"} <= fields.keys():
            problem(f"{path}:{number}: point not understood or without file, line, type or name")
            continue
        fields["f"] = os.path.normpath(fields["f"])
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def region_end(source_lines, line, text):
    # an `ifndef SYNTHESIS block runs to its `endif and a function to its endfunction
    if not text.startswith(("`ifndef SYNTHESIS", "function")):
        return line
    depth = 0
    for last in range(line, len(source_lines) + 1):
        word = source_lines[last - 1].strip().split(" ")[0]
        if text.startswith("function"):
            if word.startswith("endfunction"):
                return last
            continue
        depth += word in ("`ifdef", "`ifndef")
        depth -= word == "`endif"
        if depth == 0:
            return last
    return 0


def read_exclusions():
    # file | line | text of that line | reason; a line of "-" stands for the whole file
    excluded = defaultdict(set)
    entries = []
    whole = set()
    with open(os.path.join(ROOT, EXCLUSIONS)) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split(" | ")]
            if len(parts) < 4 or not (parts[1].isdigit() or parts[1] == "-") or not parts[-1]:
                problem(f"{EXCLUSIONS}:{number}: expected file | line | text | reason")
                continue
            name, line, expected = parts[0], parts[1], " | ".join(parts[2:-1])
            if line == "-":
                if not os.path.isfile(os.path.join(ROOT, name)):
                    problem(f"{EXCLUSIONS}:{number}: no file {name}")
                whole.add(name)
                continue
            line = int(line)
            try:
                with open(os.path.join(ROOT, name)) as source:
                    source_lines = source.read().splitlines()
            except OSError:
                problem(f"{EXCLUSIONS}:{number}: cannot read {name}")
                continue
            if line > len(source_lines) or source_lines[line - 1].strip() != expected:
                problem(f"{EXCLUSIONS}:{number}: {name}:{line} does not read {expected!r}")
                continue
            last = region_end(source_lines, line, expected)
            if not last:
                problem(f"{EXCLUSIONS}:{number}: no end of the block at {name}:{line}")
                continue
            span = set(range(line, last + 1))
            excluded[name] |= span
            entries.append((number, name, span))
    return excluded, entries, whole


def check_data_files(jobs_path):
    with open(KNOWN_FAILURES) as handle:
        known = {text.split()[0] for text in handle if text.strip() and not text.startswith("#")}
    with open(jobs_path) as handle:
        labels = [text.split()[1] for text in handle if text.strip()]
    if not labels:
        problem(f"{jobs_path}: no test listed")
    for label in labels:
        if os.path.isfile(os.path.join(os.path.dirname(jobs_path), label + ".dat")):
            continue
        if label in known:
            print(f"note: no coverage data from {label}, a known failure")
        else:
            problem(f"no coverage data from {label}")


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure_text(hit, total):
    return f"{percent(hit, total):5.1f}% {hit:4}/{total:<4}" if total else f"{'-':>6} {hit:4}/{total:<4}"


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: report.py MERGED_DAT JOBS_TXT")
    merged, jobs_path = (os.path.abspath(path) for path in sys.argv[1:])
    os.chdir(ROOT)
    check_data_files(jobs_path)
    points = read_points(merged)
    excluded, entries, whole = read_exclusions()
    with open(FILE_LIST) as handle:
        rtl_files = [os.path.normpath(text.strip()) for text in handle if text.strip().endswith(".sv")]

    for kind in ("line", "branch", "user"):
        if not any(point["t"] == kind for point in points):
            problem(f"no {kind} points in {merged}")

    # lines and branch arms, merged over builds and instances
    line_counts = defaultdict(lambda: defaultdict(int))
    arm_counts = defaultdict(lambda: defaultdict(int))
    used = defaultdict(int)
    for point in points:
        name = point["f"]
        if point["t"] not in ("line", "branch") or not name.startswith("rtl/") or name in whole:
            continue
        line = int(point["l"])
        spans = expand(point["S"]) if point.get("S") else set()
        inside = [number for number, file, span in entries if file == name and (spans or {line}) & span]
        if inside:
            for number in inside:
                used[number] += 1
            continue
        for number in spans - excluded[name]:
            line_counts[name][number] += point["count"]
        if point["t"] == "branch" or point["o"] in BRANCH_ARMS:
            arm_counts[name][(line, point.get("n"), point["o"])] += point["count"]
    for number, name, _ in entries:
        if not used[number]:
            problem(f"{EXCLUSIONS}:{number}: excludes no point of {name}")

    print(f"{'file':46} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    missed_lines = []
    for name in rtl_files:
        lines = line_counts.get(name, {})
        arms = arm_counts.get(name, {})
        if name in whole:
            print(f"{name:46} not counted, see {EXCLUSIONS}")
            continue
        if not lines:
            problem(f"no coverage points in {name}")
            continue
        figures = [sum(1 for count in lines.values() if count), len(lines),
                   sum(1 for count in arms.values() if count), len(arms)]
        totals = [total + figure for total, figure in zip(totals, figures)]
        print(f"{name:46} {figure_text(*figures[:2])} {figure_text(*figures[2:])}")
        with open(name) as handle:
            source = handle.read().splitlines()
        for (line, _, arm), count in sorted(arms.items()):
            if not count:
                missed_lines.append(f"{name}:{line} {arm} arm: {source[line - 1].strip()}")
        for line, count in sorted(lines.items()):
            if not count:
                missed_lines.append(f"{name}:{line}: {source[line - 1].strip()}")
        for figure, label in ((figures[:2], "lines"), (figures[2:], "branches")):
            if figure[1] and percent(*figure) < TARGET:
                problem(f"{name}: {label} at {percent(*figure):.1f}%, below {TARGET:.0f}%")
    print(f"{'all RTL':46} {figure_text(*totals[:2])} {figure_text(*totals[2:])}")
    print(f"{sum(used.values())} points left out by {len(entries)} exclusions, {len(whole)} files not counted")
    for figure, label in ((totals[:2], "lines"), (totals[2:], "branches")):
        if percent(*figure) < TARGET:
            problem(f"RTL {label} at {percent(*figure):.1f}%, below {TARGET:.0f}%")
    print(f"\nnot hit: {len(missed_lines)}")
    for text in missed_lines:
        print("  " + text)

    # cover points, summed over builds
    covers = defaultdict(int)
    for point in points:
        if point["t"] == "user":
            covers[(point["f"], int(point["l"]), point["o"])] += point["count"]
    if os.path.isfile(COVER_POINTS):
        if not any(name == COVER_POINTS for name, _, _ in covers):
            problem(f"no cover point of {COVER_POINTS} in {merged}")
    else:
        problem(f"{COVER_POINTS} is missing")
    print(f"\n{'cover point':60} {'hits':>10}")
    for (name, line, label), count in sorted(covers.items()):
        print(f"{label + ' (' + name + ':' + str(line) + ')':60} {count:10}")
    missed = [f"{label} ({name}:{line})" for (name, line, label), count in sorted(covers.items()) if not count]
    print(f"{len(covers) - len(missed)} of {len(covers)} cover points hit")
    for text in missed:
        problem(f"cover point not hit: {text}")

    if problems:
        print(f"COVERAGE FAIL: {len(problems)} problems")
        sys.exit(1)
    print("COVERAGE PASS")


if __name__ == "__main__":
    main()
