#!/usr/bin/env python3
"""Path list of an ideal-clock run: failing endpoints grouped by unit and start, wide nets counted out.

Step 1 (groups): reads failing.rpt of a synthesis run and writes the worst endpoint of every group to
ends.txt. Step 2 (rows): reads the paths that synth_paths.tcl reported to those endpoints and prints one
row a group. A stage that drives 16 loads or more counts at 100 ps and the stage behind it at 60 ps at
most; a path that still misses the period is logic depth.
"""
import collections
import re
import sys

WIDE_LOADS = 16
WIDE_DELAY = 100.0
BEHIND_DELAY = 60.0
# units whose submodules get groups of their own
SPLIT_UNITS = ("u_trk", "u_dbg", "u_dbuf")


def failing(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            match = re.match(r"Endpoint (\S+), slack (-?[0-9.]+), from (\S+)", line)
            if match:
                rows.append((match.group(1).rstrip(","), float(match.group(2)), match.group(3)))
    if not rows:
        sys.exit("no failing endpoint in %s" % path)
    return rows


def group_name(pin):
    name = re.sub(r"\$_\w+_/\w+$", "", pin)
    name = re.sub(r"/\w+$", "", name)
    return re.sub(r"\[\d+\]", "[]", name)


def unit(pin):
    parts = pin.split(".")
    if parts[0] in SPLIT_UNITS and len(parts) > 2 and parts[1].startswith("u_"):
        return ".".join(parts[:2])
    return parts[0]


def groups(rows):
    found = collections.defaultdict(list)
    for end, slack, start in rows:
        found[(unit(end), group_name(start))].append((slack, end))
    return sorted(found.items(), key=lambda item: min(item[1])[0])


def paths(path):
    """Slack, stage delays and fan-outs of every path in a report, by endpoint."""
    text = open(path).read()
    found = {}
    for block in re.split(r"\n(?=Endpoint )", text):
        if not block.startswith("Endpoint"):
            continue
        lines = block.splitlines()
        end = lines[0].split()[1].rstrip(",")
        stages = []
        for line in lines:
            match = re.match(r"\s+(-?[0-9.]+)\s+[0-9.]+\s+[v^]\s+(\d+)\s+[0-9.]+\s+[0-9.]+\s+\S", line)
            if match:
                stages.append((float(match.group(1)), int(match.group(2))))
        if not stages:
            sys.exit("no stages read for %s" % end)
        found[end] = stages
    return found


def wide_gain(stages):
    gain = 0.0
    loads = []
    for index, (delay, fanout) in enumerate(stages):
        if fanout >= WIDE_LOADS:
            loads.append(fanout)
            gain += max(0.0, delay - WIDE_DELAY)
            if index + 1 < len(stages):
                gain += max(0.0, stages[index + 1][0] - BEHIND_DELAY)
    return gain, loads


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "groups":
        with open(sys.argv[3], "w") as handle:
            for _, ends in groups(failing(sys.argv[2])):
                handle.write(min(ends)[1] + "\n")
        return
    if len(sys.argv) != 4 or sys.argv[1] != "rows":
        sys.exit("usage: synth_paths.py groups FAILING ENDS | rows FAILING PATHS")
    reported = paths(sys.argv[3])
    print("slack ps\tendpoints\tcells\twide nets\twide nets at 100 ps\tcause\tfrom\tunit\tworst endpoint\tend groups")
    for (unit_name, start), ends in groups(failing(sys.argv[2])):
        slack, end = min(ends)
        if end not in reported:
            sys.exit("no path reported to %s" % end)
        stages = reported[end]
        gain, loads = wide_gain(stages)
        counted = slack + gain
        cause = "logic depth" if counted < 0 else "wide nets"
        kinds = collections.Counter(group_name(e).split(".")[-1] for _, e in ends)
        print("%.1f\t%d\t%d\t%s\t%+.1f\t%s\t%s\t%s\t%s\t%s" % (
            slack, len(ends), len(stages) - 1, ", ".join(map(str, loads)) or "none", counted, cause,
            start, unit_name, end, ", ".join("%s %d" % item for item in kinds.most_common(4))))


if __name__ == "__main__":
    main()
