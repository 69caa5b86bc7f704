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
        widths[name] = int(high) - int(low) + 1 if high else 1
    return widths


def type_width(type_text, package):
    type_text = type_text.strip()
    if type_text == "logic":
        return 1
    match = re.fullmatch(r"logic\s*\[(\d+):(\d+)\]", type_text)
    if match:
        return int(match[1]) - int(match[2]) + 1
    match = re.search(rf"typedef\s+enum\s+logic\s*\[(\d+):(\d+)\]\s*\{{[^}}]*\}}\s*{type_text}\s*;",
                      package)
    if match:
        return int(match[1]) - int(match[2]) + 1
    fail(f"cannot size field type '{type_text}'")


def struct_fields(package, name):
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
        fields.append((field[2], type_width(field[1], package)))
    return fields


def main():
    netlist, package_file, out = sys.argv[1:4]
    package = open(package_file).read()
    widths = port_widths(netlist, "cza_gate_top")
    for port in ("clk_i", "rst_ni", "key_valid_i", "key_ready_o", "key_i", "result_valid_o",
                 "result_ready_i", "result_o", "axil_req_i", "axil_rsp_o"):
        if port not in widths:
            fail(f"netlist has no port {port}")

    fields = struct_fields(package, "cza_axil_rsp_t")
    rsp_width = sum(width for _, width in fields)
    if rsp_width != widths["axil_rsp_o"]:
        fail(f"cza_axil_rsp_t is {rsp_width} bits, axil_rsp_o {widths['axil_rsp_o']}")

    # packed fields run from the most significant bit down
    checks = ['check("key_ready_o", key_ready);', 'check("result_valid_o", result_valid);']
    position = rsp_width
    for name, width in fields:
        position -= width
        if name.endswith("_valid") or name.endswith("_ready"):
            if width != 1:
                fail(f"handshake field {name} is {width} bits")
            checks.append(f'check("axil_rsp_o.{name}", axil_rsp[{position}]);')
    if len(checks) < 7:
        fail("fewer handshake fields in cza_axil_rsp_t than expected")

    with open(out, "w") as header:
        header.write(f"`define CZA_KEY_W {widths['key_i']}\n")
        header.write(f"`define CZA_RESULT_W {widths['result_o']}\n")
        header.write(f"`define CZA_REQ_W {widths['axil_req_i']}\n")
        header.write(f"`define CZA_RSP_W {rsp_width}\n")
        header.write("`define CZA_CONTROL_CHECKS \\\n")
        header.write(" \\\n".join(f"  {check}" for check in checks) + "\n")


main()
