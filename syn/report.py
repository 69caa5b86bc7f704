#!/usr/bin/env python3
import re
import sys
from pathlib import Path

MACRO_PATTERN = re.compile(r"fakeram|fakeregfile")
PATH_COUNT = 5


def fail(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def read_report(folder, name):
    path = folder / name
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


def parse_stat(lines, design):
    header = f"=== {design} ==="
    if header not in [line.strip() for line in lines]:
        fail(f"no statistics section for {design} in synth_stat.txt")
    start = [line.strip() for line in lines].index(header)

    cells = None
    area = None
    types = {}
    index = start + 1
    while index < len(lines):
        line = lines[index]
        match = re.fullmatch(r"\s*(\d+)\s+\S+\s+cells", line)
        if match:
            cells = int(match.group(1))
            index += 1
            while index < len(lines) and lines[index].strip():
                row = re.fullmatch(r"\s*(\d+)\s+\S+\s+(\S+)", lines[index])
                if not row:
                    fail(f"cannot parse cell line '{lines[index].strip()}'")
                types[row.group(2)] = int(row.group(1))
                index += 1
            continue
        match = re.fullmatch(r"\s*Chip area for (?:top )?module '\\?(\S+)': ([\d.]+)", line)
        if match and match.group(1) == design:
            area = float(match.group(2))
            break
        index += 1

    if cells is None or not types:
        fail("no cell count in synth_stat.txt")
    if area is None:
        fail("no chip area in synth_stat.txt")
    if sum(types.values()) != cells:
        fail(f"cell types add up to {sum(types.values())}, not {cells}")
    macros = {name: count for name, count in types.items() if MACRO_PATTERN.match(name)}
    return cells, area, macros


def parse_timing(lines):
    worst = None
    total = None
    paths = []
    current = {}
    for line in lines:
        if line.startswith("worst slack "):
            worst = float(line.split()[-1])
        elif line.startswith("total negative slack "):
            total = float(line.split()[-1])
        elif line.startswith("Startpoint: "):
            if current:
                fail(f"path from {current.get('start')} has no slack line")
            current = {"start": line.split(": ", 1)[1]}
        elif line.startswith("Endpoint: "):
            if "start" not in current:
                fail("endpoint without a startpoint in synth_sta.txt")
            current["end"] = line.split(": ", 1)[1]
        elif "slack (" in line:
            match = re.fullmatch(r"\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line)
            if not match or "end" not in current:
                fail(f"cannot parse slack line '{line.strip()}'")
            current["slack"] = float(match.group(1))
            paths.append(current)
            current = {}

    if worst is None or total is None:
        fail("no worst or total negative slack in synth_sta.txt")
    if current:
        fail("last path in synth_sta.txt has no slack line")
    if not paths:
        fail("no timing paths in synth_sta.txt")
    paths.sort(key=lambda path: path["slack"])
    if abs(paths[0]["slack"] - worst) > 0.5:
        fail(f"worst path slack {paths[0]['slack']} differs from worst slack {worst}")
    return worst, total, paths[:PATH_COUNT]


def main():
    if len(sys.argv) != 3:
        fail("usage: report.py REPORTS_DIR DESIGN_NAME")
    folder = Path(sys.argv[1])
    design = sys.argv[2]

    cells, area, macros = parse_stat(read_report(folder, "synth_stat.txt"), design)
    worst, total, paths = parse_timing(read_report(folder, "synth_sta.txt"))

    print(f"design        {design}")
    print(f"cells         {cells}")
    print(f"macros        {sum(macros.values())}"
          + "".join(f"  {name} {count}" for name, count in sorted(macros.items())))
    print(f"area          {area:.1f} um2")
    print(f"worst slack   {worst:.1f} ps (WC, before placement)")
    print(f"tns           {total:.1f} ps")
    print("worst paths")
    for path in paths:
        print(f"  {path['slack']:8.1f}  {path['start']}  ->  {path['end']}")


if __name__ == "__main__":
    main()
