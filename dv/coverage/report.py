#!/usr/bin/env python3
"""Merge the coverage runs, print line and branch coverage by module and the cover points."""

import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

KINDS = ("line", "branch")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def points(path):
    """(fields, count) of every point of a data file; a line that is neither point nor header fails."""
    result = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match and not line.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}:{number}: unparsed line {line[:60]!r}")
        if match:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            result.append((fields, int(match.group(2))))
    return result


def merge(out, inputs):
    subprocess.run(["verilator_coverage", "--write", str(out)] + [str(p) for p in inputs], check=True,
                   stdout=subprocess.DEVNULL)
    return out


def coverage_table(title, data, minimum):
    """Print hit and total points of each module, a code point counted once over instances and
    parameter sets (Verilator names each set apart, as in gha_fifo__W39_D20)."""
    merged = defaultdict(int)
    for fields, count in points(data):
        fields.pop("h", None)
        if fields.get("t") in KINDS:
            kind, _, module = fields["page"].partition("/")
            fields["page"] = f"{kind}/{module.split('__')[0]}"
            merged[tuple(sorted(fields.items()))] += count
    table = defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    for key, count in merged.items():
        fields = dict(key)
        cell = table[fields["page"].split("/", 1)[1]][fields["t"]]
        cell[0] += count > 0
        cell[1] += 1
    print(f"\n{title}\n  {'module':24} {'lines':>17} {'branches':>17}")
    totals = {kind: [0, 0] for kind in KINDS}
    for module in sorted(table) + ["total"]:
        cells = table[module] if module != "total" else totals
        shown = [f"{hit:5}/{total:<5} {percent(hit, total):5.1f}%" for hit, total in cells.values()]
        low = any(hit < minimum / 100 * total for hit, total in cells.values())
        print(f"  {module:24} {shown[0]:>17} {shown[1]:>17}{'  below' if low and module != 'total' else ''}")
        for kind in KINDS * (module != "total"):
            totals[kind] = [a + b for a, b in zip(totals[kind], cells[kind])]
    return totals, [dict(key) for key, count in merged.items() if count == 0]


def main():
    out, builds = Path(sys.argv[1]), sys.argv[2:]
    minimum = float(os.environ.get("COV_MIN", "90"))
    known = []
    for number, line in enumerate(Path(os.environ["KNOWN_ISSUES"]).read_text().splitlines(), 1):
        words = line.split()
        if words and not words[0].startswith("#"):
            if len(words) < 3 or words[1] not in ("large", "small", "both"):
                raise ValueError(f"known issues line {number} is not 'test build reason': {line!r}")
            known.append((words[0], words[1]))
    # top-level runs as BUILD/TEST or BUILD/TEST.seedN
    expected = {"unit": os.environ["COV_UNITS"].split()}
    for run in os.environ["COV_RUNS"].split():
        build, _, name = run.partition("/")
        expected.setdefault(build, []).append(name)
    failed = not expected["unit"] or not builds or any(not expected.get(b) for b in builds)
    if failed:
        print("coverage: no list of the runs to expect")

    # every expected run has a verdict, every failure is a known issue, every pass left its data
    data = {}
    for group in builds + ["unit"]:
        folder, data[group] = out / group, []
        names = {r.stem: r.read_text().strip() for r in sorted(folder.glob("*.result"))}
        for name in sorted(set(expected.get(group, [])) - set(names)):
            print(f"coverage: {group} {name} did not run")
            failed = True
        for name in sorted(set(names) - set(expected.get(group, []))):
            print(f"coverage: {group} {name} is not an expected run")
            failed = True
        for name, verdict in sorted(names.items()):
            test = re.sub(r"\.seed\d+$", "", name)
            listed = group != "unit" and any(t == test and b in (group, "both") for t, b in known)
            log = folder / (name + ".log")
            if verdict == "PASS" and listed:
                print(f"coverage: {group} {name} passes but is listed as a known issue")
            elif verdict == "FAIL":
                print(f"coverage: {'known issue' if listed else 'failed'} {group} {name} (log {log})")
                failed = failed or not listed
            elif verdict != "PASS":
                print(f"coverage: {group} {name} has no verdict ({verdict[:20]!r})")
                failed = True
            data_file = folder / (name + ".dat")
            if verdict == "PASS" and not (data_file.exists() and data_file.stat().st_size):
                print(f"coverage: {group} {name} passed but left no coverage data")
                failed = True
            elif verdict == "PASS":
                points(data_file)
                data[group].append(data_file)
        if not names:
            print(f"coverage: no runs found for {group}")
            failed = True
    every = [f for files in data.values() for f in files]
    if not every:
        print("coverage: no coverage data")
        return 1

    # figures by build and over every run
    merged = {group: merge(out / f"{group}.dat", files) for group, files in data.items() if files}
    merged["all"] = merge(out / "all.dat", every)
    figures = {}
    for group, path in merged.items():
        title = {"unit": "unit testbenches", "all": "all runs"}.get(group, f"{group} build, top level")
        figures[group], missed = coverage_table(f"Coverage of the RTL, {title}", path, minimum)
    with open(out / "uncovered.txt", "w") as handle:
        for p in sorted(missed, key=lambda p: (p["f"], int(p["l"]), p.get("o", ""), p["page"])):
            handle.write(f"{p['f']}:{p['l']} {p.get('o', '')} {p['page']}\n")

    # A cover property counts once whichever home of the twin testbench reached it, which Verilator
    # names with a wildcard (gha_tb.u_*ut.u_cover...).
    bins = defaultdict(int)
    for fields, count in points(merged["all"]):
        if fields.get("t") in ("covergroup", "user"):
            name = fields.get("h", "")
            bins[name[name.index(".u_cover.") + 1:] if ".u_cover." in name else name] += count
    print("\nCover points (all runs)")
    for name, count in sorted(bins.items()):
        print(f"  {name:60} {count:8}  {'hit' if count else 'MISSED'}")
    group = point = None
    absent = []
    wanted = []
    for line in Path(os.environ["COV_POINTS"]).read_text().splitlines():
        if match := re.match(r"\s*covergroup\s+(\w+)", line):
            group = match.group(1)
        elif match := re.match(r"\s*(\w+)\s*:\s*coverpoint\b", line):
            point = f"{group}.{match.group(1)}"
            wanted.append(("prefix", point + "."))
        elif match := re.match(r"\s*bins\s+(\w+)\s*=", line):
            # a coverpoint with named bins is found by each bin, one without by its automatic bins
            wanted = [w for w in wanted if w != ("prefix", point + ".")]
            wanted.append(("exact", f"{point}.{match.group(1)}"))
        elif match := re.match(r"\s*(\w+)\s*:\s*$", line):
            wanted.append(("suffix", "." + match.group(1)))
    for how, name in wanted:
        test = {"prefix": str.startswith, "suffix": str.endswith, "exact": str.__eq__}[how]
        if not any(test(seen, name) for seen in bins):
            absent.append(name.strip("."))
            print(f"  {name.strip('.'):60} {'':8}  NOT IN THE DATA")

    missed_bins = [name for name, count in bins.items() if not count]
    print()
    for group in builds + ["unit", "all"]:
        if group in figures:
            line, branch = (percent(*cells) for cells in figures[group].values())
            name = {"all": "total", "unit": "unit testbenches"}.get(group, f"{group} build")
            print(f"coverage {name}: lines {line:.1f}%, branches {branch:.1f}%"
                  + (f", minimum {minimum:g}%" if group == "all" else ""))
    print(f"cover points: {len(bins) - len(missed_bins)} hit, {len(missed_bins)} missed")
    print(f"uncovered points listed in {out / 'uncovered.txt'}")
    if any(hit < minimum / 100 * total or not total for hit, total in figures["all"].values()):
        print("coverage: below the minimum, or no line or no branch point measured")
        failed = True
    if absent:
        print(f"coverage: {len(absent)} cover points of the test plan are not in the data")
    if not bins:
        print("coverage: the testbench has no covergroup or cover property in the data")
    return 1 if failed or not bins or missed_bins or absent else 0


if __name__ == "__main__":
    sys.exit(main())
