#!/usr/bin/env python3
"""Prove rows of the mutant table equivalent to the original RTL from reset, and record what each proof read."""

import fcntl
import glob
import hashlib
import os
import re
import signal
import subprocess
import sys
import time

import run

BUILDS = {"large": "rtl/gha_large_params.f", "small": "rtl/gha_small_params.f"}
TIMEOUT = 3600
RECORD = "dv/mutants/proofs.tsv"
RECORD_HEADER = ["id\toutcome\tfile\tsha256",
                 "# Written by make mutants-equiv after a passing proof: every file that the proof read, with its"
                 " hash. make mutants fails when one of them has changed since."]

# Each waived row is proved on a module that holds every reader of what it changes. Both copies share
# every input, a clocked top is reset in its first cycle, and PDR proves the outputs equal in every
# later cycle. The first cycle is left out because it shows the state from before the reset, and
# registers without a reset start from values of their own in each copy. Each single-port RAM becomes a
# stand-in whose read data is an input that both copies share and whose accesses are outputs, so that a
# difference in what reaches the RAM still shows.
PROOFS = {
    # a row that changes no register is proved for every state, with each register cut into an input
    # that both copies share and an output that they must agree on
    "M05": {"top": "gha_regs", "files": "rtl/core/gha_regs.v", "cut": True},
    # the wrapper compares only what the register block reads of the error report
    "M18": {"top": "equiv_m18", "top_file": "dv/mutants/equiv/M18.v", "files": "rtl/core/gha_sf_lookup.v"},
    "M42": {"top": "gha_dbg_trace", "files": "rtl/core/gha_dbg_trace.v", "rams": ["u_top.u_ram"]},
    # proved in the small build, which test-unit-dbg runs, because the large build's proof was still
    # undecided after 30 minutes
    "M43": {"top": "gha_dbg_core", "files": "rtl/core/gha_dbg_*.v", "rams": ["u_top.u_trace.u_ram"],
            "builds": ["small"]},
    # The wrapper compares the execute command masked outside exec_valid. Its field selects by
    # tracker become shifts whose out-of-range bits are x, which the AIGER writer refuses, so peepopt
    # turns them into selects that stay in range.
    "M82": {"top": "equiv_m82", "top_file": "dv/mutants/equiv/M82.v",
            "files": ["rtl/core/gha_trk_atomic.v", "rtl/core/gha_trk_pick.v"], "peepopt": True},
}
PORT = r"\b(?:input|output)\s+wire\s+(?:\[[^\]]*\]\s*)?(\w+)"
STAND_IN = "dv/mutants/equiv/gha_ram_sp.v"


def write(path, lines):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) if isinstance(lines, list) else lines)
    return path


def reader(top, params_file, top_text, sources):
    """Yosys read-in of one copy with the build's parameters that the top declares."""
    params = re.findall(r"-G(\w+)=(\S+)", " ".join(run.read_lines(params_file)))
    values = " ".join("-G %s=%s" % p for p in params if re.search(r"\bparameter\s+%s\b" % p[0], top_text))
    return "read_slang -I %s --top %s %s %s" % (os.path.join(run.REPO, "rtl", "include"), top, values,
                                                 " ".join(sources))


def reset_wrapper(top_text, module):
    """The module with its reset forced low in the first cycle."""
    match = re.search(r"module\s+%s\s*(#\((.*?)\))?\s*\((.*?)\);" % module, top_text, re.S)
    params, ports = match.group(2) or "", match.group(3)
    overrides = ", ".join(".%s(%s)" % (p, p) for p in re.findall(r"parameter\s+(\w+)", params))
    connections = ",\n".join("      .%s(%s)" % (n, "rst_n && started" if n == "rst_n" else n)
                             for n in re.findall(PORT, ports))
    return ("`include \"gha_defs.vh\"\n\nmodule equiv_top %s(%s);\n\n  reg started = 1'b0;\n\n"
            "  always @(posedge clk) begin\n    started <= 1'b1;\n  end\n\n"
            "  %s %su_top (\n%s\n  );\n\nendmodule\n"
            % ("#(%s) " % params if params else "", ports, module, "#(%s) " % overrides if overrides else "",
               connections))


def design_files(spec):
    """RTL files of a proof that the mutant may change, relative to the tree."""
    patterns = spec["files"] if isinstance(spec["files"], list) else [spec["files"]]
    return sorted({os.path.relpath(f, run.REPO) for p in patterns for f in glob.glob(os.path.join(run.REPO, p))})


def library_files():
    """The RAM stand-in and the other library modules, relative to the tree."""
    found = glob.glob(os.path.join(run.REPO, "rtl/lib/*.v"))
    return [STAND_IN] + sorted(os.path.relpath(f, run.REPO) for f in found if not f.endswith("/gha_ram_sp.v"))


def miter(row, number, spec, params_file, work):
    """sby configuration of the miter of the original and the mutant."""
    top_text = "\n".join(run.read_lines(spec.get("top_file", "rtl/core/%s.v" % spec["top"])))
    files = design_files(spec)
    clocked = re.search(r"\binput\s+wire\s+rst_n\b", top_text) and not spec.get("cut")
    top = [write(os.path.join(work, "equiv_top.v"), reset_wrapper(top_text, spec["top"]))] if clocked else []
    top += [os.path.join(run.REPO, spec["top_file"])] if "top_file" in spec else []
    library = [os.path.join(run.REPO, f) for f in library_files()]
    name = "equiv_top" if clocked else spec["top"]
    script = []
    for side in ("gold", "gate"):
        sources = [write(os.path.join(work, side, os.path.basename(f)),
                         run.mutated(row, run.read_lines(f), number) if side == "gate" and f == row["file"]
                         else run.read_lines(f)) for f in files]
        script += [reader(name, params_file, top_text, top + sources + library), "hierarchy -top " + name, "proc"]
        script += ["opt_expr", "wreduce", "peepopt", "opt_clean"] * bool(spec.get("peepopt"))
        script += ["flatten"]
        for ram in spec.get("rams", []):
            script += ["expose -input w:%s.shared_rdata" % ram,
                       "expose " + " ".join("w:%s.seen_%s" % (ram, p) for p in ("ce", "we", "addr", "wdata"))]
        script += ["memory_map", "opt_clean", "expose -evert-dff"] * bool(spec.get("cut"))
        script += ["opt_clean", "rename %s %s" % (name, side), "design -stash " + side]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "miter -equiv -flatten -make_assert gold gate miter", "hierarchy -top miter"]
    script += ["chformal -assert -skip 1"] * bool(clocked)
    script += ["memory_map", "opt", "opt_merge -share_all", "opt"]
    return write(os.path.join(work, "%s.sby" % row["id"]),
                 "[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n%s\n" % "\n".join(script))


def prove(row, number, build_dir, build):
    """Whether one build proves the row equivalent, and how it went."""
    work = os.path.join(os.path.abspath(build_dir), "mutants", "equiv", row["id"], build)
    config = miter(row, number, PROOFS[row["id"]], BUILDS[build], work)
    start = time.time()
    with open(os.path.join(work, "sby.log"), "w") as out:
        process = subprocess.Popen(["sby", "-f", config], stdout=out, stderr=subprocess.STDOUT, cwd=work,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    verdict = {0: "proved", None: "undecided"}.get(code, "not proved (exit %s)" % code)
    return code == 0, "%s %s in %.0f s" % (build, verdict, time.time() - start)


def inputs(row):
    """Every file that the proof of a row reads, the row's own file first."""
    spec = PROOFS[row["id"]]
    found = [row["file"]] + design_files(spec) + [spec.get("top_file", "rtl/core/%s.v" % spec["top"])]
    found += library_files() + sorted(os.path.relpath(f, run.REPO)
                                      for f in glob.glob(os.path.join(run.REPO, "rtl/include/*.vh")))
    found += [BUILDS[b] for b in spec.get("builds", BUILDS)]
    return list(dict.fromkeys(found))


def proved_builds(outcome):
    """Builds that a recorded outcome names as proved."""
    return set(re.findall(r"\b(%s) proved in\b" % "|".join(BUILDS), outcome))


def digest(path):
    with open(os.path.join(run.REPO, path), "rb") as handle:
        return hashlib.sha256(handle.read()).hexdigest()


def read_record():
    """{id: (outcome, {file: sha256})} of the recorded proofs."""
    record = {}
    if os.path.exists(os.path.join(run.REPO, RECORD)):
        for ident, outcome, path, value in run.read_tsv(RECORD, 4):
            record.setdefault(ident, (outcome, {}))[1][path] = value
    return record


def write_record(record):
    lines = RECORD_HEADER + ["%s\t%s\t%s\t%s" % (i, outcome, f, value)
                             for i, (outcome, files) in sorted(record.items()) for f, value in files.items()]
    write(os.path.join(run.REPO, RECORD), "\n".join(lines) + "\n")


def recorded(row):
    """Whether the recorded proof of a row still stands, the builds it proved and why."""
    entry = read_record().get(row["id"])
    if entry is None:
        return False, set(), "no recorded proof, run make mutants-equiv ID=%s" % row["id"]
    outcome, files = entry
    changed = [f for f in inputs(row) if f not in files or not os.path.exists(os.path.join(run.REPO, f))
               or digest(f) != files[f]]
    changed += [f for f in files if f not in inputs(row)]
    if changed:
        return False, proved_builds(outcome), "%s changed since its proof, run make mutants-equiv ID=%s" % (
            ", ".join(changed), row["id"])
    return True, proved_builds(outcome), "%s, its files unchanged since" % outcome


def main():
    rows = {r["id"]: r for r in run.read_table()}
    idents = sys.argv[2:]
    if len(sys.argv) < 3 or any(i not in PROOFS for i in idents):
        print("usage: equiv.py BUILD_DIR ID..., each ID a row with a proof: %s" % " ".join(PROOFS))
        return 1
    failed = 0
    for ident in idents:
        row = rows[ident]
        number = run.locate(row, run.read_lines(row["file"]))
        if number is None:
            print("equiv: the old text of %s is gone" % ident)
            failed += 1
            continue
        read = {f: digest(f) for f in inputs(row)}
        outcome = [prove(row, number, sys.argv[1], build) for build in PROOFS[ident].get("builds", BUILDS)]
        detail = ", ".join(d for _, d in outcome)
        print("equiv: %s %s" % (ident, detail))

        # A failed proof takes the row's record away, so that make mutants fails until it passes again.
        # The lock keeps proofs of other rows that end at the same time from losing each other's rows.
        with open(os.path.join(run.REPO, RECORD), "a") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            record = read_record()
            record.pop(ident, None)
            if all(proved for proved, _ in outcome):
                record[ident] = (detail, read)
            else:
                failed += 1
            write_record(record)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
