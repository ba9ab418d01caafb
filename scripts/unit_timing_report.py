#!/usr/bin/env python3
"""Summary of the unit timing runs: worst path of each unit, paths from an input port to an output port
without a flop, and the failing endpoints of each unit by start and end.

Fails on a unit without results, on negative slack and on a path from port to port outside the queues,
which are partitions of the scheduler and whose pick is timed in the scheduler's run."""
import os
import sys

PARTITIONS = {"phc_sch_rq", "phc_sch_wq"}

out, units = sys.argv[1], sys.argv[2:]
worst, through, failing, errors = {}, [], [], []
for unit in units:
    path = os.path.join(out, unit, "unit_timing.txt")
    if not os.path.exists(path):
        errors.append("%s: no results" % unit)
        continue
    for line in open(path):
        fields = line.split()
        if fields[1:2] == ["worst"] and len(fields) == 5:
            worst[unit] = (float(fields[2]), fields[3], fields[4])
        elif fields[1:2] == ["through"]:
            through.append((unit, fields[2], fields[3], int(fields[4]), float(fields[5]), float(fields[6])))
        elif fields[1:2] == ["failing"]:
            failing.append((unit, fields[2], fields[3], int(fields[4]), float(fields[5])))
        else:
            errors.append(line.strip())
    if unit not in worst and not any(e.startswith(unit) for e in errors):
        errors.append("%s: no constrained path" % unit)

print("worst data path at the slow corner before placement (ps)")
print("%-11s %9s  %s" % ("unit", "slack", "start -> end"))
for unit in units:
    if unit in worst:
        slack, start, end = worst[unit]
        print("%-11s %9.1f  %s -> %s" % (unit, slack, start, end))

print("\npaths from an input port to an output port without a flop (delay inside the unit, ps)")
print("%-11s %-28s %-28s %5s %8s %9s" % ("unit", "input", "output", "bits", "delay", "slack"))
for unit, start, end, bits, delay, slack in sorted(through, key=lambda t: (t[0], t[5])):
    print("%-11s %-28s %-28s %5d %8.1f %9.1f" % (unit, start, end, bits, delay, slack))
if not through:
    print("none")

print("\nfailing endpoints by start and end")
print("%-11s %-44s %-44s %6s %9s" % ("unit", "start", "end", "ends", "slack"))
for unit, start, end, count, slack in sorted(failing, key=lambda t: (t[0], t[4])):
    print("%-11s %-44s %-44s %6d %9.1f" % (unit, start, end, count, slack))
if not failing:
    print("none")

for error in errors:
    print(error)
bad = errors or failing or any(t[0] not in PARTITIONS for t in through)
sys.exit(1 if bad else 0)
