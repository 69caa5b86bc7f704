#!/usr/bin/env python3
"""Draws mutant lines once with shuf and appends them to the table; existing rows stay."""
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
# each block keeps its own table; the connection-tracking table is drawn with BLOCK=ct
BLOCK = os.environ.get("BLOCK", "acl")
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv") if BLOCK == "acl" else \
    os.path.join(ROOT, "dv", "ct", "mutants", "mutants.tsv")
UNITS = ["rtl/lookup", "rtl/update"] if BLOCK == "acl" else ["rtl/ct"]
COUNT = int(os.environ.get("COUNT", "30"))
SEED = os.environ.get("SEED", "changzhou" if BLOCK == "acl" else "changzhou-ct")

NOTE = ("# deliberate test bugs: each row is applied to a copy of the tree by run_mutants.sh,\n"
        "# never to the product, and the named test must fail on it\n")

# fixed operator list, tried in order; the first that applies to the line is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"~", ""),
    (r"!(?!=)", ""),
]
CONTROL = re.compile(r"valid|ready|done|count|credit|pointer|state|busy|full|empty|last|pop|push"
                     r"|grant|window|pending|free|alloc|start|wait|barrier")
SKIP = re.compile(r"^\s*(//|logic|localparam|parameter|input|output|typedef|import|module|end|begin"
                  r"|\)|\(|`|function|return|case|default)")


def candidates():
    for unit in UNITS:
        for name in sorted(os.listdir(os.path.join(ROOT, unit))):
            if not name.endswith(".sv") or (BLOCK == "ct" and name.endswith("_pkg.sv")):
                continue
            path = f"{unit}/{name}"
            in_assertions = False
            for number, text in enumerate(open(os.path.join(ROOT, path)), 1):
                if "`ifndef SYNTHESIS" in text:
                    in_assertions = True
                if in_assertions:
                    if "`endif" in text:
                        in_assertions = False
                    continue
                if SKIP.match(text) or not re.search(r"=|\?|\bif\b", text):
                    continue
                yield path, number, text.rstrip("\n")


def mutate(text):
    for pattern, replacement in OPERATORS:
        # nonblocking assignments are not comparisons
        probe = re.sub(r"^(\s*[\w\[\]\.:+\-\s]*?)<=", r"\1:=", text)
        if re.search(pattern, probe):
            index = re.search(pattern, probe).start()
            match = re.match(pattern, text[index:])
            if match:
                return text[:index] + replacement + text[index + len(match.group(0)):]
    return None


def ct_test_for(path):
    name = os.path.basename(path)
    for part, test in (("cza_ct_tcp", "invalid_tcp"), ("cza_ct_aging", "aging"),
                       ("event", "event_drops"), ("cmd_flush", "commands"),
                       ("cmd_", "commands"), ("axil", "command_errors"),
                       ("regs", "registers"), ("counters", "registers"),
                       ("sum_tree", "registers"), ("rsp_fifo", "commands"),
                       ("relocate", "relocation"), ("room_flags", "relocation"),
                       ("bank", "unit_bank")):
        if part in name:
            return test
    return "established"


def test_for(path):
    if BLOCK == "ct":
        return ct_test_for(path)
    if "bank_dispatch" in path or "dispatch_channel" in path:
        return "unit_dispatch"
    if "reorder_resolve" in path or "max_tree" in path:
        return "unit_reorder"
    if "cmd_frontend" in path:
        return "framing"
    if "cmd_decode" in path:
        return "command_errors"
    if "cleanup" in path or "generation" in path:
        return "hitless_readd"
    return "line_rate"


def main():
    rows = []
    if os.path.exists(TABLE):
        rows = [line.rstrip("\n").split("\t") for line in open(TABLE)
                if not line.startswith("#")][1:]
    taken = {(row[1], row[2]) for row in rows}
    lines = list(candidates())
    seed_file = os.path.join("/tmp", "cza_mutant_seed")
    with open(seed_file, "wb") as handle:
        handle.write((SEED * (1 << 16)).encode()[:1 << 20])
    keyed = "\n".join(f"{p}\t{n}" for p, n, _ in lines)
    order = subprocess.run(["shuf", f"--random-source={seed_file}"], input=keyed, text=True,
                           capture_output=True, check=True).stdout.split("\n")
    text_of = {(p, str(n)): t for p, n, t in lines}
    want = {"control": COUNT // 2, "data": COUNT - COUNT // 2}
    added = []
    for entry in order:
        if not entry or sum(want.values()) == 0:
            continue
        path, number = entry.split("\t")
        if (path, number) in taken:
            continue
        text = text_of[(path, number)]
        kind = "control" if CONTROL.search(text) else "data"
        if want[kind] == 0:
            continue
        new = mutate(text)
        if new is None or new == text:
            continue
        want[kind] -= 1
        added.append([path, number, kind, text.strip(), new.strip(), test_for(path)])
    with open(TABLE, "a" if rows else "w") as handle:
        if not rows:
            handle.write(NOTE)
            handle.write("id\tfile\tline\tkind\told\tnew\ttest\n")
        for offset, row in enumerate(added, len(rows) + 1):
            handle.write("\t".join([f"M{offset:02d}"] + row) + "\n")
    print(f"drew {len(added)} mutants into {os.path.relpath(TABLE, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
