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
    "APB ports",
    "input setup worst slack WC",
    "input hold worst slack BC",
    "output setup worst slack WC",
    "output hold worst slack BC",
    "clocked registers",
    "cells",
    "macros",
    "cell area",
    "macro area",
    "core area",
    "die area",
    "utilization",
]

# lines that only a block with APB ports or with registers has
APB_FIGURES = ["APB setup worst slack WC", "APB hold worst slack BC"]
REFERENCE_FIGURES = [
    "reference arrival WC",
    "reference arrival BC",
    "mean arrival WC",
    "mean arrival BC",
]

# setup and hold at both corners, each of which fails the run when negative
SLACK_CHECKS = [
    ("setup worst slack WC", "setup fails at WC"),
    ("hold worst slack BC", "hold fails at BC"),
    ("setup worst slack BC", "setup fails at BC"),
    ("hold worst slack WC", "hold fails at WC"),
]

# The timer gives a slack of about 1e30 where no path is constrained.
NO_PATH = 1e6

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"


class ReportError(Exception):
    pass


def fail(message):
    raise ReportError(message)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def read_figures(path, names, optional=()):
    figures = {}
    for line in read(path).splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(rf"(\D+?) ({NUMBER})", line.strip())
        if not match or match.group(1) not in list(names) + list(optional):
            fail(f"{path.name}: cannot read '{line}'")
        figures[match.group(1)] = float(match.group(2))
    for name in names:
        if name not in figures:
            fail(f"{path.name}: no line for {name}")
    return figures


def layout_figures(path):
    figures = read_figures(path, CORNER_FIGURES, APB_FIGURES + REFERENCE_FIGURES)
    needed = []
    if figures["APB ports"] > 0:
        needed += APB_FIGURES
    if figures["clocked registers"] > 0:
        needed += REFERENCE_FIGURES
    for name in needed:
        if name not in figures:
            fail(f"{path.name}: no line for {name}")
    for name, value in figures.items():
        if "slack" in name and abs(value) >= NO_PATH:
            fail(f"{path.name}: no constrained path for {name}")
    return figures


def port_delays(path):
    # (port delay lines, those that count from the port reference) of the final constraints
    lines = [line for line in read(path).splitlines() if re.match(r"set_(input|output)_delay ", line)]
    if not lines:
        fail(f"{path.name}: no port delays")
    return len(lines), sum(1 for line in lines if " -reference_pin " in line)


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


def attempt(errors, read_step):
    try:
        return read_step()
    except ReportError as error:
        errors.append(str(error))
        return None


def main():
    if len(sys.argv) != 3:
        print("usage: layout_report.py WORK_FOLDER NAME", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    name = sys.argv[2]
    reports = work / "reports" / PLATFORM / name / VARIANT
    logs = work / "logs" / PLATFORM / name / VARIANT
    results = work / "results" / PLATFORM / name / VARIANT

    # Every figure that can be read is printed, and anything that cannot be
    # read fails the report after the table.
    errors = []
    figures = attempt(errors, lambda: layout_figures(reports / "6_layout_figures.rpt"))
    checks = attempt(
        errors,
        lambda: read_figures(reports / "5_route_checks.rpt", ["unrouted nets", "antenna violations"]),
    )
    drc = attempt(errors, lambda: drc_count(reports / "5_route_drc.rpt"))
    delays = attempt(errors, lambda: port_delays(results / "6_final.sdc"))
    run = attempt(errors, lambda: run_time_and_memory(logs))
    if run:
        for step in ("5_2_route", "6_report"):
            if step not in run[2]:
                errors.append(f"no log of step {step}")
    gds = results / "6_final.gds"
    if not gds.is_file():
        errors.append(f"missing {gds}")

    def figure(key, unit="", digits=1):
        if figures is None or key not in figures:
            return "missing"
        sign = "+" if "worst slack" in key else ""
        return f"{figures[key]:{sign}.{digits}f}{unit}"

    rows = [
        ("setup worst slack, WC", figure("setup worst slack WC", " ps")),
        ("setup total negative slack, WC", figure("setup total negative slack WC", " ps")),
        ("hold worst slack, BC", figure("hold worst slack BC", " ps")),
        ("setup worst slack, BC", figure("setup worst slack BC", " ps")),
        ("hold worst slack, WC", figure("hold worst slack WC", " ps")),
        ("input ports: setup WC, hold BC", f"{figure('input setup worst slack WC', ' ps')}, "
         f"{figure('input hold worst slack BC', ' ps')}"),
        ("output ports: setup WC, hold BC", f"{figure('output setup worst slack WC', ' ps')}, "
         f"{figure('output hold worst slack BC', ' ps')}"),
    ]
    if figures is not None and figures["APB ports"] > 0:
        rows.append(("APB ports: setup WC, hold BC", f"{figure('APB setup worst slack WC', ' ps')}, "
                     f"{figure('APB hold worst slack BC', ' ps')}"))
    if figures is not None and figures["clocked registers"] > 0:
        rows += [
            ("port delays from the port reference", "missing" if delays is None else f"{delays[1]} of {delays[0]}"),
            ("port reference arrival: WC, BC", f"{figure('reference arrival WC', ' ps')}, "
             f"{figure('reference arrival BC', ' ps')}"),
            ("mean register arrival: WC, BC", f"{figure('mean arrival WC', ' ps')}, "
             f"{figure('mean arrival BC', ' ps')}"),
        ]
    rows += [
        ("core area", figure("core area", " um2", 0)),
        ("die area", figure("die area", " um2", 0)),
        ("cell area", figure("cell area", " um2", 0)),
        ("macro area", figure("macro area", " um2", 0)),
        ("utilization", figure("utilization", " %")),
        ("cells", figure("cells", "", 0)),
        ("macros", figure("macros", "", 0)),
        ("DRC violations after detailed route", "missing" if drc is None else f"{drc}"),
        ("antenna violations", "missing" if checks is None else f"{checks['antenna violations']:.0f}"),
        ("unrouted nets", "missing" if checks is None else f"{checks['unrouted nets']:.0f}"),
        ("run time, all steps", "missing" if run is None else f"{run[0] / 60:.1f} min"),
        ("peak memory of a step", "missing" if run is None else f"{run[1] / 1048576:.1f} GB"),
        ("routed netlist", f"{results / '6_final.v'}"),
    ]
    print(f"layout of {name}")
    for label, value in rows:
        print(f"  {label:<38} {value}")

    faults = []
    if checks is not None and checks["unrouted nets"] > 0:
        faults.append(f"{checks['unrouted nets']:.0f} unrouted nets")
    if drc:
        faults.append(f"{drc} DRC violations")
    if figures is not None and delays is not None and figures["clocked registers"] > 0 and delays[1] < delays[0]:
        faults.append(f"{delays[0] - delays[1]} port delays count from the ideal clock edge")
    if figures is not None:
        for key, fault in SLACK_CHECKS:
            if figures[key] < 0:
                faults.append(fault)
    for fault in faults:
        print(f"  FAIL: {fault}")
    for error in errors:
        print(f"  FAIL: {error}")
    if errors:
        return 2
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
