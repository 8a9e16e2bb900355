#!/usr/bin/env python3
"""Run the mutant table against its tests and write the results page."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join("dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join("dv", "mutants", "waivers.tsv")
EQUIVALENT = os.path.join("dv", "mutants", "equivalent.tsv")
COLUMNS = ["id", "file", "line", "old", "new", "operator", "class", "unit", "test"]
MAX_WAIVERS = 2

# a check that failed at run time ($error, $fatal, an assertion or a failed count)
RUNTIME_FAILURE = re.compile(r"^(ERROR|FATAL): |\b[1-9]\d* failed\b|TEST FAILED", re.M)
# the simulator refused the source
BUILD_FAILURE = re.compile(r"^\S+:\d+: error: |error: cannot read this file", re.M)

NOT_KILLED = ("survived", "timeout", "error", "no build", "line gone", "test fails unmutated")


def unescape(text):
    return re.sub(r"\\(.)", lambda m: "\t" if m.group(1) == "t" else m.group(1), text)


def read_table():
    rows = []
    with open(os.path.join(REPO, TABLE)) as handle:
        for line in handle.read().split("\n"):
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.split("\t")
            row = dict(zip(COLUMNS, [unescape(f) for f in fields]))
            row["line"] = int(row["line"])
            rows.append(row)
    return rows


def read_waivers(table=WAIVERS):
    waivers = {}
    path = os.path.join(REPO, table)
    if not os.path.exists(path):
        return waivers
    with open(path) as handle:
        for line in handle.read().split("\n"):
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.split("\t", 1)
            waivers[fields[0]] = fields[1].strip() if len(fields) > 1 else ""
    return waivers


def copy_tree(destination, build_dir):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    skip = {os.path.realpath(build_dir), os.path.realpath(os.path.join(REPO, ".git"))}

    def ignore(folder, names):
        return [n for n in names if os.path.realpath(os.path.join(folder, n)) in skip]

    shutil.copytree(REPO, destination, symlinks=True, ignore=ignore)


def make_command(tree, target, build):
    """Make call of one test target inside a copy of the tree."""
    if target.startswith("top:"):
        return ["make", "-C", tree, "BUILD_DIR=" + build, "test-top-one", "TEST=" + target[4:]]
    makefiles = ["tools/tools.mk"]
    for folder in sorted(os.listdir(os.path.join(tree, "dv", "unit"))):
        unit_dir = os.path.join(tree, "dv", "unit", folder)
        if not os.path.isdir(unit_dir):
            continue
        for name in sorted(os.listdir(unit_dir)):
            if not name.endswith(".mk"):
                continue
            with open(os.path.join(unit_dir, name)) as handle:
                if re.search(r"^%s\s*:" % re.escape(target), handle.read(), re.M):
                    makefiles.append(os.path.join("dv", "unit", folder, name))
    if len(makefiles) == 1:
        return None
    command = ["make", "-C", tree]
    for makefile in makefiles:
        command += ["-f", makefile]
    return command + ["BUILD_DIR=" + build, target]


def run_make(command, log_path, timeout):
    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.time() - start


# Logs are scanned in pieces, because a mutant can make a test print for
# hundreds of thousands of cycles and leave logs of several GB.
PIECE_CHARS = 1 << 20
OVERLAP_CHARS = 256


def first_matches(path, patterns):
    """First line of a log matched by each pattern, or None, read a piece at a time."""
    found = [None] * len(patterns)
    carry = ""
    start = 0
    with open(path, errors="replace") as handle:
        while None in found:
            piece = handle.read(PIECE_CHARS)
            text = carry + piece
            cut = text.rfind("\n") + 1 if piece else len(text)
            limit = cut
            carry = text[cut:]
            next_start = 0
            if cut == 0 and len(text) > PIECE_CHARS:
                # An overlong line is searched in parts that overlap. A match that starts in
                # the overlap is left to the next part, which sees the text on both sides of
                # it. The next part keeps one character ahead of its search start, so that
                # ``^`` cannot match inside the line and ``\b`` sees the real neighbour.
                cut = len(text)
                limit = cut - OVERLAP_CHARS
                carry = text[limit - 1:]
                next_start = 1
            for index, pattern in enumerate(patterns):
                if found[index] is None:
                    match = pattern.search(text, start, cut)
                    if match and match.start() < limit:
                        found[index] = text[match.start():cut].split("\n", 1)[0].strip()[:100]
            if not piece:
                break
            start = next_start
    return found


def judge(code, folder):
    """Result of a test run from its exit code and every log it left."""
    if code == 0:
        return "survived", ""
    if code is None:
        return "timeout", ""
    refused = None
    for root, folders, names in os.walk(folder):
        folders[:] = [f for f in folders if f != "tree"]
        for name in names:
            if name.endswith(".log"):
                failure, build = first_matches(os.path.join(root, name), [RUNTIME_FAILURE, BUILD_FAILURE])
                if failure is not None:
                    return "killed", failure
                if refused is None:
                    refused = build
    if refused is not None:
        return "no build", refused
    return "error", "exit %d without a failed check" % code


def apply_row(row, tree):
    """Apply one row to the copy and return the line used, or None when its line is gone."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = row["line"]
    if not (number <= len(lines) and lines[number - 1] == row["old"]):
        # the line moved: take it where it occurs exactly once
        places = [i + 1 for i, text in enumerate(lines) if text == row["old"]]
        if len(places) != 1:
            return None
        number = places[0]
    lines[number - 1] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return number


def run_reference(target, work, build_dir):
    folder = os.path.join(work, "reference", re.sub(r"[^\w.-]", "_", target))
    tree = os.path.join(folder, "tree")
    copy_tree(tree, build_dir)
    command = make_command(tree, target, os.path.join(folder, "build"))
    if command is None:
        return target, False, 0.0, "no make target " + target
    code, seconds = run_make(command, os.path.join(folder, "make.log"), None)
    return target, code == 0, seconds, "" if code == 0 else "see " + folder


def run_row(row, work, build_dir, timeout):
    folder = os.path.join(work, row["id"])
    tree = os.path.join(folder, "tree")
    copy_tree(tree, build_dir)
    number = apply_row(row, tree)
    if number is None:
        return row["id"], "line gone", "", 0.0
    command = make_command(tree, row["test"], os.path.join(folder, "build"))
    code, seconds = run_make(command, os.path.join(folder, "make.log"), timeout)
    result, detail = judge(code, folder)
    if number != row["line"]:
        detail = ("line moved to %d. " % number + detail).strip()
    return row["id"], result, detail, seconds


def write_results(path, results):
    with open(path, "w") as handle:
        handle.write("id\tresult\tseconds\tdetail\n")
        for ident in sorted(results):
            result, detail, seconds = results[ident]
            handle.write("%s\t%s\t%.1f\t%s\n" % (ident, result, seconds, detail.replace("\t", " ")))


def read_results(path):
    results = {}
    if not os.path.exists(path):
        return results
    with open(path) as handle:
        for line in handle.read().split("\n")[1:]:
            if line:
                ident, result, seconds, detail = (line.split("\t") + ["", "", ""])[:4]
                results[ident] = (result, detail, float(seconds or 0))
    return results


def final_results(rows, results, waivers, units):
    """Result of every row of the table, waivers and rows outside the run included."""
    final = {}
    for row in rows:
        if row["id"] in results:
            result, detail, _ = results[row["id"]]
            if result == "survived" and row["id"] in waivers:
                result, detail = "waived", waivers[row["id"]]
        elif row["test"].startswith("top:") and row["unit"] not in units:
            result, detail = "not run", "top-level test"
        else:
            result, detail = "not run", "unit tests not in CI yet"
        final[row["id"]] = (result, detail)
    return final


def rst_table(header, body):
    widths = [max(len(str(r[i])) for r in [header] + body) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(str(h).ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    for row in body:
        lines.append("  ".join(str(c).ljust(w) for c, w in zip(row, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def literal(text):
    text = text.strip()
    return "``%s``" % text if text else ""


def unit_rates(rows, final):
    rates = []
    for unit in sorted({r["unit"] for r in rows}):
        mine = [final[r["id"]][0] for r in rows if r["unit"] == unit]
        ran = [m for m in mine if m != "not run"]
        killed = sum(1 for m in ran if m == "killed")
        waived = sum(1 for m in ran if m == "waived")
        rate = "%d%%" % round(100 * killed / len(ran)) if ran else ""
        rates.append((unit, len(mine), len(ran), killed, waived, rate))
    return rates


def write_doc(path, rows, final, units, waivers):
    body = []
    for row in rows:
        result, detail = final[row["id"]]
        test = row["test"][4:] + " (top)" if row["test"].startswith("top:") else row["test"]
        body.append((row["id"], row["unit"], row["class"], literal(row["old"]), literal(row["new"]),
                     test, result))
    rates = unit_rates(rows, final)
    waived = [(ident, reason) for ident, reason in sorted(waivers.items())]
    waiver_text = rst_table(("Id", "Reason"), waived) if waived else "No row is waived."
    proved = sorted(read_waivers(EQUIVALENT).items())
    if proved:
        waiver_text += """

The rows below were proved equivalent as well, with ``dv/mutants/equiv.py``, after both waivers
had been taken. They are not waived, so they still count as survivors.

""" + rst_table(("Id", "Reason"), proved)
    text = """Mutation testing
================

.. This page is generated by ``make mutants-doc`` from ``dv/mutants/mutants.tsv`` and the
   results of the last ``make mutants``. Edit the scripts in ``dv/mutants``, not this page.

We plant one-line faults in the RTL and check that the tests notice them. The script
``dv/mutants/draw.py`` lists the logic lines of every unit (core units except the top level, and the
library), shuffles them with ``shuf`` from a fixed random source, and keeps the first lines to which an
operator of its fixed list applies and that still elaborate, until it has 15 control lines (conditions,
state, valid, ready, grant, enable and counters) and 15 data lines. The operators are: invert a
condition, swap ``&&`` and ``||``, swap ``==`` and ``!=``, widen or narrow a comparison (``<`` to
``<=``, ``>=`` to ``>`` and so on), turn an increment into a decrement or back, flip the low bit of a
constant, complement a signal and replace the right side of an assignment by zero. The table in
``dv/mutants/mutants.tsv`` is committed before any run. A row leaves it only when it no longer builds
or its line is gone. A later draw only adds rows, for unit files that no earlier draw saw, and takes
their share of the first draw's 30 rows in proportion to their logic lines, half of it control.

``make mutants`` copies the tree once for each row of a unit in ``MUTANT_UNITS``, applies the row and
runs the row's test target in the copy. A row is killed when the test fails through a check, an
assertion or the testbench watchdog. A build error or a wall-clock time-out is no kill. Each test target
is first run on an unchanged copy, and the rows of a target that fails there are reported and not run.
A survivor gets a new test, or is proved equivalent to the original and listed in
``dv/mutants/waivers.tsv`` with its reason (two such waivers at most). Rows of units that are tested only
at the top level name a top-level test and wait until that test runs.

Units in the last run: %s.

Results
-------

%s

Waivers
-------

%s

Kill rate
---------

The kill rate is the share of the rows run that were killed.

%s
""" % (", ".join(sorted(units)) or "none",
       rst_table(("Id", "Unit", "Class", "Old text", "New text", "Test", "Result"), body),
       waiver_text,
       rst_table(("Unit", "Rows", "Run", "Killed", "Waived", "Kill rate"), rates))
    with open(path, "w") as handle:
        handle.write(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.environ.get("BUILD_DIR", "build"))
    parser.add_argument("--units", default="", help="units whose rows run, separated by spaces")
    parser.add_argument("--ids", default="", help="run only these rows (comma separated)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=float, default=None,
                        help="seconds a row may take (default: ten times the unchanged run plus 60)")
    parser.add_argument("--doc", default=None, help="write the results page to this file")
    parser.add_argument("--doc-only", action="store_true", help="write the page from the last results")
    args = parser.parse_args()

    build_dir = os.path.abspath(args.build_dir)
    work = os.path.join(build_dir, "mutants")
    os.makedirs(work, exist_ok=True)
    results_path = os.path.join(work, "results.tsv")
    units_path = os.path.join(work, "units.txt")
    rows = read_table()
    waivers = read_waivers()

    if args.doc_only:
        if not os.path.exists(results_path):
            print("mutants: no results in %s, run make mutants first" % work, file=sys.stderr)
            return 1
        with open(units_path) as handle:
            units = set(handle.read().split())
        final = final_results(rows, read_results(results_path), waivers, units)
        write_doc(args.doc, rows, final, units, waivers)
        print("mutants: wrote %s" % args.doc)
        return 0

    units = set(args.units.split())
    problems = []
    if len(waivers) > MAX_WAIVERS:
        problems.append("%d waivers, at most %d allowed" % (len(waivers), MAX_WAIVERS))
    for ident, reason in waivers.items():
        if not reason:
            problems.append("waiver %s has no reason" % ident)
    known = {r["id"] for r in rows}
    for ident in waivers:
        if ident not in known:
            problems.append("waiver %s names no row" % ident)

    chosen = [r for r in rows if r["unit"] in units]
    if args.ids:
        wanted = set(args.ids.split(","))
        chosen = [r for r in chosen if r["id"] in wanted]

    # every test target must pass on the unchanged tree first
    targets = sorted({r["test"] for r in chosen})
    reference = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for target, passed, seconds, detail in pool.map(
                lambda t: run_reference(t, work, build_dir), targets):
            reference[target] = (passed, seconds, detail)
            print("mutants: unchanged %s %s in %.0f s" % (target, "passes" if passed else "FAILS",
                                                           seconds), flush=True)

    results = {}
    runnable = []
    for row in chosen:
        passed, seconds, detail = reference[row["test"]]
        if passed:
            runnable.append(row)
        else:
            results[row["id"]] = ("test fails unmutated", detail, 0.0)

    def one(row):
        timeout = args.timeout or 10 * reference[row["test"]][1] + 60
        return run_row(row, work, build_dir, timeout)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, result, detail, seconds in pool.map(one, runnable):
            results[ident] = (result, detail, seconds)

    write_results(results_path, results)
    with open(units_path, "w") as handle:
        handle.write(" ".join(sorted(units)) + "\n")
    final = final_results(rows, results, waivers, units)

    header = ("id", "unit", "class", "operator", "test", "result", "detail")
    body = []
    for row in chosen:
        result, detail = final[row["id"]]
        body.append((row["id"], row["unit"], row["class"], row["operator"], row["test"], result, detail))
    widths = [max(len(str(r[i])) for r in [header] + body) for i in range(len(header) - 1)]
    for line in [header] + body:
        print("  ".join(str(c).ljust(w) for c, w in zip(line, widths)) + "  " + line[-1][:100])

    print()
    for unit, total, ran, killed, waived, rate in unit_rates(chosen, final):
        print("mutants: %-16s %d run, %d killed, %d waived, kill rate %s" % (unit, ran, killed, waived,
                                                                           rate))
    if args.doc:
        write_doc(args.doc, rows, final, units, waivers)

    for problem in problems:
        print("mutants: " + problem)
    killed = sum(1 for r in chosen if final[r["id"]][0] == "killed")
    waived = sum(1 for r in chosen if final[r["id"]][0] == "waived")
    failed = sum(1 for r in chosen if final[r["id"]][0] in NOT_KILLED)
    summary = "%d passed, %d failed" % (killed, failed)
    if waived:
        summary += ", %d skipped" % waived
    print(summary)
    return 1 if failed or problems or not chosen else 0


if __name__ == "__main__":
    sys.exit(main())
