#!/usr/bin/env python3
"""Pins and buses of a block's liberty abstracts against the ports of its elaborated RTL."""
import re
import sys

TOKEN = re.compile(r'\s*(?:("(?:[^"\\]|\\.)*")|([{}();:,])|([^\s{}();:,"]+))')


# the timing model lists the block's supply pins as plain input pins, and the RTL has no such ports
POWER_PINS = ("VDD", "VSS")


class LibertyError(Exception):
    pass


def tokens(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S).replace("\\\n", " ")
    position = 0
    while True:
        match = TOKEN.match(text, position)
        if not match or match.end() == position:
            if text[position:].strip():
                raise LibertyError("unreadable text at offset %d" % position)
            return
        position = match.end()
        yield (match.group(1) or match.group(2) or match.group(3)).strip('"')


def parse_group(stream, kind, name):
    group = {"kind": kind, "name": name, "attrs": {}, "groups": []}
    while True:
        word = next(stream, None)
        if word is None:
            raise LibertyError("group %s (%s) not closed" % (kind, name))
        if word == "}":
            return group
        mark = next(stream, None)
        if mark == ":":
            value = []
            for item in stream:
                if item == ";":
                    break
                value.append(item)
            group["attrs"][word] = " ".join(value)
        elif mark == "(":
            args = []
            for item in stream:
                if item == ")":
                    break
                if item != ",":
                    args.append(item)
            after = next(stream, None)
            if after == "{":
                group["groups"].append(parse_group(stream, word, args[0] if args else ""))
            elif after != ";":
                raise LibertyError("expected { or ; after %s (%s)" % (word, ", ".join(args)))
        else:
            raise LibertyError("unexpected %r after %r in %s (%s)" % (mark, word, kind, name))


def liberty_ports(path, cell_name):
    stream = tokens(open(path).read())
    if next(stream, None) != "library":
        raise LibertyError("no library group")
    name = []
    for item in stream:
        if item == ")":
            break
        name.append(item)
    if next(stream, None) != "{":
        raise LibertyError("library group without a body")
    library = parse_group(stream, "library", " ".join(name))

    widths = {}
    for group in library["groups"]:
        if group["kind"] == "type":
            attrs = group["attrs"]
            if "bit_width" in attrs:
                widths[group["name"]] = int(attrs["bit_width"])
            else:
                widths[group["name"]] = abs(int(attrs["bit_from"]) - int(attrs["bit_to"])) + 1
    cells = [g for g in library["groups"] if g["kind"] == "cell" and g["name"] == cell_name]
    if len(cells) != 1:
        raise LibertyError("%d cells named %s" % (len(cells), cell_name))

    ports = {}
    for group in cells[0]["groups"]:
        direction = group["attrs"].get("direction", "none")
        if group["kind"] == "bus":
            bus_type = group["attrs"].get("bus_type")
            if bus_type not in widths:
                raise LibertyError("bus %s has unknown type %s" % (group["name"], bus_type))
            ports[group["name"]] = [direction, widths[bus_type]]
        elif group["kind"] == "pin" and group["name"] in POWER_PINS:
            continue
        elif group["kind"] == "pin":
            # a bit-blasted port counts its bits
            bit = re.match(r"(.+)\[(\d+)\]$", group["name"])
            base = bit.group(1) if bit else group["name"]
            if base in ports:
                ports[base][1] += 1
            else:
                ports[base] = [direction, 1]
    return {name: tuple(value) for name, value in ports.items()}


def rtl_ports(path):
    ports = {}
    for line in open(path):
        match = re.match(r"(input|output|inout) \[(-?\d+):(-?\d+)\] (\S+)$", line.strip())
        if match:
            width = abs(int(match.group(2)) - int(match.group(3))) + 1
            ports[match.group(4)] = (match.group(1), width)
    return ports


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: check_abstract.py CELL PORTLIST LIBERTY...")
    cell, portlist, libraries = sys.argv[1], sys.argv[2], sys.argv[3:]
    problems = []
    try:
        expected = rtl_ports(portlist)
    except OSError as error:
        sys.exit("%s: %s" % (cell, error))
    if not expected:
        sys.exit("%s: no ports read from %s" % (cell, portlist))

    for library in libraries:
        try:
            found = liberty_ports(library, cell)
        except (OSError, LibertyError, ValueError, KeyError) as error:
            problems.append("%s: %s" % (library, error))
            continue
        for name in sorted(set(expected) | set(found)):
            if name not in found:
                problems.append("%s: port %s of the RTL has no pin" % (library, name))
            elif name not in expected:
                problems.append("%s: pin %s is not a port of the RTL" % (library, name))
            elif found[name] != expected[name]:
                problems.append("%s: %s is %s %d bits, the RTL has %s %d bits" %
                                ((library, name) + found[name] + expected[name]))

    for problem in problems:
        print(problem)
    print("%s: %d ports, %d liberty files, %d problems" %
          (cell, len(expected), len(libraries), len(problems)))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
