#!/usr/bin/env python3

import re
import sys

AXIL_PORTS = {"axil_req_i": "input", "axil_rsp_o": "output"}
HANDSHAKES = ("aw_ready", "w_ready", "b_valid", "ar_ready", "r_valid")

# the gate top's ports, and the width define of each port that the reset testbench sizes
BLOCKS = {
    "acl": {
        "top": "cza_gate_top",
        "package": "rtl/pkg/cza_pkg.sv",
        "structs": {"axil_req_i": "cza_axil_req_t", "axil_rsp_o": "cza_axil_rsp_t"},
        "ports": {"clk_i": "input", "rst_ni": "input", "key_valid_i": "input", "key_ready_o": "output",
                  "key_i": "input", "result_valid_o": "output", "result_ready_i": "input",
                  "result_o": "output", **AXIL_PORTS},
        "widths": {"key_i": "CZA_KEY_W", "result_o": "CZA_RESULT_W", "axil_req_i": "CZA_REQ_W",
                   "axil_rsp_o": "CZA_RSP_W"},
    },
    "ct": {
        "top": "cza_ct_gate_top",
        "package": "rtl/ct/cza_ct_pkg.sv",
        "structs": {"axil_req_i": "cza_ct_axil_req_t", "axil_rsp_o": "cza_ct_axil_rsp_t"},
        "ports": {"clk_i": "input", "rst_ni": "input", "req_valid_i": "input", "req_ready_o": "output",
                  "req_i": "input", "result_valid_o": "output", "result_ready_i": "input",
                  "result_o": "output", "event_valid_o": "output", "event_ready_i": "input",
                  "event_o": "output", **AXIL_PORTS},
        "widths": {"req_i": "CZA_CT_REQ_W", "result_o": "CZA_CT_RESULT_W", "event_o": "CZA_CT_EVENT_W",
                   "axil_req_i": "CZA_CT_AXIL_REQ_W", "axil_rsp_o": "CZA_CT_AXIL_RSP_W"},
    },
}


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


# packed fields run from the most significant bit down
def struct_fields(package, name, values):
    match = re.search(rf"typedef\s+struct\s+packed\s*\{{([^}}]*)\}}\s*{name}\s*;", package)
    if not match:
        fail(f"no packed struct {name}")
    fields = {}
    position = 0
    for line in reversed(match[1].splitlines()):
        line = line.split("//")[0].strip()
        if not line:
            continue
        field = re.fullmatch(r"(.+?)\s+(\w+)\s*;", line)
        if not field:
            fail(f"cannot read field '{line}' of {name}")
        width = type_width(field[1], package, values)
        fields[field[2]] = (position, width)
        position += width
    return dict(reversed(fields.items())), position


def select(position, width):
    return f"{position}" if width == 1 else f"{position} +: {width}"


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in BLOCKS:
        fail("usage: reset_ports.py acl|ct NETLIST HEADER")
    block, netlist, out = sys.argv[1:4]
    settings = BLOCKS[block]
    package = open(settings["package"]).read()
    values = constants(package)

    ports = port_widths(netlist, settings["top"])
    for port, direction in settings["ports"].items():
        if port not in ports:
            fail(f"netlist has no port {port}")
        if ports[port][0] != direction:
            fail(f"port {port} is an {ports[port][0]}, expected an {direction}")
    extra = sorted(set(ports) - set(settings["ports"]))
    if extra:
        fail(f"netlist ports not covered by the check: {' '.join(extra)}")

    structs = {}
    for port, struct in settings["structs"].items():
        structs[port], width = struct_fields(package, struct, values)
        if width != ports[port][1]:
            fail(f"{port} is {ports[port][1]} bits, its struct {width}")
    fields = {**structs["axil_req_i"], **structs["axil_rsp_o"]}
    for name in HANDSHAKES + ("ar_valid", "ar_addr", "r_ready", "r_data", "r_resp"):
        if name not in fields:
            fail(f"no AXI4-Lite field {name}")
    for name, (_, width) in structs["axil_rsp_o"].items():
        if name.endswith(("_valid", "_ready")) and width != 1:
            fail(f"handshake field {name} is {width} bits")

    lines = [f"`define {define} {ports[port][1]}" for port, define in settings["widths"].items()]
    if block == "acl":
        checks = ['check("key_ready_o", key_ready);', 'check("result_valid_o", result_valid);']
        checks += [f'check("axil_rsp_o.{name}", axil_rsp[{position}]);'
                   for name, (position, _) in structs["axil_rsp_o"].items()
                   if name.endswith(("_valid", "_ready"))]
        lines.append("`define CZA_CONTROL_CHECKS \\\n" + " \\\n".join(f"  {check}" for check in checks))
    else:
        for port, prefix in (("axil_req_i", "CZA_CT_AXIL_REQ"), ("axil_rsp_o", "CZA_CT_AXIL_RSP")):
            lines += [f"`define {prefix}_{name.upper()} {select(*field)}" for name, field in structs[port].items()]
    with open(out, "w") as header:
        header.write("\n".join(lines) + "\n")


main()
