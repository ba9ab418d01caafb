#!/usr/bin/env python3
"""Port budgets of the scheduler's queues from the times that make synth-units measures at their pins in the
scheduler's synthesis (queue_boundary.txt, syn/asap7/queue_boundary.tcl).

Every path through a queue pin is cut at the queue pins it crosses. Its setup slack is shared evenly among the
pieces, whether a queue's or the scheduler's logic between them, and its hold slack evenly among the queues'
pieces. Paths are taken in order of slack, so a pin gets its time from the tightest path through it, and a
later path keeps the times already given and shares what is left between them. The result is one time per
pin and check in the scheduler's frame, which constraints.sdc turns into port delays.

usage: queue_budgets.py queue_boundary.txt queue_budgets.tcl"""
import math
import sys
from collections import defaultdict

SCHEDULER = "phc_sch"
STEP = 5

# the side whose rounding costs the queue: a later input, an earlier output, and the reverse for hold
ROUND_UP = {("setup", "input"): True, ("setup", "output"): False,
            ("hold", "input"): False, ("hold", "output"): True}


def fail(message):
    sys.exit("queue_budgets.py: %s" % message)


def parse(name):
    pins, paths, absent = {}, defaultdict(set), {}
    try:
        lines = open(name).read().splitlines()
    except OSError as error:
        fail("cannot read %s: %s" % (name, error))
    for number, line in enumerate(lines, 1):
        fields = line.split()
        try:
            check = fields[0]
            if check not in ("setup", "hold"):
                raise ValueError
            if fields[1] == "path":
                crossings = []
                for token in fields[7:-2]:
                    queue, port, direction, arrival = token.split(":")
                    crossings.append((queue, port, direction, float(arrival)))
                paths[check].add((float(fields[2]), fields[3], fields[4], fields[5], float(fields[6]),
                                  tuple(crossings), fields[-2], float(fields[-1])))
            elif len(fields) == 5 and fields[4] in ("unconnected", "unconstrained"):
                absent[(check, fields[1], fields[2])] = (fields[3], fields[4])
            elif len(fields) == 7:
                pins[(check, fields[1], fields[2])] = (fields[3], int(fields[4]), float(fields[5]),
                                                      float(fields[6]))
            else:
                raise ValueError
        except (ValueError, IndexError):
            fail("%s:%d: cannot parse: %s" % (name, number, line))
    if not pins or not paths["setup"] or not paths["hold"]:
        fail("%s has no setup or no hold figures" % name)
    return pins, paths, absent


def regions(path):
    """The partition of each piece of a path, checked against the direction of every crossing."""
    slack, start, end, region, launch, crossings, end_region, end_arrival = path
    result = [region]
    for queue, port, direction, arrival in crossings:
        if direction == "output":
            if region != queue:
                fail("path from %s leaves %s by %s while in %s" % (start, queue, port, region))
            region = SCHEDULER
        else:
            if region == queue:
                # a net of the queue's own output into its own input, whose output pin is not on the path
                result.append(SCHEDULER)
            elif region != SCHEDULER:
                fail("path from %s enters %s by %s while in %s" % (start, queue, port, region))
            region = queue
        result.append(region)
    if region != end_region:
        fail("path from %s to %s ends in %s, not %s" % (start, end, end_region, region))
    return result


def split(check, pins, paths):
    """Time of every pin in the scheduler's frame, and the pieces that a later path found short."""
    sign = 1.0 if check == "setup" else -1.0
    times, clamped, short = {}, [], []
    paths = sorted(paths)
    for path in paths:
        slack, start, end, region, launch, crossings, end_region, end_arrival = path
        parts = regions(path)
        # a crossing into the queue's own input from its own output adds a piece of no length
        points, offset = [], 0
        for index, crossing in enumerate(crossings):
            if parts[index + offset + 1] == SCHEDULER and crossing[2] == "input":
                points.append(None)
                offset += 1
            points.append(crossing)
        weights = [1.0 if check == "setup" or part != SCHEDULER else 0.0 for part in parts]

        # margin is the share of the slack spent before a point, fixed at the pins already given a time
        margin = [0.0] + [None] * len(points) + [slack]
        for index, point in enumerate(points, 1):
            if point is None:
                continue
            key = (point[0], point[1])
            if key in times:
                margin[index] = sign * (times[key] - point[3])
        anchors = [index for index, value in enumerate(margin) if value is not None]
        for low, high in zip(anchors, anchors[1:]):
            total = sum(weights[low:high])
            for index in range(low + 1, high):
                share = sum(weights[low:index]) / total if total else 0.0
                margin[index] = margin[low] + (margin[high] - margin[low]) * share

        for index, point in enumerate(points, 1):
            if point is None or (point[0], point[1]) in times:
                continue
            queue, port, direction, arrival = point
            time = arrival + sign * margin[index]
            # one time serves every bit and path of the pin, so it stays between the latest arrival and the
            # earliest requirement (setup) or the earliest arrival and the latest requirement (hold)
            count, arrival_extreme, required_extreme = pins[(check, queue, port)][1:]
            low, high = (arrival_extreme, required_extreme)[::int(sign)]
            if low <= high and not low <= time <= high:
                clamped.append(max(low - time, time - high))
                time = min(max(time, low), high)
            elif low > high and check == "hold":
                # a pin that the flat netlist already misses hold at keeps its earliest arrival, so the
                # receiving side, whose short paths can be delayed apart from the long ones, repairs it
                time = arrival_extreme
            times[(queue, port)] = time

    relax(check, times, pins, paths)

    for path in paths:
        slack, start, end, region, launch, crossings, end_region, end_arrival = path
        if slack < 0:
            continue
        previous = 0.0
        for queue, port, direction, arrival in crossings + ((None, None, None, end_arrival),):
            value = slack if queue is None else sign * (times[(queue, port)] - arrival)
            if value < previous - 0.5:
                short.append((value - previous, slack, start, end, port))
            previous = max(previous, value)
    return times, clamped, short


def relax(check, times, pins, paths):
    """Times that a later path found inconsistent, where the time that one pin passes on and the time that the
    next pin assumes leave less than the delay between them (setup) or more (hold). The shortfall is taken
    from both pins evenly, within their ranges, until every pair of pins on a path fits."""
    sign = 1.0 if check == "setup" else -1.0
    delays = {}
    for slack, start, end, region, launch, crossings, end_region, end_arrival in paths:
        for first, second in zip(crossings, crossings[1:]):
            key = ((first[0], first[1]), (second[0], second[1]))
            delay = second[3] - first[3]
            delays[key] = max(delays.get(key, delay), delay) if check == "setup" else \
                min(delays.get(key, delay), delay)
    ranges = {}
    for key in times:
        low, high = pins[(check,) + key][2:][::int(sign)]
        ranges[key] = (low, high) if low <= high else (times[key], times[key])
    for _ in range(100):
        moved = False
        for (first, second), delay in delays.items():
            shortfall = sign * (delay - (times[second] - times[first]))
            if shortfall <= 0.05:
                continue
            # setup moves the later pin later and the earlier pin earlier, hold the reverse
            room_second = sign * (ranges[second][int(sign > 0)] - times[second])
            room_first = sign * (times[first] - ranges[first][int(sign < 0)])
            second_move = min(shortfall / 2, max(room_second, 0.0))
            first_move = min(shortfall - second_move, max(room_first, 0.0))
            second_move = min(shortfall - first_move, max(room_second, 0.0))
            if first_move + second_move > 0.05:
                times[second] += sign * second_move
                times[first] -= sign * first_move
                moved = True
        if not moved:
            break


def rounded(value, up):
    step = math.ceil(value / STEP - 1e-9) if up else math.floor(value / STEP + 1e-9)
    return int(step * STEP)


def connections(paths):
    """Worst slack of every connection from a queue output to a queue input, for the report."""
    worst = {}
    for slack, start, end, region, launch, crossings, end_region, end_arrival in paths:
        for first, second in zip(crossings, crossings[1:]):
            if first[2] == "output" and second[2] == "input":
                key = (first[0], first[1], second[0], second[1])
                worst[key] = min(worst.get(key, slack), slack)
    return worst


def main():
    if len(sys.argv) != 3:
        fail("usage: queue_budgets.py queue_boundary.txt queue_budgets.tcl")
    pins, paths, absent = parse(sys.argv[1])
    table = defaultdict(dict)
    for check in ("setup", "hold"):
        times, clamped, short = split(check, pins, paths[check])
        for (queue, port), time in times.items():
            direction = pins[(check, queue, port)][0]
            entry = table[queue].setdefault(port, [direction, "-", "-"])
            entry[1 if check == "setup" else 2] = rounded(time, ROUND_UP[(check, direction)])
        failing = [path[0] for path in paths[check] if path[0] < 0]
        print("%s: %d paths, %d pins, %d kept within their range by up to %.1f ps, %d paths with negative "
              "slack down to %.1f ps" % (check, len(paths[check]), len(times), len(clamped),
                                         max(clamped, default=0.0), len(failing), min(failing, default=0.0)))
        for missing, slack, start, end, port in sorted(short, key=lambda item: item[:4])[:20]:
            print("%s path %s -> %s (slack %.1f) is %.1f ps short before %s" %
                  (check, start, end, slack, -missing, port or "its end"))

    with open(sys.argv[2], "w") as out:
        out.write("# generated by scripts/queue_budgets.py from queue_boundary.txt of make synth-units "
                  "for phc_sch\n")
        out.write("# port {direction setup hold}: times in ps in the scheduler's frame\n")
        out.write("set phc_queue_times {\n")
        for queue in sorted(table):
            out.write("  %s {\n" % queue)
            for port in sorted(table[queue]):
                out.write("    %s {%s %s %s}\n" % (port, *table[queue][port]))
            out.write("  }\n")
        out.write("}\n")

    print("queue pin times in the scheduler's frame (ps), setup and hold")
    for queue in sorted(table):
        for port in sorted(table[queue]):
            direction, setup, hold = table[queue][port]
            print("%-11s %-28s %-6s %6s %6s" % (queue, port, direction, setup, hold))
    for (check, queue, port), (direction, reason) in sorted(absent.items()):
        if check == "setup":
            print("%-11s %-28s %-6s %s, default unit budget" % (queue, port, direction, reason))
    print("\nconnections from a queue output to a queue input, worst setup slack (ps)")
    for (queue, port, other, other_port), slack in sorted(connections(paths["setup"]).items(),
                                                           key=lambda item: (item[1], item[0])):
        print("%-11s %-24s -> %-11s %-26s %7.1f" % (queue, port, other, other_port, slack))


if __name__ == "__main__":
    main()
