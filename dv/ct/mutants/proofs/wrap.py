#!/usr/bin/env python3
"""Fills a proof wrapper template with the parameter and port list of a unit."""
import re
import sys

source, template = sys.argv[1], sys.argv[2]
text = open(source).read()
match = re.search(r"^module\s+\w+(.*?^\);)", text, re.S | re.M)
if not match:
    sys.exit(f"no module header in {source}")
print(open(template).read().replace("@PORTS@", match.group(1).strip("\n")), end="")
