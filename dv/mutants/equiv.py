#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original RTL, in both builds.

A row whose change is combinational is compared with eqy. A row that changes a reset value is
compared from reset with a SymbiYosys miter of the two copies (see SEQUENTIAL).
"""

import argparse
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run  # noqa: E402

REPO = run.REPO
BUILDS = {"large": "rtl/gha_large_params.f", "small": "rtl/gha_small_params.f"}

# Rows that change a reset value, proved on the module that holds every reader of the register.
# Both copies get reset in their first cycle and share every input, and PDR proves that their
# outputs are equal in every cycle after that one, so the proof is unbounded. The first cycle is
# left out because it shows the state from before the reset. Registers without a reset start
# from values of their own in each copy.
#
# Each single-port RAM is replaced by a stand-in whose read data is an input that both copies
# share, and whose accesses (enable, write, address while enabled, data while writing) become
# outputs of the miter. Two RAMs that start alike and see the same accesses return the same data,
# so the stand-in hides no difference.
SEQUENTIAL = {
    "M42": {"top": "gha_dbg_trace", "files": "rtl/core/gha_dbg_trace.v", "rams": ["u_top.u_ram"]},
    "M43": {"top": "gha_dbg_core", "files": "rtl/core/gha_dbg_*.v", "rams": ["u_top.u_trace.u_ram"]},
}
RAM_STAND_IN = """module gha_ram_sp #(
    parameter DEPTH = 1024,
    parameter WIDTH = 959
) (
    input wire clk,
    input wire ce,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);
  wire [WIDTH-1:0] shared_rdata;
  wire seen_ce = ce;
  wire seen_we = ce && we;
  wire [$clog2(DEPTH)-1:0] seen_addr = ce ? addr : {$clog2(DEPTH){1'b0}};
  wire [WIDTH-1:0] seen_wdata = (ce && we) ? wdata : {WIDTH{1'b0}};
  assign rdata = shared_rdata;
endmodule
"""
SEQUENTIAL_TIMEOUT = 3600


def build_parameters(params_file, top_text):
    """Parameters of one build that the proof's top module declares."""
    values = []
    with open(os.path.join(REPO, params_file)) as handle:
        for word in handle.read().split():
            match = re.match(r"^-G(\w+)=(\S+)$", word)
            if match and re.search(r"\bparameter\s+%s\b" % match.group(1), top_text):
                values.append("%s=%s" % match.groups())
    return values


def reset_wrapper(top_text, module):
    """Top of one copy: the module with its reset forced low in the first cycle."""
    match = re.search(r"module\s+%s\s*(#\((.*?)\))?\s*\((.*?)\);" % module, top_text, re.S)
    params, ports = match.group(2) or "", match.group(3)
    names = re.findall(r"\b(?:input|output)\s+wire\s+(?:\[[^\]]*\]\s*)?(\w+)", ports)
    overrides = ", ".join(".%s(%s)" % (p, p) for p in re.findall(r"parameter\s+(\w+)", params))
    connections = ",\n".join("      .%s(%s)" % (n, "rst_n && started" if n == "rst_n" else n) for n in names)
    return ("`include \"gha_defs.vh\"\n\nmodule equiv_top %s(%s);\n\n"
            "  reg started = 1'b0;\n\n  always @(posedge clk) begin\n    started <= 1'b1;\n  end\n\n"
            "  %s %su_top (\n%s\n  );\n\nendmodule\n") % (
                "#(%s) " % params if params else "", ports, module,
                "#(%s) " % overrides if overrides else "", connections)


def prove_sequential(row, spec, build, params_file, work):
    """Miter of the original and the mutant from reset, proved with PDR. Returns the exit code."""
    top_file = os.path.join(REPO, spec.get("top_file", os.path.join("rtl", "core", spec["top"] + ".v")))
    with open(top_file) as handle:
        top_text = handle.read()
    files = sorted(glob.glob(os.path.join(REPO, spec["files"])))
    for side in ("gold", "gate"):
        for path in files:
            with open(path) as handle:
                lines = handle.read().split("\n")
            if side == "gate" and os.path.samefile(path, os.path.join(REPO, row["file"])):
                lines[row["line"] - 1] = row["new"]
            with open(os.path.join(work, side, os.path.basename(path)), "w") as handle:
                handle.write("\n".join(lines))
    wrapper = os.path.join(work, "equiv_top.v")
    with open(wrapper, "w") as handle:
        handle.write(reset_wrapper(top_text, spec["top"]))

    params = " ".join("-G " + p for p in build_parameters(params_file, top_text))
    include = os.path.join(REPO, "rtl", "include")
    stand_in = os.path.join(work, "gha_ram_sp.v")
    with open(stand_in, "w") as handle:
        handle.write(RAM_STAND_IN)
    library = [stand_in] + sorted(f for f in glob.glob(os.path.join(REPO, "rtl", "lib", "*.v"))
                                  if os.path.basename(f) != "gha_ram_sp.v")
    script = []
    for side in ("gold", "gate"):
        sources = [wrapper] + [os.path.join(work, side, os.path.basename(f)) for f in files] + library
        if "top_file" in spec:
            sources.append(top_file)
        script += ["read_slang -I %s --top equiv_top %s %s" % (include, params, " ".join(sources)),
                   "hierarchy -top equiv_top", "proc", "flatten"]
        for ram in spec["rams"]:
            script.append("expose -input w:%s.shared_rdata" % ram)
            script.append("expose " + " ".join("w:%s.seen_%s" % (ram, p) for p in ("ce", "we", "addr", "wdata")))
        script += ["opt_clean", "rename equiv_top %s" % side, "design -stash %s" % side]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "miter -equiv -flatten -make_assert gold gate miter", "hierarchy -top miter",
               "chformal -assert -skip 1", "memory_map", "opt", "opt_merge -share_all", "opt"]
    config = os.path.join(work, "%s.sby" % row["id"])
    with open(config, "w") as handle:
        handle.write("[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n%s\n" % "\n".join(script))
    log = os.path.join(work, "sby.log")
    with open(log, "w") as out:
        try:
            code = subprocess.run(["sby", "-f", config], stdout=out, stderr=subprocess.STDOUT, cwd=work,
                                  timeout=SEQUENTIAL_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            out.write("equiv: no result within %d s\n" % SEQUENTIAL_TIMEOUT)
            code = 1
    print("equiv: %s %s build: %s (log %s)" % (row["id"], build, "PASS" if code == 0 else "FAIL", log))
    return code


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="row of the mutant table, for example M05")
    parser.add_argument("--build-dir", default=os.environ.get("BUILD_DIR", "build"))
    args = parser.parse_args()

    rows = {r["id"]: r for r in run.read_table()}
    if args.id not in rows:
        print("equiv: no row %s" % args.id, file=sys.stderr)
        return 1
    row = rows[args.id]
    module = os.path.splitext(os.path.basename(row["file"]))[0]

    # a wrapper may restrict the comparison to what the rest of the design reads
    wrapper = os.path.join(REPO, "dv", "mutants", "equiv", "%s.v" % args.id)
    if os.path.exists(wrapper):
        with open(wrapper) as handle:
            top = re.search(r"^\s*module\s+(\w+)", handle.read(), re.M).group(1)
        top_path = wrapper
    else:
        top = module
        top_path = os.path.join(REPO, row["file"])
    with open(top_path) as handle:
        top_text = handle.read()

    failed = 0
    for build, params_file in sorted(BUILDS.items()):
        work = os.path.abspath(os.path.join(args.build_dir, "mutants", "equiv", args.id, build))
        os.makedirs(os.path.join(work, "gold"), exist_ok=True)
        os.makedirs(os.path.join(work, "gate"), exist_ok=True)
        if args.id in SEQUENTIAL:
            with open(os.path.join(REPO, row["file"])) as handle:
                if handle.read().split("\n")[row["line"] - 1] != row["old"]:
                    print("equiv: %s line %d no longer holds the old text" % (row["file"], row["line"]))
                    return 1
            failed += prove_sequential(row, SEQUENTIAL[args.id], build, params_file, work) != 0
            continue
        with open(os.path.join(REPO, row["file"])) as handle:
            lines = handle.read().split("\n")
        if lines[row["line"] - 1] != row["old"]:
            print("equiv: %s line %d no longer holds the old text" % (row["file"], row["line"]))
            return 1
        gold = os.path.join(work, "gold", os.path.basename(row["file"]))
        gate = os.path.join(work, "gate", os.path.basename(row["file"]))
        with open(gold, "w") as handle:
            handle.write("\n".join(lines))
        lines[row["line"] - 1] = row["new"]
        with open(gate, "w") as handle:
            handle.write("\n".join(lines))

        sources = [wrapper] if os.path.exists(wrapper) else []
        params = " ".join("-G " + p for p in build_parameters(params_file, top_text))
        include = os.path.join(REPO, "rtl", "include")
        library = " ".join(os.path.join(REPO, "rtl", "lib", f)
                           for f in sorted(os.listdir(os.path.join(REPO, "rtl", "lib")))
                           if f.endswith(".v"))

        def read(design):
            return "read_slang -I %s --top %s %s %s %s %s\nprep -top %s\n" % (
                include, top, params, " ".join(sources), design,
                library if not row["file"].startswith("rtl/lib/") else "", top)

        # the net the row assigns may differ inside, so it is not a match point
        target = re.match(r"^\s*(?:assign\s+|wire\s+(?:\[[^]]*\]\s*)?)?(\w+)", row["old"]).group(1)
        config = os.path.join(work, "%s.eqy" % args.id)
        with open(config, "w") as handle:
            handle.write("[gold]\n%s\n[gate]\n%s\n" % (read(gold), read(gate)))
            if sources:
                # a wrapper is compared at its own ports only
                ports = re.findall(r"\b(?:input|output)\s+wire\s+(?:\[[^\]]*\]\s*)?(\w+)", top_text)
                handle.write("[match *]\nnodefault\n")
                handle.write("".join("gold-match %s\n" % port for port in ports) + "\n")
            else:
                handle.write("[match *]\ngold-nomatch *%s*\ngate-nomatch *%s*\n\n" % (target, target))
            handle.write("[strategy abc]\nuse sby\ndepth 5\nengine abc pdr\n")
        log = os.path.join(work, "eqy.log")
        with open(log, "w") as out:
            code = subprocess.run(["eqy", "-f", "-j", str(os.cpu_count() or 2), "-d",
                                   os.path.join(work, "proof"), config],
                                  stdout=out, stderr=subprocess.STDOUT, cwd=work).returncode
        status = "PASS" if code == 0 else "FAIL"
        print("equiv: %s %s build: %s (log %s)" % (args.id, build, status, log))
        failed += code != 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
