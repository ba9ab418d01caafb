#!/usr/bin/env python3
"""Sum the synthesized cells and flops of each unit from the flow's hierarchical statistics."""
import re
import sys
from collections import defaultdict

UNITS = ["u_fe", "u_rrp", "u_fpu", "u_regs", "u_sch", "u_btt", "u_ref", "u_rst_sync", "u_sync"]
cells = defaultdict(int)
flops = defaultdict(int)
module = None
for line in open(sys.argv[1]):
    head = re.match(r"=== (.+) ===", line)
    if head:
        module = head.group(1)
        continue
    if module is None or module.startswith("design"):
        continue
    path = module.split("$", 1)[1] if "$" in module else "phc_top"
    unit = next((u for u in UNITS if re.search(r"\b%s\b" % re.escape(u), path)), "top")
    count = re.match(r"\s+(\d+)\s+\S+\s+cells$", line)
    if count:
        cells[unit] += int(count.group(1))
    dff = re.match(r"\s+(\d+)\s+\S+\s+DFF\S*", line)
    if dff:
        flops[unit] += int(dff.group(1))
print("%-12s %10s %8s" % ("unit", "cells", "flops"))
for unit in sorted(cells, key=lambda u: -cells[u]):
    print("%-12s %10d %8d" % (unit, cells[unit], flops[unit]))
print("%-12s %10d %8d" % ("total", sum(cells.values()), sum(flops.values())))
