#!/usr/bin/env python3
"""Run the mutant table against its tests, rerun the waivers' proofs and write the results page."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = "dv/mutants/mutants.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "operator", "class", "unit", "test"]
MAX_WAIVERS = 4
# how far a row's line may have moved, in lines
NEAR = 400
MIN_ROWS = 2

# a check that failed at run time ($error, $fatal, an assertion, a failed count or the watchdog)
RUNTIME_FAILURE = re.compile(r"^(ERROR|FATAL): |\b[1-9]\d* failed\b|TEST FAILED", re.M)
BUILD_FAILURE = re.compile(r"^\S+:\d+: error: |error: cannot read this file", re.M)
PASSING = ("killed", "waived", "gone")


def read_table():
    with open(os.path.join(REPO, TABLE)) as handle:
        lines = [line.split("\t") for line in handle.read().split("\n")]
    rows = [dict(zip(COLUMNS, fields)) for fields in lines if len(fields) == len(COLUMNS) and fields[0] != "id"]
    for row in rows:
        row["line"] = int(row["line"])
    return rows


def read_lines(path):
    with open(os.path.join(REPO, path)) as handle:
        return handle.read().split("\n")


def locate(row, lines):
    """Line number of a row's old text: its own line, or else the one line near it with that text."""
    number = row["line"]
    if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    near = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"].strip()
            and abs(i + 1 - number) <= NEAR]
    if len(near) > 1:
        raise ValueError("%s has its old text on lines %s" % (row["id"], near))
    return near[0] if near else None


def mutated(row, lines, number):
    indent = re.match(r"\s*", lines[number - 1]).group(0)
    return lines[:number - 1] + [indent + row["new"].strip()] + lines[number:]


def copy_tree(destination, build_dir):
    shutil.rmtree(destination, ignore_errors=True)
    skip = {os.path.realpath(build_dir), os.path.join(REPO, ".git")}
    shutil.copytree(REPO, destination, symlinks=True, ignore=lambda folder, names: [
        n for n in names if os.path.realpath(os.path.join(folder, n)) in skip])


def run_make(tree, target, folder, timeout):
    """Exit code of one test target in a copy of the tree, None after a time-out."""
    goal = ["test-top-one", "TEST=" + target[4:]] if target.startswith("top:") else [target]
    with open(os.path.join(folder, "make.log"), "w") as log:
        process = subprocess.Popen(["make", "-C", tree, "BUILD_DIR=" + os.path.join(folder, "build")] + goal,
                                   stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def scan(path, patterns):
    """First line of a log that each pattern matches. A mutant can leave logs of several GB, so they
    are read a megabyte at a most, and the end of a cut line is carried into the next piece."""
    found, carry = [None] * len(patterns), ""
    with open(path, errors="replace") as handle:
        while None in found and (piece := handle.readline(1 << 20)):
            text = carry + piece
            for index, pattern in enumerate(patterns):
                if found[index] is None and (match := pattern.search(text)):
                    found[index] = text[match.start():].split("\n")[0].strip()[:100]
            carry = "" if piece.endswith("\n") else "\0" + piece[-200:]
    return found


def judge(code, folder):
    if code == 0:
        return "survived", ""
    if code is None:
        return "timeout", ""
    refused = None
    for root, folders, names in os.walk(folder):
        folders[:] = [f for f in folders if f != "tree"]
        for name in sorted(n for n in names if n.endswith(".log")):
            failure, build = scan(os.path.join(root, name), [RUNTIME_FAILURE, BUILD_FAILURE])
            if failure:
                return "killed", failure
            refused = refused or build
    return ("no build", refused) if refused else ("error", "exit %d without a failed check" % code)


def run_copy(folder, build_dir, target, timeout, row=None, number=0):
    """Exit code and seconds of a test target in a copy of the tree, with one row applied."""
    tree = os.path.join(folder, "tree")
    copy_tree(tree, build_dir)
    if row:
        with open(os.path.join(tree, row["file"]), "w") as handle:
            handle.write("\n".join(mutated(row, read_lines(row["file"]), number)))
    start = time.time()
    return run_make(tree, target, folder, timeout), time.time() - start


def rst_table(header, body):
    widths = [max(len(str(r[i])) for r in [header] + body) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(str(h).ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    lines += ["  ".join(str(c).ljust(w) for c, w in zip(r, widths)).rstrip() for r in body]
    return "\n".join(lines + [rule])


def write_doc(path, results, units, seconds, jobs):
    rows = read_table()
    waivers = read_waivers()
    with open(os.path.join(REPO, TABLE)) as handle:
        left = re.findall(r"^# (M\d+) left the table: (.*)$", handle.read(), re.M)
    left += [(i, "its line is gone (%s)" % detail) for i, (result, detail) in sorted(results.items())
             if result == "gone"]
    body = [(r["id"], r["unit"], r["class"], "``%s``" % r["old"].strip(), "``%s``" % r["new"].strip(),
             r["test"][4:] + " (top)" if r["test"].startswith("top:") else r["test"],
             results.get(r["id"], ("not run",))[0]) for r in rows]
    rates = []
    for unit in sorted({r["unit"] for r in rows}):
        mine = [results.get(r["id"], ("not run",))[0] for r in rows if r["unit"] == unit]
        ran = [m for m in mine if m not in ("not run", "gone")]
        killed = ran.count("killed")
        rates.append((unit, len(mine), len(ran), killed, ran.count("waived"),
                      "%d%%" % round(100 * killed / len(ran)) if ran else ""))
    text = """Mutation testing
================

.. Generated by ``make mutants-doc`` from ``dv/mutants/mutants.tsv`` and the last ``make mutants``.
   Edit ``dv/mutants/run.py``, not this page.

The rows of this page are deliberate test bugs. Each is a one-line fault in the RTL, and we plant it in a
copy of the tree to check that the row's test notices it. The product RTL never holds a mutant, and no
switch or define selects one.

The table in ``dv/mutants/mutants.tsv`` gives each row's file and line, the old and the new text, and the
test that must catch it. ``make mutants-draw`` (``dv/mutants/draw.py``) draws the rows. It lists the
one-line conditions and assignments of the unit files, shuffles them with ``shuf`` from a random source
fixed by the draw's seed, and gives each line the least used operator that applies and still
elaborates: invert a condition, swap ``&&`` and ``||`` or ``==`` and ``!=``, widen or narrow a
comparison, turn an increment into a decrement or back, flip the low bit of a constant, complement a
signal or set the right side to zero. A line counts as control when it is a condition or drives a
state, valid, ready, grant, enable, count or similar name. The first draw took 15 control and 15 data
lines across the units. A later draw only adds rows. It either takes files that no earlier draw saw,
in proportion to their lines, or draws again in named units (``UNITS``, two rows each, half control)
under a seed of its own. The table is committed before any run.

``make mutants`` runs every row of the units in ``MUTANT_UNITS``. It finds the old text on the row's
line, or else on the one line with that text within %d lines of it, copies the tree, applies the row and
runs the row's test target in the copy. A row is killed when the test fails through a check, an
assertion or the testbench's cycle watchdog. A build error or a wall-clock time-out (ten times the
unchanged run plus a minute) is no kill. Each test target first runs on an unchanged copy, and the rows
of a target that fails there fail the run. A row whose text is gone leaves the table and is listed
below, and every unit must keep at least %d rows.

A surviving row needs a new test or a waiver in ``dv/mutants/waivers.tsv``. At most %d rows can be
waived, and only rows proved equivalent from reset by an unbounded proof of ``dv/mutants/equiv.py``.
``make mutants`` reruns each waiver's proof in both builds on every run and fails once one no longer
holds.

The last run covered %s. It took %.0f s with MUTANT_JOBS=%d.

Results
-------

%s

Waivers
-------

%s

Rows that left the table
------------------------

%s

Kill rate
---------

The kill rate is the share of the rows run that were killed.

%s
""" % (NEAR, MIN_ROWS, MAX_WAIVERS, ", ".join(sorted(units)), seconds, jobs,
       rst_table(("Id", "Unit", "Class", "Old text", "New text", "Test", "Result"), body),
       rst_table(("Id", "Reason", "Proof"), [(i, w, results.get(i, ("", "not run"))[1])
                                             for i, w in sorted(waivers.items())]) if waivers else "None.",
       rst_table(("Id", "Reason"), left) if left else "None.",
       rst_table(("Unit", "Rows", "Run", "Killed", "Waived", "Kill rate"), rates))
    with open(path, "w") as handle:
        handle.write(text)


def read_waivers():
    with open(os.path.join(REPO, WAIVERS)) as handle:
        return dict(line.split("\t", 1) for line in handle.read().split("\n")[1:] if line.strip())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--units", default="")
    parser.add_argument("--ids", default="", help="only these rows, separated by commas")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--doc", help="write the results page here")
    parser.add_argument("--doc-only", action="store_true", help="write the page from the last run")
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build_dir)
    work = os.path.join(build_dir, "mutants")
    saved = os.path.join(work, "results.tsv")

    if args.doc_only:
        if not os.path.exists(saved):
            print("mutants: no results in %s, run make mutants first" % work)
            return 1
        with open(saved) as handle:
            head, *lines = handle.read().rstrip("\n").split("\n")
        units, seconds, jobs = head.split("\t")
        results = {f[0]: (f[1], f[2]) for f in (line.split("\t") for line in lines)}
        write_doc(args.doc, results, units.split(), float(seconds), int(jobs))
        return 0

    start = time.time()
    os.makedirs(work, exist_ok=True)
    import equiv
    units = args.units.split()
    waivers = read_waivers()
    rows = [r for r in read_table() if r["unit"] in units and (not args.ids or r["id"] in args.ids.split(","))]
    problems = ["%d waivers, at most %d allowed" % (len(waivers), MAX_WAIVERS)] * (len(waivers) > MAX_WAIVERS)
    problems += ["waiver %s names no row of the run" % i for i in waivers if i not in [r["id"] for r in rows]
                 and not args.ids]
    results, places = {}, {}
    for row in rows:
        try:
            places[row["id"]] = locate(row, read_lines(row["file"]))
        except (OSError, ValueError) as error:
            results[row["id"]] = ("error", str(error))
        if places.get(row["id"], 0) is None:
            results[row["id"]] = ("gone", "%s line %d" % (row["file"], row["line"]))
    live = [r for r in rows if places.get(r["id"])]
    for unit in [] if args.ids else units:
        count = sum(r["unit"] == unit for r in live)
        if count < MIN_ROWS:
            problems.append("%s has %d rows, at least %d needed" % (unit, count, MIN_ROWS))

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # the proofs take longest, so they start first
        proofs = {r["id"]: [pool.submit(equiv.prove, r, places[r["id"]], build_dir, b) for b in sorted(equiv.BUILDS)]
                  for r in reversed(live) if r["id"] in waivers}
        targets = sorted({r["test"] for r in live})
        folders = {t: os.path.join(work, "reference", re.sub(r"\W", "_", t)) for t in targets}
        reference = dict(zip(targets, pool.map(lambda t: run_copy(folders[t], build_dir, t, None), targets)))
        for target, (code, seconds) in sorted(reference.items()):
            print("mutants: unchanged %s %s in %.0f s" % (target, "passes" if code == 0 else "FAILS", seconds))

        def one(row):
            if reference[row["test"]][0] != 0:
                return "test fails unmutated", "see " + folders[row["test"]]
            number, folder = places[row["id"]], os.path.join(work, row["id"])
            code, _ = run_copy(folder, build_dir, row["test"], 10 * reference[row["test"]][1] + 60, row, number)
            result, detail = judge(code, folder)
            moved = "line %d. " % number if number != row["line"] else ""
            return result, (moved + detail).strip()

        for row, result in zip(live, pool.map(one, live)):
            results[row["id"]] = result
        for ident, futures in sorted(proofs.items()):
            outcome = [f.result() for f in futures]
            proved, detail = all(p for p, _ in outcome), ", ".join(d for _, d in outcome)
            print("mutants: proof of %s: %s" % (ident, detail))
            if results[ident][0] == "survived" and proved:
                results[ident] = ("waived", detail)
            elif not proved:
                problems.append("waiver %s: its proof no longer holds" % ident)
                results[ident] = (results[ident][0], detail)

    seconds = time.time() - start
    with open(saved, "w") as handle:
        handle.write("%s\t%.0f\t%d\n" % (" ".join(sorted(units)), seconds, args.jobs))
        handle.writelines("%s\t%s\t%s\n" % (i, r, d.replace("\t", " ")) for i, (r, d) in sorted(results.items()))
    for row in rows:
        result, detail = results[row["id"]]
        print("%-4s %-14s %-8s %-24s %-10s %s" % (row["id"], row["unit"], row["class"], row["test"], result,
                                                  detail[:100]))
    for unit in units:
        mine = [results[r["id"]][0] for r in rows if r["unit"] == unit]
        print("mutants: %-14s %d rows, %d killed, %d waived, %d gone" % (
            unit, len(mine), mine.count("killed"), mine.count("waived"), mine.count("gone")))
    if args.doc:
        write_doc(args.doc, results, units, seconds, args.jobs)
    for problem in problems:
        print("mutants: " + problem)
    verdicts = [r for r, _ in results.values()]
    failed = len([r for r in verdicts if r not in PASSING])
    print("%d passed, %d failed, %d gone, in %.0f s" % (len(verdicts) - failed - verdicts.count("gone"), failed,
                                                      verdicts.count("gone"), seconds))
    return 1 if failed or problems or not live else 0


if __name__ == "__main__":
    sys.exit(main())
