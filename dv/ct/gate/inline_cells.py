#!/usr/bin/env python3

import re
import sys

IDENTIFIER = re.compile(r"(?<!['\w$])([A-Za-z_][A-Za-z0-9_$]*)")
INSTANCE = re.compile(r"^\s+(\w+_ASAP7_75t_R)\s+(.+?)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")


def fail(message):
    sys.exit(f"inline_cells: {message}")


class Cell:
    def __init__(self, name):
        self.name = name
        self.inputs = []
        self.outputs = []
        self.locals = []
        self.body = []


def read_cells(path):
    cells = {}
    cell = None
    for line in open(path):
        text = line.rstrip("\n")
        if text.startswith("module "):
            cell = Cell(text.split()[1].split("(")[0])
            continue
        if cell is None:
            continue
        if text.startswith("endmodule"):
            cells[cell.name] = cell
            cell = None
            continue
        declaration = re.fullmatch(r"\s*(input|output|wire|reg)\s+(\w+);", text)
        if declaration:
            kind, name = declaration.groups()
            if kind == "input":
                cell.inputs.append(name)
            elif kind == "output":
                cell.outputs.append(name)
            elif name not in cell.inputs and name not in cell.outputs:
                cell.locals.append((kind, name))
            continue
        if text.strip():
            cell.body.append(text)
    return cells


# every cell becomes its own statements, with its inputs replaced by the nets they connect to
def expand(cell, instance, connections, number, out):
    prefix = f"c{number}_"
    names = {}
    for port in cell.inputs:
        if port not in connections or not connections[port].strip():
            fail(f"input {port} of {cell.name} {instance} is not connected")
        names[port] = f"({connections[port]})"
    for port in cell.outputs:
        names[port] = prefix + port
        out.write(f"  wire {prefix}{port};\n")
    for kind, name in cell.locals:
        names[name] = prefix + name
        out.write(f"  {kind} {prefix}{name};\n")
    for text in cell.body:
        out.write(IDENTIFIER.sub(lambda match: names.get(match[1], match[1]), text) + "\n")
    for port in cell.outputs:
        net = connections.get(port, "").strip()
        if net:
            out.write(f"  assign {net} = {prefix}{port};\n")


def main():
    cells_file, netlist, out_file = sys.argv[1:4]
    cells = read_cells(cells_file)
    used = {}
    number = 0
    with open(netlist) as source, open(out_file, "w") as out:
        lines = iter(source)
        for line in lines:
            if line.lstrip().startswith("(*") and line.rstrip().endswith("*)"):
                continue
            start = INSTANCE.match(line)
            if not start:
                out.write(line)
                continue
            name, instance = start.groups()
            cell = cells.get(name)
            if cell is None or not cell.body:
                fail(f"no model for cell {name}")
            connections = {}
            for line in lines:
                if line.strip() == ");":
                    break
                connection = CONNECTION.match(line)
                if not connection:
                    fail(f"cannot read connection '{line.strip()}' of {name} {instance}")
                connections[connection[1]] = connection[2]
            else:
                fail(f"{name} {instance} has no end")
            expand(cell, instance, connections, number, out)
            number += 1
            used[name] = used.get(name, 0) + 1
    print(f"{number} cells of {len(used)} types")


main()
