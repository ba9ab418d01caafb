#!/usr/bin/env python3
"""Write the scheduler's layout split: one wrapper per queue instance, and a copy of phc_sch that
instantiates the wrappers, so that each queue can be laid out on its own and placed as a hard macro."""
import re
import sys
from pathlib import Path

root = Path(sys.argv[1])
out = Path(sys.argv[2])
out.mkdir(parents=True, exist_ok=True)
sch = (root / "rtl/sch/phc_sch.v").read_text()
queue = (root / "rtl/sch/phc_sch_queue.v").read_text()

# integer constants that a queue parameter may name
constants = {}
for source in [sch] + [p.read_text() for p in sorted((root / "rtl/include").glob("*.vh"))]:
    for name, value in re.findall(r"localparam\s+integer\s+(\w+)\s*=\s*(\d+)\s*;", source):
        constants.setdefault(name, int(value))

# queue ports, as declared
header = re.search(r"module\s+phc_sch_queue\s*#\((.*?)\)\s*\((.*?)\);", queue, re.S)
if not header:
    sys.exit("phc_sch_queue header not found")
defaults = dict(re.findall(r"parameter\s+integer\s+(\w+)\s*=\s*(\d+)", header.group(1)))
ports = re.findall(r"\b(input|output)\s+(?:wire|reg)?\s*(\[[^\]]*\])?\s*(\w+)", header.group(2))
if not ports:
    sys.exit("no ports of phc_sch_queue found")

instances = list(re.finditer(r"phc_sch_queue\s*#\((.*?)\)\s*(u_\w+)\s*\(", sch, re.S))
if sorted(m.group(2) for m in instances) != ["u_rq", "u_wq"]:
    sys.exit("expected the queue instances u_rq and u_wq in phc_sch")

split = sch
for match in instances:
    wrapper = "phc_sch_" + match.group(2)[2:]
    values = dict(defaults)
    for name, value in re.findall(r"\.(\w+)\s*\(([^()]*)\)", match.group(1)):
        value = value.strip()
        if value.isdigit():
            values[name] = int(value)
        elif value in constants:
            values[name] = constants[value]
        else:
            sys.exit("cannot resolve parameter %s = %s of %s" % (name, value, match.group(2)))
    lines = ["module %s #(" % wrapper]
    lines.append(",\n".join("    parameter integer %s = %s" % (k, v) for k, v in values.items()))
    lines.append(") (")
    lines.append(",\n".join("    %s wire %s %s" % (d, w or "", n) for d, w, n in ports))
    lines.append(");")
    lines.append("")
    lines.append("  phc_sch_queue #(")
    lines.append(",\n".join("      .%s(%s)" % (k, k) for k in values))
    lines.append("  ) u_queue (")
    lines.append(",\n".join("      .%s(%s)" % (n, n) for _, _, n in ports))
    lines.append("  );")
    lines.append("")
    lines.append("endmodule")
    (out / (wrapper + ".v")).write_text("\n".join(lines) + "\n")
    split = split.replace(match.group(0), "%s %s (" % (wrapper, match.group(2)))
(out / "phc_sch.v").write_text(split)
