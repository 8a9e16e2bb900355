#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original RTL with eqy, in both builds."""

import argparse
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run  # noqa: E402

REPO = run.REPO
BUILDS = {"large": "rtl/gha_large_params.f", "small": "rtl/gha_small_params.f"}


def build_parameters(params_file, top_text):
    """Parameters of one build that the proof's top module declares."""
    values = []
    with open(os.path.join(REPO, params_file)) as handle:
        for word in handle.read().split():
            match = re.match(r"^-G(\w+)=(\S+)$", word)
            if match and re.search(r"\bparameter\s+%s\b" % match.group(1), top_text):
                values.append("%s=%s" % match.groups())
    return values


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
