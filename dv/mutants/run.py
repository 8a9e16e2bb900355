#!/usr/bin/env python3
"""Run the mutant table against its tests, check the proofs of equivalent and waived rows and write the results page."""

import argparse
import os
import re
import select
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "operator", "class", "unit", "test"]
EQUIVALENTS = "dv/mutants/equivalent.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
MAX_WAIVERS = 2
MIN_ROWS = 2
# lines that a row's text may have moved
NEAR = 400
# bytes kept of each end of a killed row's log
LOG_KEEP = 1 << 20

# a check that failed at run time ($error, $fatal, an assertion, a failed count or the watchdog)
RUNTIME_FAILURE = re.compile(r"^(ERROR|FATAL): |\b[1-9]\d* failed\b|TEST FAILED", re.M)
BUILD_FAILURE = re.compile(r"^\S+:\d+: error: |error: cannot read this file", re.M)
# The simulator's report of an $error or a failed assertion. The simulator then exits non-zero and
# every test target fails with it, so a run that printed one is stopped there.
CHECK_FAILED = re.compile(rb"^ERROR: ", re.M)
# seconds between two looks at a running row's logs
POLL = 0.5
# exit code given to a run stopped at its first failed check
STOPPED = -signal.SIGKILL


def read_tsv(path, width):
    """Rows of a table with a header line, where # starts a comment; any other line fails."""
    rows = []
    for number, line in enumerate(read_lines(path)[1:], 2):
        fields = line.split("\t")
        if line and not line.startswith("#"):
            if len(fields) != width:
                raise ValueError("%s:%d: %d fields, %d expected" % (path, number, len(fields), width))
            rows.append(fields)
    return rows


def read_table():
    rows = [dict(zip(COLUMNS, fields)) for fields in read_tsv(TABLE, len(COLUMNS))]
    for row in rows:
        row["line"] = int(row["line"])
    return rows


def read_lines(path):
    with open(os.path.join(REPO, path)) as handle:
        return handle.read().split("\n")


def locate(row, lines):
    """Line of a row's old text: its own line, or else the one line near it with that text."""
    number = row["line"]
    if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    near = [i + 1 for i, text in enumerate(lines)
            if text.strip() == row["old"].strip() and abs(i + 1 - number) <= NEAR]
    if len(near) > 1:
        raise ValueError("%s has its old text on lines %s" % (row["id"], near))
    return near[0] if near else None


def mutated(row, lines, number):
    indent = re.match(r"\s*", lines[number - 1]).group(0)
    return lines[:number - 1] + [indent + row["new"].strip()] + lines[number:]


def run_copy(folder, build_dir, target, timeout, row=None, number=0):
    """Exit code of a test target in a copy of the tree with one row applied, None after a time-out and
    STOPPED at a failed check."""
    # logs of an earlier run must not judge this one
    shutil.rmtree(folder, ignore_errors=True)
    tree = os.path.join(folder, "tree")
    skip = {build_dir, os.path.join(REPO, ".git")}
    shutil.copytree(REPO, tree, symlinks=True, ignore=lambda parent, names: [
        n for n in names if os.path.realpath(os.path.join(parent, n)) in skip])
    if row:
        with open(os.path.join(tree, row["file"]), "w") as handle:
            handle.write("\n".join(mutated(row, read_lines(row["file"]), number)))
    goal = ["test-top-one", "TEST=" + target[4:]] if target.startswith("top:") else [target]
    # The copy's make runs one job in the slot of its row and takes no flag from the make that called
    # us. Slots of the pool that a timed-out make held would be lost with it.
    environment = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    start = time.time()
    logs = Logs(folder)
    with open(os.path.join(folder, "make.log"), "w") as log:
        process = subprocess.Popen(["make", "-C", tree, "BUILD_DIR=" + os.path.join(folder, "build")] + goal,
                                   stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True, env=environment)
        while True:
            try:
                return process.wait(timeout=POLL), time.time() - start
            except subprocess.TimeoutExpired:
                pass
            late = timeout is not None and time.time() - start > timeout
            if late or logs.check_failed():
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return None if late else STOPPED, time.time() - start


class Logs:
    """The logs of a running row, read as they grow for a failed check."""

    def __init__(self, folder):
        self.folder = folder
        self.read = {}

    def check_failed(self):
        for parent, folders, names in os.walk(self.folder):
            folders[:] = [f for f in folders if f != "tree"]
            for name in names:
                if name.endswith(".log") and self.grown(os.path.join(parent, name)):
                    return True
        return False

    def grown(self, path):
        """Whether the whole lines added to a log since the last look hold a failed check."""
        offset, inside = self.read.get(path, (0, False))
        try:
            size = os.path.getsize(path)
            # a log written anew by a later step of the target
            offset, inside = (0, False) if size < offset else (offset, inside)
            with open(path, "rb") as handle:
                handle.seek(offset)
                while offset < size:
                    text = handle.read(min(size - offset, LOG_KEEP))
                    cut = text.rfind(b"\n") + 1
                    if not cut and len(text) < LOG_KEEP:
                        break
                    # A line longer than a piece is searched at its start only, so the next piece
                    # is searched from the end of that line.
                    begin = text.find(b"\n") + 1 if inside else 0
                    end = cut or len(text)
                    if (begin or not inside) and CHECK_FAILED.search(text, begin, end):
                        return True
                    inside = not cut
                    offset += end
                    handle.seek(offset)
        except OSError:
            return False
        finally:
            self.read[path] = offset, inside
        return False


def scan(path, patterns):
    """First line that each pattern matches in a log, up to the first match of the first one. A mutant can leave logs of several GB, so they are
    read a megabyte at a time, and the end of a piece is carried into the next one."""
    found, carry = [None] * len(patterns), ""
    with open(path, errors="replace") as handle:
        # a match of the first pattern decides, so the rest of the log is not read
        while None in found and found[0] is None:
            piece = handle.read(1 << 20)
            text = carry + piece
            # whole lines only, unless a line runs over two pieces
            cut = text.rfind("\n") + 1 if piece and len(text) < 2 << 20 else len(text)
            for index, pattern in enumerate(patterns):
                if found[index] is None and (match := pattern.search(text, 0, cut)):
                    found[index] = text[match.start():cut].split("\n")[0].strip()[:100]
            if not piece:
                break
            carry = text[cut:] if cut < len(text) else "" if text.endswith("\n") else "\0" + text[-200:]
    return found


class Slots:
    """Job slots of the make that started us, so that the rows share its job pool. Without a jobserver
    every worker of the pool runs at once."""

    def __init__(self):
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK) if match else None
        self.lock = threading.Lock()
        self.own_free = True

    def take(self):
        # A worker that waits for a token of the pool must still see our own slot come free. With
        # two jobs the other job holds the only token, and a blocking read would leave a core idle
        # until that job ends.
        while True:
            with self.lock:
                if self.own_free or self.fifo is None:
                    self.own_free = False
                    return None
            select.select([self.fifo], [], [], POLL)
            try:
                return os.read(self.fifo, 1)
            except BlockingIOError:
                pass

    def give(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.fifo, token)


def trim(folder):
    """Cut every log of a row's run down to its first and last megabyte."""
    for parent, folders, names in os.walk(folder):
        folders[:] = [f for f in folders if f != "tree"]
        for name in names:
            path = os.path.join(parent, name)
            size = os.path.getsize(path)
            if not name.endswith(".log") or size <= 2 * LOG_KEEP:
                continue
            with open(path, "rb") as handle:
                head = handle.read(LOG_KEEP)
                handle.seek(size - LOG_KEEP)
                tail = handle.read()
            head, tail = head[:head.rfind(b"\n") + 1], tail[tail.find(b"\n") + 1:]
            with open(path, "wb") as handle:
                handle.write(head + b"[%d bytes left out]\n" % (size - len(head) - len(tail)) + tail)


def judge(code, folder):
    if code == 0:
        return "survived", ""
    if code is None:
        return "timeout", ""
    refused = None
    for parent, folders, names in os.walk(folder):
        folders[:] = [f for f in folders if f != "tree"]
        for name in sorted(n for n in names if n.endswith(".log")):
            failure, build = scan(os.path.join(parent, name), [RUNTIME_FAILURE, BUILD_FAILURE])
            if failure:
                return "killed", failure
            refused = refused or build
    return ("no build", refused) if refused else ("error", "exit %d without a failed check" % code)


def rst_table(header, body):
    if not body:
        return "None."
    widths = [max(len(str(r[i])) for r in [header] + body) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    lines = ["  ".join(str(c).ljust(w) for c, w in zip(r, widths)).rstrip() for r in [header] + body]
    return "\n".join([rule, lines[0], rule] + lines[1:] + [rule])


def write_doc(path, results, units, seconds, jobs, ids, proofs):
    rows = read_table()
    equivalents, waivers = read_tsv(EQUIVALENTS, 2), read_tsv(WAIVERS, 2)
    left = re.findall(r"^# (M\d+) left the table: (.*)$", "\n".join(read_lines(TABLE)), re.M)
    left += [(i, "its line is gone (%s)" % d) for i, (r, d) in sorted(results.items()) if r == "gone"]
    result = {r["id"]: results.get(r["id"], ("not run",))[0] for r in rows}
    body = [(r["id"], r["unit"], r["class"], "``%s``" % r["old"].strip(), "``%s``" % r["new"].strip(),
             r["test"][4:] + " (top)" if r["test"].startswith("top:") else r["test"], result[r["id"]])
            for r in rows]
    rates = []
    for unit in sorted({r["unit"] for r in rows}):
        mine = [result[r["id"]] for r in rows if r["unit"] == unit]
        ran = [m for m in mine if m not in ("not run", "gone")]
        rates.append((unit, len(mine), len(ran), ran.count("killed"), ran.count("equivalent"), ran.count("waived"),
                      "%d%%" % round(100 * ran.count("killed") / len(ran)) if ran else ""))
    verdicts = list(result.values())
    scope = "rows %s" % ", ".join(ids) if ids else "the units %s" % ", ".join(sorted(units))
    with open(os.path.join(os.path.dirname(__file__), "mutants.rst.in")) as handle:
        text = handle.read() % {
            "near": NEAR, "min_rows": MIN_ROWS, "max_waivers": MAX_WAIVERS, "scope": scope,
            "seconds": seconds, "jobs": jobs,
            "summary": rst_table(("Rows", "Killed", "Equivalent", "Waived", "Other", "Not run"), [(
                len(verdicts), verdicts.count("killed"), verdicts.count("equivalent"), verdicts.count("waived"),
                len(verdicts) - sum(verdicts.count(v) for v in ("killed", "equivalent", "waived", "not run")),
                verdicts.count("not run"))]),
            "results": rst_table(("Id", "Unit", "Class", "Old text", "New text", "Test", "Result"), body),
            "equivalents": rst_table(("Id", "Reason", "Proof"), [(i, w, proofs.get(i, "not checked"))
                                                                 for i, w in sorted(equivalents)]),
            "waivers": rst_table(("Id", "Reason", "Proof"), [(i, w, proofs.get(i, "not checked"))
                                                             for i, w in sorted(waivers)]),
            "left": rst_table(("Id", "Reason"), left),
            "rates": rst_table(("Unit", "Rows", "Run", "Killed", "Equivalent", "Waived", "Kill rate"), rates)}
    with open(path, "w") as handle:
        handle.write(text)


def check_lists(equiv):
    """Problems of the equivalent and waived rows, and the recorded proof of each as (standing, builds,
    detail). The proofs are checked on every run, whichever rows it runs."""
    table = {r["id"]: r for r in read_table()}
    equivalents, waivers = dict(read_tsv(EQUIVALENTS, 2)), dict(read_tsv(WAIVERS, 2))
    problems = ["%d waivers, at most %d" % (len(waivers), MAX_WAIVERS)] * (len(waivers) > MAX_WAIVERS)
    problems += ["%s is listed both as equivalent and as waived" % i for i in equivalents if i in waivers]
    proofs = {}
    for kind, listed in (("equivalent row", equivalents), ("waiver", waivers)):
        for ident, reason in sorted(listed.items()):
            if not reason.strip():
                problems.append("%s %s gives no reason" % (kind, ident))
            if ident not in table:
                problems.append("%s %s names no row" % (kind, ident))
                continue
            if ident not in equiv.PROOFS:
                problems.append("%s %s has no proof" % (kind, ident))
                continue
            row = table[ident]
            if not locate(row, read_lines(row["file"])):
                continue
            standing, builds, detail = proofs[ident] = equiv.recorded(row)
            print("mutants: proof of %s: %s" % (ident, detail), flush=True)
            if not standing:
                problems.append("the proof of %s %s does not stand" % (kind, ident))
            elif kind == "equivalent row" and builds != set(equiv.BUILDS):
                problems.append("equivalent row %s is proved in the %s build only, which makes it a waiver" % (
                    ident, " and ".join(sorted(builds))))
    return equivalents, waivers, proofs, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--units", default="")
    parser.add_argument("--ids", default="", help="only these rows, separated by commas")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--doc", help="write the results page of the last run here, and run nothing")
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build_dir)
    work = os.path.join(build_dir, "mutants")
    saved = os.path.join(work, "results.tsv")
    checked = os.path.join(work, "proof-checks.tsv")
    if args.doc:
        with open(saved) as handle:
            units, seconds, jobs, ids = handle.readline().rstrip("\n").split("\t")
        results = {i: (r, d) for i, r, d in read_tsv(saved, 3)}
        proofs = dict(read_tsv(checked, 2))
        write_doc(args.doc, results, units.split(), float(seconds), int(jobs), [i for i in ids.split(",") if i],
                  proofs)
        return 0

    import equiv
    start = time.time()
    os.makedirs(work, exist_ok=True)
    units = args.units.split()
    ids = [i for i in args.ids.split(",") if i]
    rows = [r for r in read_table() if r["unit"] in units and (not ids or r["id"] in ids)]
    problems = ["%s is not a row of the units run" % i for i in ids if i not in {r["id"] for r in rows}]
    results, places = {}, {}
    for row in rows:
        try:
            places[row["id"]] = locate(row, read_lines(row["file"]))
            if places[row["id"]] is None:
                results[row["id"]] = ("gone", "%s line %d" % (row["file"], row["line"]))
        except (OSError, ValueError) as error:
            results[row["id"]] = ("error", str(error))
    live = [r for r in rows if places.get(r["id"])]
    for unit in [] if ids else units:
        if sum(r["unit"] == unit for r in live) < MIN_ROWS:
            problems.append("%s has fewer than %d rows" % (unit, MIN_ROWS))

    # proofs as recorded by make mutants-equiv
    equivalents, waivers, proofs, listed = check_lists(equiv)
    problems += listed

    slots = Slots()

    def slotted(function, *arguments):
        token = slots.take()
        try:
            return function(*arguments)
        finally:
            slots.give(token)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        targets = sorted({r["test"] for r in live})
        folders = {t: os.path.join(work, "reference", re.sub(r"\W", "_", t)) for t in targets}
        reference = dict(zip(targets, pool.map(lambda t: slotted(run_copy, folders[t], build_dir, t, None),
                                               targets)))
        for target, (code, seconds) in sorted(reference.items()):
            print("mutants: unchanged %s %s in %.0f s" % (target, "FAILS" if code else "passes", seconds),
                  flush=True)

        def one(row):
            code, seconds = reference[row["test"]]
            if code != 0:
                return "test fails unmutated", "see " + folders[row["test"]]
            number, folder = places[row["id"]], os.path.join(work, row["id"])
            code, seconds = slotted(run_copy, folder, build_dir, row["test"], 10 * seconds + 60, row, number)
            result, detail = judge(code, folder)
            if result == "killed":
                trim(folder)
            detail = ("line %d. " % number if number != row["line"] else "") + detail
            print("%-4s %-14s %-8s %-24s %-10s %4.0f s %s" % (
                row["id"], row["unit"], row["class"], row["test"], result, seconds, detail[:100]), flush=True)
            return result, detail

        # longest tests first
        live.sort(key=lambda r: -reference[r["test"]][1])
        results.update(zip([r["id"] for r in live], pool.map(one, live)))

    # A survivor is an equivalent row only with a standing proof in both builds, and a waiver with a
    # standing proof of its own. Every other survivor fails the run.
    for ident, (standing, builds, detail) in proofs.items():
        if results.get(ident, ("",))[0] != "survived" or not standing:
            continue
        if ident in equivalents and builds == set(equiv.BUILDS):
            results[ident] = ("equivalent", detail)
        elif ident in waivers:
            results[ident] = ("waived", detail)
    for ident in sorted(set(equivalents) | set(waivers)):
        if results.get(ident, ("",))[0] == "killed":
            print("mutants: %s is listed as %s but its test kills it" % (
                ident, "equivalent" if ident in equivalents else "waived"))

    seconds = time.time() - start
    with open(saved, "w") as handle:
        handle.write("%s\t%.0f\t%d\t%s\n" % (" ".join(sorted(units)), seconds, args.jobs, ",".join(ids)))
        handle.writelines("%s\t%s\t%s\n" % (i, r, d.replace("\t", " "))
                          for i, (r, d) in sorted(results.items()))
    with open(checked, "w") as handle:
        handle.write("id\tproof\n")
        handle.writelines("%s\t%s\n" % (i, d.replace("\t", " ")) for i, (_, _, d) in sorted(proofs.items()))
    for ident, (result, detail) in sorted(results.items()):
        if result not in ("killed", "equivalent", "waived"):
            print("mutants: %s %s %s" % (ident, result, detail[:100]))
    verdicts = [results[r["id"]][0] for r in rows]
    for problem in problems:
        print("mutants: " + problem)
    counts = {v: verdicts.count(v) for v in ("killed", "equivalent", "waived", "gone")}
    failed = len(verdicts) - sum(counts.values())
    print("%d rows: %d killed, %d equivalent, %d waived, %d failed, %d gone, in %.0f s" % (
        len(verdicts), counts["killed"], counts["equivalent"], counts["waived"], failed, counts["gone"], seconds))
    return 1 if failed or problems or not live else 0


if __name__ == "__main__":
    sys.exit(main())
