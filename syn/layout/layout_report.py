#!/usr/bin/env python3
"""Figures of one layout run, read from the flow's reports and logs."""

import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"

CORNER_FIGURES = [
    "setup worst slack WC",
    "setup total negative slack WC",
    "hold worst slack BC",
    "setup worst slack BC",
    "hold worst slack WC",
    "cells",
    "macros",
    "cell area",
    "macro area",
    "core area",
    "die area",
    "utilization",
]

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"


def fail(message):
    print(f"layout report: {message}", file=sys.stderr)
    sys.exit(2)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def read_figures(path, names):
    figures = {}
    for line in read(path).splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(rf"(\D+?) ({NUMBER})", line.strip())
        if not match or match.group(1) not in names:
            fail(f"{path.name}: cannot read '{line}'")
        figures[match.group(1)] = float(match.group(2))
    for name in names:
        if name not in figures:
            fail(f"{path.name}: no line for {name}")
    return figures


def drc_count(path):
    # every violation opens with its type line, and an empty file is a clean route
    text = read(path)
    count = 0
    for line in text.splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line and not line[0].isspace():
            fail(f"{path.name}: cannot read '{line}'")
    return count


def run_time_and_memory(folder):
    # one line of the time command at the end of each step's log
    seconds = 0.0
    peak_kb = 0
    steps = sorted(p for p in folder.glob("[1-6]_*.log") if not p.name.endswith(".tmp.log"))
    if not steps:
        fail(f"no step logs in {folder}")
    for log in steps:
        match = re.search(
            r"^Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec\..*"
            r"Peak memory: ([0-9]+)KB\.",
            read(log),
            re.M,
        )
        if not match:
            fail(f"{log.name}: no elapsed time line")
        hours, minutes, secs, memory = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb, [log.stem for log in steps]


def main():
    if len(sys.argv) != 3:
        fail("usage: layout_report.py WORK_FOLDER NAME")
    work = Path(sys.argv[1])
    name = sys.argv[2]
    reports = work / "reports" / PLATFORM / name / VARIANT
    logs = work / "logs" / PLATFORM / name / VARIANT
    results = work / "results" / PLATFORM / name / VARIANT

    figures = read_figures(reports / "6_layout_figures.rpt", CORNER_FIGURES)
    checks = read_figures(reports / "5_route_checks.rpt", ["unrouted nets", "antenna violations"])
    unrouted = checks["unrouted nets"]
    antenna = checks["antenna violations"]
    drc = drc_count(reports / "5_route_drc.rpt")
    seconds, peak_kb, steps = run_time_and_memory(logs)
    for step in ("5_2_route", "6_report"):
        if step not in steps:
            fail(f"no log of step {step}")
    gds = results / "6_final.gds"
    if not gds.is_file():
        fail(f"missing {gds}")

    rows = [
        ("setup worst slack, WC", f"{figures['setup worst slack WC']:.1f} ps"),
        ("setup total negative slack, WC", f"{figures['setup total negative slack WC']:.1f} ps"),
        ("hold worst slack, BC", f"{figures['hold worst slack BC']:.1f} ps"),
        ("setup worst slack, BC", f"{figures['setup worst slack BC']:.1f} ps"),
        ("hold worst slack, WC", f"{figures['hold worst slack WC']:.1f} ps"),
        ("core area", f"{figures['core area']:.0f} um2"),
        ("die area", f"{figures['die area']:.0f} um2"),
        ("cell area", f"{figures['cell area']:.0f} um2"),
        ("macro area", f"{figures['macro area']:.0f} um2"),
        ("utilization", f"{figures['utilization']:.1f} %"),
        ("cells", f"{figures['cells']:.0f}"),
        ("macros", f"{figures['macros']:.0f}"),
        ("DRC violations after detailed route", f"{drc}"),
        ("antenna violations", f"{antenna:.0f}"),
        ("unrouted nets", f"{unrouted:.0f}"),
        ("run time, all steps", f"{seconds / 60:.1f} min"),
        ("peak memory of a step", f"{peak_kb / 1048576:.1f} GB"),
        ("routed netlist", f"{results / '6_final.v'}"),
    ]
    print(f"layout of {name}")
    for label, value in rows:
        print(f"  {label:<38} {value}")

    faults = []
    if unrouted > 0:
        faults.append(f"{unrouted:.0f} unrouted nets")
    if drc > 0:
        faults.append(f"{drc} DRC violations")
    if figures["setup worst slack WC"] < 0:
        faults.append("setup fails at WC")
    if figures["hold worst slack BC"] < 0:
        faults.append("hold fails at BC")
    for fault in faults:
        print(f"  FAIL: {fault}")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
