#!/usr/bin/env python3
"""Line, branch and cover-point report of a block's last coverage run."""
import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "../.."))
BRANCH_ARMS = {"case", "elsif", "if", "else"}

# the data is stale once a source, a file that a file list names, or a file that one of
# those includes by path is newer than the run
BLOCKS = {
    "acl": {
        "run": "build/test",
        "file_list": "rtl/cza_acl.f",
        "rtl": "rtl/",
        "exclusions": "dv/coverage/exclusions.txt",
        "known_failures": "dv/tests/known_failures.txt",
        "cover_points": "dv/coverage/cza_cover_points.sv",
        "sources": ["rtl/cza_acl_top.sv", "rtl/pkg", "rtl/prim", "rtl/lookup", "rtl/update",
                    "dv/tb", "dv/tests", "dv/model", "dv/unit", "dv/formal",
                    "dv/coverage/cza_cover_points.sv", "dv/run_tests.sh", "lint/verilator.vlt"],
        "file_lists": ["rtl/cza_acl.f", "dv/tb/cza_tb.f"],
        "known_by_test_name": False,
    },
    "ct": {
        "run": "build/ct-dv/run",
        "file_list": "rtl/ct/cza_ct.f",
        "rtl": "rtl/ct/",
        "exclusions": "dv/ct/coverage/exclusions.txt",
        "known_failures": "dv/ct/tests/known_failures.txt",
        "cover_points": "dv/ct/coverage/cza_ct_cover_points.sv",
        "sources": ["dv/run_tests.sh", "dv/ct/model", "dv/ct/tests"],
        "file_lists": ["rtl/ct/cza_ct.f", "dv/ct/tb/cza_ct_tb.f"],
        "known_by_test_name": True,
    },
}

problems = []


def problem(message):
    problems.append(message)
    print("ERROR " + message)


def fail(message):
    problem(message)
    finish()


def finish():
    if problems:
        print(f"COVERAGE FAIL: {len(problems)} problems")
        sys.exit(1)
    print("COVERAGE PASS")


def list_entries(file_list):
    with open(file_list) as handle:
        for text in handle:
            text = text.split("//")[0].strip()
            if text:
                yield text[len("+incdir+"):] if text.startswith("+incdir+") else text


def sources(block):
    found = block["sources"] + block["file_lists"]
    for file_list in block["file_lists"]:
        found += [entry for entry in list_entries(file_list) if entry not in found]
    for source in found:
        if source.endswith((".sv", ".svh")) and os.path.isfile(source):
            with open(source) as handle:
                for name in re.findall(r'^\s*`include\s+"([^"]+)"', handle.read(), re.M):
                    if os.path.isfile(name) and name not in found:
                        found.append(name)
    return found


def newer_sources(block, stamp):
    limit = os.path.getmtime(stamp)
    found = []
    for source in sources(block):
        if not os.path.exists(source):
            fail(f"{source} is missing")
        paths = [source] if os.path.isfile(source) else \
            [os.path.join(folder, name) for folder, _, names in os.walk(source) for name in names]
        found += [path for path in paths if os.path.getmtime(path) > limit]
    return sorted(found)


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


def read_exclusions(path):
    # file | line | text of that line | reason; a line of "-" stands for the whole file
    excluded = defaultdict(set)
    entries = []
    whole = set()
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split(" | ")]
            if len(parts) < 4 or not (parts[1].isdigit() or parts[1] == "-") or not parts[-1]:
                problem(f"{path}:{number}: expected file | line | text | reason")
                continue
            name, line, expected = parts[0], parts[1], " | ".join(parts[2:-1])
            if line == "-":
                if not os.path.isfile(name):
                    problem(f"{path}:{number}: no file {name}")
                whole.add(name)
                continue
            line = int(line)
            try:
                with open(name) as source:
                    source_lines = source.read().splitlines()
            except OSError:
                problem(f"{path}:{number}: cannot read {name}")
                continue
            if line > len(source_lines) or source_lines[line - 1].strip() != expected:
                problem(f"{path}:{number}: {name}:{line} does not read {expected!r}")
                continue
            last = region_end(source_lines, line, expected)
            if not last:
                problem(f"{path}:{number}: no end of the block at {name}:{line}")
                continue
            span = set(range(line, last + 1))
            excluded[name] |= span
            entries.append((number, name, span))
    return excluded, entries, whole


def check_data_files(block, data):
    with open(block["known_failures"]) as handle:
        known = {text.split()[0] for text in handle if text.strip() and not text.startswith("#")}
    jobs_path = os.path.join(data, "jobs.txt")
    with open(jobs_path) as handle:
        jobs = [text.split()[:2] for text in handle if text.strip()]
    if not jobs:
        problem(f"{jobs_path}: no test listed")
    for name, label in jobs:
        if os.path.isfile(os.path.join(data, label + ".dat")):
            continue
        if label in known or (block["known_by_test_name"] and name in known):
            print(f"note: no coverage data from {label}, a known failure")
        else:
            problem(f"no coverage data from {label}")


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure_text(hit, total):
    return f"{percent(hit, total):5.1f}% {hit:4}/{total:<4}" if total else f"{'-':>6} {hit:4}/{total:<4}"


def report(block, merged):
    points = read_points(merged)
    exclusions = block["exclusions"]
    excluded, entries, whole = read_exclusions(exclusions)
    rtl_files = [os.path.normpath(name) for name in list_entries(block["file_list"])
                 if name.endswith(".sv") and name.startswith(block["rtl"])]

    for kind in ("line", "branch", "user"):
        if not any(point["t"] == kind for point in points):
            problem(f"no {kind} points in {merged}")

    # lines and branch arms, merged over builds and instances
    line_counts = defaultdict(lambda: defaultdict(int))
    arm_counts = defaultdict(lambda: defaultdict(int))
    used = defaultdict(int)
    for point in points:
        name = point["f"]
        if point["t"] not in ("line", "branch") or not name.startswith(block["rtl"]) or name in whole:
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
            problem(f"{exclusions}:{number}: excludes no point of {name}")

    print(f"{'file':46} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    missed_lines = []
    for name in rtl_files:
        lines = line_counts.get(name, {})
        arms = arm_counts.get(name, {})
        if name in whole:
            print(f"{name:46} not counted, see {exclusions}")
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
    cover_points = block["cover_points"]
    covers = defaultdict(int)
    for point in points:
        if point["t"] == "user":
            covers[(point["f"], int(point["l"]), point["o"])] += point["count"]
    if os.path.isfile(cover_points):
        if not any(name == cover_points for name, _, _ in covers):
            problem(f"no cover point of {cover_points} in {merged}")
    else:
        problem(f"{cover_points} is missing")
    print(f"\n{'cover point':60} {'hits':>10}")
    for (name, line, label), count in sorted(covers.items()):
        print(f"{label + ' (' + name + ':' + str(line) + ')':60} {count:10}")
    missed = [f"{label} ({name}:{line})" for (name, line, label), count in sorted(covers.items()) if not count]
    print(f"{len(covers) - len(missed)} of {len(covers)} cover points hit")
    for text in missed:
        problem(f"cover point not hit: {text}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", required=True, choices=sorted(BLOCKS))
    parser.add_argument("--fresh", action="store_true",
                        help="only check that the run is complete and newer than the sources")
    parser.add_argument("run", nargs="?", help="the runner's output folder")
    arguments = parser.parse_args()
    block = BLOCKS[arguments.block]
    run = os.path.abspath(arguments.run) if arguments.run else os.path.join(ROOT, block["run"])
    os.chdir(ROOT)

    data = os.path.join(run, "coverage")
    stamp = os.path.join(data, "complete")
    if not os.path.isfile(stamp):
        fail(f"no complete coverage run in {data}, run make test-{arguments.block}")
    stale = newer_sources(block, stamp)
    if stale:
        fail(f"coverage data in {data} is older than {len(stale)} source files, first {stale[0]}")
    if arguments.fresh:
        print(f"coverage data in {data} is complete and newer than the sources")
        return
    if not os.path.isfile(os.path.join(data, "jobs.txt")):
        fail(f"no list of the tests of the run in {data}")
    inputs = sorted(glob.glob(os.path.join(data, "*.dat")))
    if not inputs:
        fail(f"no coverage data files in {data}")

    check_data_files(block, data)
    merged = os.path.join(run, "merged.dat")
    if subprocess.run(["verilator_coverage", "--write", merged] + inputs).returncode != 0:
        fail(f"verilator_coverage could not merge the data in {data}")
    report(block, merged)
    finish()


if __name__ == "__main__":
    main()
