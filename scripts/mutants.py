#!/usr/bin/env python3
"""Planted-fault table tool: draw rows, apply one row to a copy of the tree, prove a row equivalent."""
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"), (">=", ">"), ("<=", "<"),
    (" > ", " >= "), (" < ", " <= "), ("+ 1'b1", "- 1'b1"), ("- 1'b1", "+ 1'b1"),
    ("1'b1;", "1'b0;"), ("1'b0;", "1'b1;"), (" & ", " | "), (" | ", " & "), ("!", ""), ("~", ""),
]
CONTROL = re.compile(r"\bif\b|\bcase\b|valid|ready|_ok\b|grant|state|claim|force|hold|busy|empty|full")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]


def candidates(unit):
    rows = []
    for path in sorted(Path("rtl", unit).glob("*.v")):
        in_reset = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            body = text.split("//")[0]
            # reset branches are skipped: a wrong reset value is found by the random initial state
            if "rst_n" in body:
                in_reset = "if (!rst_n)" in body
                continue
            if in_reset:
                in_reset = not re.match(r"\s*end else", body)
                continue
            if not body.strip() or re.match(r"\s*(input|output|wire|reg|integer|localparam|parameter|`)", body):
                continue
            if "begin :" in body:
                continue
            # a nonblocking assignment is not a comparison
            nba = re.match(r"\s*[\w\[\]\.:+*()%{}, -]+?\s*<=", body)
            start = nba.end() if nba else 0
            for old, new in OPERATORS:
                where = body.find(old, start)
                if where >= 0:
                    rows.append((str(path), number, text, text[:where] + new + text[where + len(old):]))
                    break
    return rows


def draw(table, unit, count, seed, test):
    rows = read(table)
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidates(unit) if (c[0], str(c[1])) not in taken]
    lines = "\n".join(f"{i}" for i in range(len(pool)))
    order = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:{seed} -nosalt"
         " </dev/zero 2>/dev/null)"],
        input=lines, capture_output=True, text=True, check=True).stdout.split()
    picked_control, picked_data = [], []
    for index in map(int, order):
        path, number, old, new = pool[index]
        kind = "control" if CONTROL.search(old) else "data"
        bucket = picked_control if kind == "control" else picked_data
        if len(bucket) < (count + 1) // 2:
            bucket.append((path, number, kind, old, new))
        if len(picked_control) + len(picked_data) >= count:
            break
    next_id = 1 + max([int(r["id"]) for r in rows] or [0])
    for path, number, kind, old, new in picked_control + picked_data:
        rows.append(dict(id=next_id, unit=unit, file=path, line=number, kind=kind,
                         old=old.strip(), new=new.strip(), test=test))
        next_id += 1
    write(table, rows)


def apply(table, ident, root):
    row = next(r for r in read(table) if r["id"] == ident)
    path = Path(root, row["file"])
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # the line may have moved with edits above it; it is gone only if its text is not unique
        moved = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(moved) != 1:
            print(f"mutant {ident}: line gone")
            return 2
        number = moved[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return 0


def prove(config, root, copy):
    """Run eqy on a faulted copy against the untouched tree. Only a completed proof passes."""
    gold = Path(copy, "gold")
    shutil.rmtree(gold, ignore_errors=True)
    shutil.copytree(Path(root, "rtl"), gold / "rtl")
    try:
        result = subprocess.run(["eqy", "-f", "-j", "1", "-d", "eqy", str(Path(root, config))], cwd=copy,
                                capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        print("time-out")
        return 1
    except FileNotFoundError:
        print("no-eqy")
        return 1
    Path(copy, "eqy.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and Path(copy, "eqy", "PASS").exists():
        print("equivalent")
        return 0
    print("not-proved")
    return 1


def read(table):
    if not Path(table).exists():
        return []
    with open(table, newline="") as handle:
        return [r for r in csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t")]


def write(table, rows):
    with open(table, "w", newline="") as handle:
        handle.write("# deliberate test bugs: each row is a planted fault applied only to a copy of the tree\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    if sys.argv[1] == "draw":
        draw(sys.argv[2], sys.argv[3], int(sys.argv[4]), sys.argv[5], sys.argv[6])
    elif sys.argv[1] == "apply":
        sys.exit(apply(sys.argv[2], sys.argv[3], sys.argv[4]))
    elif sys.argv[1] == "prove":
        sys.exit(prove(sys.argv[2], sys.argv[3], sys.argv[4]))
