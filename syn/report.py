#!/usr/bin/env python3
import re
import sys
from pathlib import Path

MACRO_PATTERN = re.compile(r"fakeram|fakeregfile")
PATH_COUNT = 5
MODULE_COUNT = 12


def fail(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def read_report(folder, name):
    path = folder / name
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


def parse_cell_rows(lines, index):
    types = {}
    while index < len(lines) and lines[index].strip():
        line = lines[index]
        if re.fullmatch(r"\s*\d+\s+\S+\s+submodules", line):
            index += 1
            while index < len(lines) and lines[index].strip():
                if not re.fullmatch(r"\s*\d+\s+\S+\s+\S+", lines[index]):
                    fail(f"cannot parse submodule line '{lines[index].strip()}'")
                index += 1
            break
        row = re.fullmatch(r"\s*(\d+)\s+\S+\s+(\S+)", line)
        if not row:
            fail(f"cannot parse cell line '{line.strip()}'")
        types[row.group(2)] = int(row.group(1))
        index += 1
    return types, index


def parse_stat(lines, design):
    stripped = [line.strip() for line in lines]
    hierarchical = "=== design hierarchy ===" in stripped
    header = "=== design hierarchy ===" if hierarchical else f"=== {design} ==="
    if header not in stripped:
        fail(f"no statistics section '{header}' in synth_stat.txt")
    index = stripped.index(header) + 1

    # module totals, each counted with its submodules
    modules = []
    if hierarchical:
        while index < len(lines):
            line = lines[index]
            row = re.fullmatch(r"\s*(\d+)\s+([\d.]+(?:E[+-]\d+)?)\s+(\S+)", line)
            if row:
                modules.append((int(row.group(1)), float(row.group(2)), row.group(3)))
            elif not line.strip() and modules:
                break
            elif line.strip() and not re.fullmatch(r"\s*[|+].*", line):
                fail(f"cannot parse hierarchy line '{line.strip()}'")
            index += 1
        if not modules or modules[0][2] != design:
            fail(f"no hierarchy entry for {design} in synth_stat.txt")

    cells = None
    area = None
    types = {}
    while index < len(lines):
        line = lines[index]
        match = re.fullmatch(r"\s*(\d+)\s+\S+\s+cells", line)
        if match and cells is None:
            cells = int(match.group(1))
            types, index = parse_cell_rows(lines, index + 1)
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
    return cells, area, macros, modules[1:]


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


def parse_layout(lines):
    figures = {}
    for line in lines:
        fields = line.split()
        if len(fields) == 2 and fields[0] in ("cells", "macros", "unrouted"):
            figures[fields[0]] = int(fields[1])
        elif len(fields) == 2 and fields[0] == "area":
            figures["area"] = float(fields[1])
        elif len(fields) == 4 and fields[0] in ("setup", "hold") and fields[1] in ("WC", "BC"):
            figures[(fields[0], fields[1])] = (float(fields[2]), float(fields[3]))
        else:
            fail(f"cannot parse layout line '{line.strip()}'")
    for key in ("cells", "macros", "area", "unrouted", ("setup", "WC"), ("hold", "WC"),
                ("setup", "BC"), ("hold", "BC")):
        if key not in figures:
            fail(f"no {' '.join(key) if isinstance(key, tuple) else key} in layout_sta.txt")
    return figures


def count_drc(lines):
    count = 0
    for line in lines:
        if line.startswith("violation type:"):
            count += 1
        elif not re.fullmatch(r"\s+(srcs:.*|bbox = .* on Layer \S+|comment:.*)|\s*", line):
            fail(f"cannot parse DRC line '{line.strip()}'")
    return count


def report_synth(folder, design):
    cells, area, macros, modules = parse_stat(read_report(folder, "synth_stat.txt"), design)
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
    if modules:
        print("largest modules, cells with submodules")
        for count, _, name in sorted(modules, reverse=True)[:MODULE_COUNT]:
            print(f"  {count:8d}  {name}")
    met = worst >= 0 and total >= 0
    print(f"result        {'met' if met else 'missed'}")
    return met


def report_layout(folder, design):
    read_report(folder, "6_finish.rpt")
    figures = parse_layout(read_report(folder, "layout_sta.txt"))
    drc = count_drc(read_report(folder, "5_route_drc.rpt"))

    print(f"design        {design}")
    print(f"cells         {figures['cells']}")
    print(f"macros        {figures['macros']}")
    print(f"area          {figures['area']:.1f} um2")
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            worst, total = figures[(check, corner)]
            print(f"{check:5s} {corner}      wns {worst:.1f} ps  tns {total:.1f} ps")
    print(f"drc           {drc}")
    print(f"unrouted      {figures['unrouted']}")
    # a unit passes with every net routed, no router DRC violation and no negative worst
    # slack of either check at either corner
    met = (drc == 0 and figures["unrouted"] == 0
           and all(figures[(check, corner)][0] >= 0
                   for check in ("setup", "hold") for corner in ("WC", "BC")))
    print(f"result        {'met' if met else 'missed'}")
    return met


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in ("synth", "layout"):
        fail("usage: report.py synth|layout REPORTS_DIR DESIGN_NAME")
    folder = Path(sys.argv[2])
    design = sys.argv[3]
    report = report_synth if sys.argv[1] == "synth" else report_layout
    if not report(folder, design):
        fail(f"{design} missed its {sys.argv[1]} criteria")


if __name__ == "__main__":
    main()
