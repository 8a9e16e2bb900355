#!/usr/bin/env python3
"""Merge the coverage runs, print line and branch coverage by module and the cover points."""

import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

KINDS = ("line", "branch")


def merge(out, inputs):
    subprocess.run(["verilator_coverage", "--write", str(out)] + [str(p) for p in inputs],
                   check=True, stdout=subprocess.DEVNULL)


def data_lines(path):
    """the point lines of a data file; any other line but the header is an error"""
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if line.startswith("# SystemC::Coverage"):
            continue
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line {line[:60]!r}")
        rows.append(match)
    return rows


def read_points(path):
    """Points of one data file, keyed by their fields without the instance."""
    points = {}
    for match in data_lines(path):
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        count = int(match.group(2))
        fields.pop("h", None)
        # Verilator names each parameter set of a module apart (gha_fifo__W39_D20).
        if "page" in fields:
            kind, _, module = fields["page"].partition("/")
            fields["page"] = f"{kind}/{module.split('__')[0]}"
        key = tuple(sorted(fields.items()))
        points[key] = points.get(key, 0) + count
    return [(dict(key), count) for key, count in points.items()]


def module_table(points):
    """hit and total points of each module and kind, a code point counted once over instances"""
    table = defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    for fields, count in points:
        kind = fields.get("t")
        if kind not in KINDS:
            continue
        module = fields["page"].split("/", 1)[1]
        table[module][kind][1] += 1
        if count > 0:
            table[module][kind][0] += 1
    return table


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def print_table(title, table, minimum):
    print(f"\n{title}")
    print(f"  {'module':24} {'lines':>17} {'branches':>17}")
    totals = {kind: [0, 0] for kind in KINDS}
    for module in sorted(table):
        cells = []
        low = False
        for kind in KINDS:
            hit, total = table[module][kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit:5}/{total:<5} {percent(hit, total):5.1f}%")
            low = low or percent(hit, total) < minimum
        print(f"  {module:24} {cells[0]:>17} {cells[1]:>17}{'  below' if low else ''}")
    cells = [f"{totals[k][0]:5}/{totals[k][1]:<5} {percent(*totals[k]):5.1f}%" for k in KINDS]
    print(f"  {'total':24} {cells[0]:>17} {cells[1]:>17}")
    return {kind: percent(*totals[kind]) for kind in KINDS}, totals


def uncovered(points, path):
    """every point never hit, for the reader who wants to close a gap"""
    rows = []
    for fields, count in points:
        if fields.get("t") in KINDS and count == 0:
            rows.append((fields["f"], int(fields["l"]), fields.get("o", ""), fields["page"]))
    with open(path, "w") as out:
        for row in sorted(rows):
            out.write(f"{row[0]}:{row[1]} {row[2]} {row[3]}\n")


def read_cover_names(path):
    """cover points with their instance names, which read_points drops"""
    names = []
    for match in data_lines(path):
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if fields.get("t") in ("covergroup", "user"):
            # A cover property counts once whichever home reached it. The twin testbench has two,
            # and Verilator names their shared points with a wildcard (gha_tb.u_*ut.u_cover...).
            name = fields.get("h", "")
            if ".u_cover." in name:
                name = name[name.index(".u_cover.") + 1:]
            names.append((name, int(match.group(2))))
    merged = defaultdict(int)
    for name, count in names:
        merged[name] += count
    return sorted(merged.items())


def expected_cover_points(path):
    """names the data must hold for every cover property, named bin and bare coverpoint of the source"""
    names = []
    group = point = None
    for line in Path(path).read_text().splitlines():
        if match := re.match(r"\s*covergroup\s+(\w+)", line):
            group = match.group(1)
        elif match := re.match(r"\s*(\w+)\s*:\s*coverpoint\b", line):
            point = f"{group}.{match.group(1)}"
            names.append(point + ".")
        elif match := re.match(r"\s*bins\s+(\w+)\s*=", line):
            names[-1] = None if names[-1] == point + "." else names[-1]
            names.append(f"{point}.{match.group(1)}")
        elif match := re.match(r"\s*(\w+)\s*:\s*$", line):
            names.append(f".{match.group(1)}")
    return [name for name in names if name]


def read_known(path):
    """(test, build) of every known issue; a line that is not "test build reason" is an error"""
    known = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if len(words) < 3 or words[1] not in ("large", "small", "both"):
            raise ValueError(f"{path}:{number}: not a known issue line: {line!r}")
        known.append((words[0], words[1]))
    return known


def known_issue(known, test, build):
    return any(name == test and where in (build, "both") for name, where in known)


def main():
    out = Path(sys.argv[1])
    builds = sys.argv[2:]
    minimum = float(os.environ.get("COV_MIN", "90"))
    known = read_known(os.environ["KNOWN_ISSUES"])
    wanted_runs = {"unit": os.environ["COV_UNITS"].split(), "top": os.environ["COV_TESTS"].split()}
    if not wanted_runs["unit"] or not wanted_runs["top"]:
        print("coverage: no list of the runs to expect")
        return 1
    failed = False

    # run results
    groups = {build: out / build for build in builds}
    groups["unit"] = out / "unit"
    data = {}
    unexpected = []
    for group, folder in groups.items():
        results = sorted(folder.glob("*.result"))
        wanted = wanted_runs["unit" if group == "unit" else "top"]
        for name in sorted(set(wanted) - {r.stem for r in results}):
            print(f"coverage: {group} {name} did not run")
            failed = True
        # only passing runs count, and each of their files must read back whole
        files = []
        if not results:
            print(f"coverage: no runs found for {group}")
            failed = True
        for result in results:
            name = result.stem
            verdict = result.read_text().strip()
            if verdict not in ("PASS", "FAIL"):
                print(f"coverage: {group} {name} has no verdict ({verdict[:20]!r})")
                failed = True
                continue
            if verdict == "PASS":
                if group in builds and known_issue(known, name, group):
                    print(f"coverage: {group} {name} passes but is listed as a known issue")
                continue
            if group in builds and known_issue(known, name, group):
                print(f"coverage: known issue {group} {name} (log {folder / (name + '.log')})")
            else:
                unexpected.append(f"{group} {name}")
                print(f"coverage: failed {group} {name} (log {folder / (name + '.log')})")
        for result in results:
            data_file = folder / (result.stem + ".dat")
            if result.read_text().strip() != "PASS":
                continue
            if not (data_file.exists() and data_file.stat().st_size):
                print(f"coverage: {group} {result.stem} passed but left no coverage data")
                failed = True
                continue
            data_lines(data_file)
            files.append(data_file)
        data[group] = files

    # merged figures, by build and over every run
    merged = {}
    for group, files in data.items():
        if not files:
            continue
        merged[group] = out / f"{group}.dat"
        merge(merged[group], files)
    every = [f for files in data.values() for f in files]
    if not every:
        print("coverage: no coverage data")
        return 1
    merged["all"] = out / "all.dat"
    merge(merged["all"], every)

    summary = {}
    totals = {}
    for group in builds + ["unit", "all"]:
        if group not in merged:
            continue
        points = read_points(merged[group])
        title = {"unit": "unit testbenches", "all": "all runs"}.get(group, f"{group} build, top level")
        summary[group], totals[group] = print_table(f"Coverage of the RTL, {title}", module_table(points),
                                                    minimum)
    uncovered(read_points(merged["all"]), out / "uncovered.txt")

    print("\nCover points (all runs)")
    bins = read_cover_names(merged["all"])
    if not bins:
        print("  none: the testbench has no covergroup or cover property")
    for name, count in bins:
        print(f"  {name:60} {count:8}  {'hit' if count else 'MISSED'}")
    missed_bins = [name for name, count in bins if count == 0]
    absent = []
    for name in expected_cover_points(os.environ["COV_POINTS"]):
        # a bare coverpoint has automatic bins, a property is found by the end of its instance path
        if name.endswith("."):
            found = any(seen.startswith(name) for seen, _ in bins)
        elif name.startswith("."):
            found = any(seen.endswith(name) for seen, _ in bins)
        else:
            found = any(seen == name for seen, _ in bins)
        if not found:
            absent.append(name.strip("."))
            print(f"  {name.strip('.'):60} {'':8}  NOT IN THE DATA")

    print()
    for group in builds:
        if group in summary:
            figures = summary[group]
            print(f"coverage {group} build: lines {figures['line']:.1f}%, branches {figures['branch']:.1f}%")
    figures = summary["all"]
    print(f"coverage total: lines {figures['line']:.1f}%, branches {figures['branch']:.1f}%, "
          f"minimum {minimum:g}%")
    if "unit" in summary:
        figures_unit = summary["unit"]
        print(f"coverage unit testbenches: lines {figures_unit['line']:.1f}%, "
              f"branches {figures_unit['branch']:.1f}%")
    print(f"cover points: {len(bins) - len(missed_bins)} hit, {len(missed_bins)} missed")
    print(f"uncovered points listed in {out / 'uncovered.txt'}")
    if figures["line"] < minimum or figures["branch"] < minimum:
        print("coverage: below the minimum")
        failed = True
    if not all(totals["all"][kind][1] for kind in KINDS):
        print("coverage: no line or no branch point measured")
        failed = True
    if absent:
        print(f"coverage: {len(absent)} cover points of the test plan are not in the data")
    if not bins or missed_bins or absent:
        failed = True
    if unexpected:
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
