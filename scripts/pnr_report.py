#!/usr/bin/env python3
"""Summary of the layout runs under one folder, failing on any missing or unreadable report or missed check."""
import json
import re
import sys
from pathlib import Path

out = Path(sys.argv[1])
units = sys.argv[2:]
CORNER_LINE = re.compile(r"(setup|hold) (WC|BC) slack (-?\d+(?:\.\d+)?) ps from (\S+) to (\S+)$")
COUNT_LINE = re.compile(r"(flops|unrouted nets) (\d+)$")


class ReportError(Exception):
    pass


def metrics(path):
    if not path.is_file():
        raise ReportError("missing %s" % path)
    try:
        return json.loads(path.read_text())
    except ValueError as error:
        raise ReportError("cannot parse %s: %s" % (path, error))


def metric(table, path, key, kind=float):
    if key not in table:
        raise ReportError("no %s in %s" % (key, path))
    return kind(table[key])


def corners(path):
    if not path.is_file():
        raise ReportError("missing %s" % path)
    slack = {}
    counts = {}
    for line in path.read_text().splitlines():
        match = CORNER_LINE.match(line)
        if match:
            slack[match.group(1), match.group(2)] = (float(match.group(3)), match.group(4), match.group(5))
            continue
        match = COUNT_LINE.match(line)
        if match:
            counts[match.group(1)] = int(match.group(2))
            continue
        raise ReportError("cannot parse line of %s: %s" % (path, line))
    for check in [("setup", "WC"), ("hold", "BC"), ("setup", "BC"), ("hold", "WC")]:
        if check not in slack:
            raise ReportError("no %s slack at %s in %s" % (check[0], check[1], path))
    for count in ["flops", "unrouted nets"]:
        if count not in counts:
            raise ReportError("no %s count in %s" % (count, path))
    return slack, counts


def summary(unit):
    logs = out / unit / "logs/asap7" / unit / "base"
    reports = out / unit / "reports/asap7" / unit / "base"
    route_path = logs / "5_2_route.json"
    route = metrics(route_path)
    finish_path = logs / "6_report.json"
    finish = metrics(finish_path)
    slack, counts = corners(reports / "6_corners.rpt")
    row = {
        "unit": unit,
        "cells": metric(finish, finish_path, "finish__design__instance__count__stdcell", int),
        "macros": metric(finish, finish_path, "finish__design__instance__count__macros", int),
        "flops": counts["flops"],
        "area": metric(finish, finish_path, "finish__design__instance__area"),
        "util": 100 * metric(finish, finish_path, "finish__design__instance__utilization"),
        "setup": slack["setup", "WC"],
        "hold": slack["hold", "BC"],
        "drc": metric(route, route_path, "detailedroute__route__drc_errors", int),
        "unrouted": counts["unrouted nets"],
    }
    misses = []
    if row["drc"] != 0:
        misses.append("%d routing DRC violations" % row["drc"])
    if row["unrouted"] != 0:
        misses.append("%d nets not routed" % row["unrouted"])
    if row["setup"][0] < 0:
        misses.append("setup at WC %.1f ps, %s to %s" % row["setup"])
    if row["hold"][0] < 0:
        misses.append("hold at BC %.1f ps, %s to %s" % row["hold"])
    return row, misses


failed = False
print("%-11s %8s %6s %7s %10s %7s %10s %10s %5s" % (
    "unit", "cells", "macros", "flops", "area um2", "util %", "setup WC", "hold BC", "DRC"))
for unit in units:
    try:
        row, misses = summary(unit)
    except ReportError as error:
        print("%-11s report error: %s" % (unit, error))
        failed = True
        continue
    print("%-11s %8d %6d %7d %10.1f %7.1f %10.1f %10.1f %5d" % (
        unit, row["cells"], row["macros"], row["flops"], row["area"], row["util"], row["setup"][0],
        row["hold"][0], row["drc"]))
    for miss in misses:
        print("%-11s miss: %s" % (unit, miss))
        failed = True
sys.exit(1 if failed else 0)
