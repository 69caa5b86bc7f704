#!/usr/bin/env python3

import re
import sys


def fail(message):
    sys.exit(f"reset_ports: {message}")


def port_widths(netlist, module):
    text = open(netlist).read()
    start = re.search(rf"^module\s+{module}\s*\(", text, re.M)
    if not start:
        fail(f"no module {module} in {netlist}")
    end = text.index("endmodule", start.end())
    widths = {}
    for direction, high, low, name in re.findall(
            r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;",
            text[start.end():end], re.M):
        widths[name] = (direction, int(high) - int(low) + 1 if high else 1)
    return widths


def constants(package):
    values = {}
    for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;", package):
        values[name] = int(value)
    return values


def bound(text, values):
    expression = text.strip()
    if not re.fullmatch(r"[\w\s+*-]+", expression):
        fail(f"cannot evaluate bound '{text}'")
    return eval(expression, {"__builtins__": {}}, values)


def type_width(type_text, package, values):
    type_text = type_text.strip()
    if type_text == "logic":
        return 1
    match = re.fullmatch(r"logic\s*\[([^:\]]+):([^\]]+)\]", type_text)
    if match:
        return bound(match[1], values) - bound(match[2], values) + 1
    match = re.search(rf"typedef\s+enum\s+logic\s*\[(\d+):(\d+)\]\s*\{{[^}}]*\}}\s*{type_text}\s*;",
                      package)
    if match:
        return int(match[1]) - int(match[2]) + 1
    fail(f"cannot size field type '{type_text}'")


def struct_fields(package, name, values):
    match = re.search(rf"typedef\s+struct\s+packed\s*\{{([^}}]*)\}}\s*{name}\s*;", package)
    if not match:
        fail(f"no packed struct {name}")
    fields = []
    for line in match[1].splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        field = re.fullmatch(r"(.+?)\s+(\w+)\s*;", line)
        if not field:
            fail(f"cannot read field '{line}' of {name}")
        fields.append((field[2], type_width(field[1], package, values)))
    return fields


# packed fields run from the most significant bit down
def field_defines(prefix, fields):
    lines = []
    position = sum(width for _, width in fields)
    for name, width in fields:
        position -= width
        select = f"{position}" if width == 1 else f"{position} +: {width}"
        lines.append(f"`define {prefix}_{name.upper()} {select}")
    return lines


def main():
    netlist, package_file, out = sys.argv[1:4]
    package = open(package_file).read()
    values = constants(package)
    ports = port_widths(netlist, "cza_ct_gate_top")
    expected = {
        "clk_i": "input", "rst_ni": "input", "req_valid_i": "input", "req_ready_o": "output",
        "req_i": "input", "result_valid_o": "output", "result_ready_i": "input",
        "result_o": "output", "event_valid_o": "output", "event_ready_i": "input",
        "event_o": "output", "axil_req_i": "input", "axil_rsp_o": "output",
    }
    for port, direction in expected.items():
        if port not in ports:
            fail(f"netlist has no port {port}")
        if ports[port][0] != direction:
            fail(f"port {port} is an {ports[port][0]}, expected an {direction}")
    extra = sorted(set(ports) - set(expected))
    if extra:
        fail(f"netlist ports not covered by the check: {' '.join(extra)}")

    request = struct_fields(package, "cza_ct_axil_req_t", values)
    response = struct_fields(package, "cza_ct_axil_rsp_t", values)
    for port, fields in (("axil_req_i", request), ("axil_rsp_o", response)):
        width = sum(width for _, width in fields)
        if width != ports[port][1]:
            fail(f"{port} is {ports[port][1]} bits, its struct {width}")
    names = [name for name, _ in request + response]
    for name in ("ar_valid", "ar_addr", "r_ready", "aw_ready", "w_ready", "b_valid", "ar_ready",
                 "r_valid", "r_data", "r_resp"):
        if name not in names:
            fail(f"no AXI4-Lite field {name}")

    with open(out, "w") as header:
        for port in ("req_i", "result_o", "event_o", "axil_req_i", "axil_rsp_o"):
            name = port.rsplit("_", 1)[0].upper()
            header.write(f"`define CZA_CT_{name}_W {ports[port][1]}\n")
        for line in field_defines("CZA_CT_AXIL_REQ", request) + field_defines("CZA_CT_AXIL_RSP", response):
            header.write(line + "\n")


main()
