#!/usr/bin/env python3
"""Draw RTL lines for the mutant table and give each one fault."""

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys

import run

# test target of each unit, "top:NAME" naming a top-level test
UNIT_TESTS = dict(pair.split("=") for pair in """gha_sf=test-unit-sf gha_dbuf=test-unit-dbuf
    gha_regs=test-unit-regs gha_evc=test-unit-regs gha_snp=test-unit-snp gha_trk=test-unit-trk
    gha_bie=test-unit-bie gha_dec=test-unit-dec gha_dbg=test-unit-dbg gha_ingress=top:random_contention
    gha_egr=top:random_traffic gha_axi=top:axi_errors gha_bie_walk=top:dom_exit_idle gha_fifo=test-unit-dbuf
    gha_ram_1r1w=test-unit-dbuf gha_ram_sp=test-unit-sf gha_plru=test-unit-sf gha_set_index=test-unit-sf
    gha_secded_enc=test-unit-sf gha_secded_dec=test-unit-sf gha_rr_arbiter=top:random_traffic
    gha_age_matrix=top:random_contention""".split())
# files whose logic only a top-level test reaches
FILE_TESTS = {"rtl/core/gha_sf_walk.v": "top:dom_exit_idle"}

# in the order preferred on a tie
OPERATORS = ["invert_condition", "and_to_or", "or_to_and", "eq_to_ne", "ne_to_eq", "lt_to_le", "le_to_lt",
             "gt_to_ge", "ge_to_gt", "inc_to_dec", "dec_to_inc", "const_bit_flip", "complement_signal",
             "rhs_to_zero"]
SWAPS = {"and_to_or": ("&&", "||"), "or_to_and": ("||", "&&"), "eq_to_ne": ("==", "!="),
         "ne_to_eq": ("!=", "=="), "lt_to_le": ("<", "<="), "le_to_lt": ("<=", "<"),
         "gt_to_ge": (">", ">="), "ge_to_gt": (">=", ">"), "inc_to_dec": ("+", "-"), "dec_to_inc": ("-", "+")}

# last or first word of a target name that marks control logic
CONTROL_LAST = set("""state valid vld ready rdy grant gnt en ena enable count cnt credit credits busy full
    empty ack ptr push pop stall pend pending done fire sel we ce req idle wait settled again avail blocked
    block wake live active alloc free go start stop hit match granted ok allowed phase""".split())
CONTROL_FIRST = {"pick", "do", "is", "can", "need", "take", "start", "state"}
DECLARATIONS = set("""module input output inout parameter localparam reg integer genvar for function task
    initial always assert assume cover bind""".split())
KEYWORDS = DECLARATIONS | {"if", "else", "case", "begin", "end", "assign", "wire", "default"}

TOKEN = re.compile(r"\d*'[sS]?[bBoOdDhH][0-9a-fA-F_]+|\d[\d_]*|[A-Za-z_][\w$]*|`\w+|\$\w+"
                   r"|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|\S")
CONDITION = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*(?:begin)?\s*)$")
ASSIGNMENT = re.compile(r"^(\s*(?:[\w`']+\s*:\s*)?(?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?)?"
                        r"([A-Za-z_][\w\[\]:+\-*`' ]*?)\s*<?=(?!=)\s*)(.*?)(\s*;\s*)$")


def top_level(tokens):
    """Tokens of an expression outside brackets, braces and parentheses."""
    depth, result = 0, []
    for match in tokens:
        text = match.group(0)
        depth -= text in "]})"
        if depth == 0:
            result.append(match)
        depth += text in "[{("
    return result


def control(target):
    words = [w for w in re.split(r"[^a-z0-9]+", re.sub(r"\[.*", "", target).lower()) if w]
    while len(words) > 1 and words[-1] in ("reg", "next", "q", "d", "n", "r"):
        words.pop()
    return bool(words) and (words[-1] in CONTROL_LAST or words[0] in CONTROL_FIRST)


def candidates(path):
    """(line, text, kind, head, expression, class) of every one-line condition or assignment."""
    result, in_comment = [], False
    for number, text in enumerate(run.read_lines(path), 1):
        opened = in_comment
        in_comment = text.rfind("/*") > text.rfind("*/") or (in_comment and "*/" not in text)
        code = text.split("//")[0].rstrip()
        words = re.findall(r"[A-Za-z_]\w*", code)
        if opened or "/*" in code or not words or words[0] in DECLARATIONS or \
                code.count("(") != code.count(")") or code.count("[") != code.count("]"):
            continue
        if match := CONDITION.match(code):
            result.append((number, text, "cond", match.group(1), match.group(2), "control"))
        elif (match := ASSIGNMENT.match(code)) and not words[0] in ("if", "for"):
            head, target, value, tail = match.groups()
            result.append((number, text, "assign", head, value, "control" if control(target) else "data"))
    return result


def mutate(kind, expression, operator):
    """The expression with one operator applied, or None where it does not apply."""
    tokens = list(TOKEN.finditer(expression))
    outer = top_level(tokens)

    def replace(match, text):
        return expression[:match.start()] + text + expression[match.end():]

    if operator == "invert_condition":
        return "!(%s)" % expression if kind == "cond" else None
    if operator == "rhs_to_zero":
        zero = re.match(r"^(\{\s*\w+\s*\{\s*)?\d*'[bdh]0+(\s*\}\s*\})?$|^0$", expression)
        return "0" if kind == "assign" and not zero else None
    if operator in SWAPS:
        old, new = SWAPS[operator]
        for index, match in enumerate(outer):
            if match.group(0) != old:
                continue
            if old not in "+-":
                return replace(match, new)
            before, after = outer[index - 1].group(0) if index else "", outer[index + 1:index + 2]
            if after and re.match(r"^(1|\d*'[sS]?[bBdDhH]0*1)$", after[0].group(0)) and \
                    re.match(r"^[a-z_]\w*$", before) and before not in KEYWORDS:
                return replace(match, new)
        return None
    if operator == "const_bit_flip":
        for match in tokens:
            if parts := re.match(r"^(\d*'[sS]?)([bBoOdDhH])([0-9a-fA-F_]+)$", match.group(0)):
                digits = parts.group(3).replace("_", "")
                radix = {"b": 2, "o": 8, "d": 10, "h": 16}[parts.group(2).lower()]
                value = format(int(digits, radix) ^ 1, {2: "b", 8: "o", 10: "d", 16: "x"}[radix])
                value = value.zfill(len(digits)) if radix != 10 else value
                return replace(match, parts.group(1) + parts.group(2) + value)
        return None
    for index, match in enumerate(outer):
        name = match.group(0)
        following = outer[index + 1].group(0) if index + 1 < len(outer) else ""
        if re.match(r"^[A-Za-z_]\w*$", name) and not name.isupper() and name not in KEYWORDS and \
                following != "(":
            return replace(match, "~" + name)
    return None


def builds(path, number, text, folder):
    """The file with one line replaced still elaborates on its own."""
    lines = run.read_lines(path)
    copy = os.path.join(folder, os.path.basename(path))
    with open(copy, "w") as handle:
        handle.write("\n".join(lines[:number - 1] + [text] + lines[number:]))
    command = ["slang", "-q", "-I", os.path.join(run.REPO, "rtl", "include"), "--ignore-unknown-modules",
               "--top", os.path.splitext(os.path.basename(path))[0], copy]
    return subprocess.run(command, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL).returncode == 0


def live_lines(folder):
    """File and line of every statement that either build elaborates, so that no row lands in a
    generate branch that neither build takes."""
    live = set()
    for build in ("large", "small"):
        out = os.path.join(folder, build + ".json")
        models = sorted(glob.glob(os.path.join(run.REPO, "rtl/lib/models/*.v")))
        command = ["slang", "-q", "--top", "gha_top", "-I", "rtl/include", "-f", "rtl/gha_%s_synth.f" % build]
        command += models + ["--ast-json", out, "--ast-json-source-info"]
        subprocess.run(command, cwd=run.REPO, check=True)
        with open(out) as handle:
            live |= set(re.findall(r'"source_file(?:_start)?":\s*"([^"]+)",\s*'
                                   r'(?:"source_file_end":\s*"[^"]+",\s*)?"source_line(?:_start)?":\s*(\d+)',
                                   handle.read()))
        os.remove(out)
    return {(path, int(line)) for path, line in live}


def unit_files():
    """Files of the units, the top excepted, and the unit of each."""
    with open(os.path.join(run.REPO, "rtl", "core", "gha_top.v")) as handle:
        units = set(re.findall(r"^\s*(gha_\w+)\s*#?\s*\(", handle.read(), re.M))
    files = {}
    for path in sorted(glob.glob(os.path.join(run.REPO, "rtl", "core", "*.v")) +
                       glob.glob(os.path.join(run.REPO, "rtl", "lib", "*.v"))):
        name = os.path.splitext(os.path.basename(path))[0]
        owners = [u for u in units if name == u or name.startswith(u + "_")]
        if "/lib/" in path or owners:
            files[os.path.relpath(path, run.REPO)] = max(owners, key=len) if owners else name
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--units", default="", help="draw two more rows in each of these units")
    parser.add_argument("--files", default="",
                        help="draw two more rows in each of these unit files, or in FILE:FIRST-LAST of one")
    parser.add_argument("--seed", type=int, help="seed of this draw (default: the next unused one)")
    args = parser.parse_args()
    if args.units and args.files:
        parser.error("--units and --files are separate draws")
    table = "\n".join(run.read_lines(run.TABLE))
    draws = re.findall(r"^# draw (\d+) seed (\d+) (files|units|named files): (.*)$", table, re.M)
    files = unit_files()
    seen = {f for _, _, kind, names in draws if kind == "files" for f in names.split()}
    wanted = list(dict.fromkeys(args.units.split() or args.files.split()))
    spans = {}
    for entry in args.files.split():
        match = re.match(r"^([^:]+)(?::(\d+)-(\d+))?$", entry)
        if not match or (match.group(2) and int(match.group(2)) > int(match.group(3))):
            print("draw: not a file or a file with a line range: %s" % entry)
            return 1
        spans[entry] = (match.group(1), int(match.group(2) or 1), int(match.group(3) or 1 << 30))
    strangers = [path for path, _, _ in spans.values() if path not in files]
    if strangers:
        print("draw: not a unit file: %s" % " ".join(strangers))
        return 1
    if args.files:
        pool_files = [f for f in files if f in {path for path, _, _ in spans.values()}]
        quota = {entry: {"control": 1, "data": 1} for entry in wanted}
        draw_kind = "named files"
    elif wanted:
        pool_files = [f for f in files if files[f] in wanted]
        quota = {unit: {"control": 1, "data": 1} for unit in wanted}
        draw_kind = "units"
    else:
        pool_files = [f for f in files if f not in seen]
        if not pool_files:
            print("draw: no unit file outside earlier draws, nothing added")
            return 0
        # a later draw takes the new files' share of the first draw's 30 rows
        old = sum(len(candidates(f)) for f in seen if f in files)
        share = max(2, round(30 * sum(len(candidates(f)) for f in pool_files) / old)) if draws else 30
        quota = {None: {"control": (share + 1) // 2, "data": share // 2}}
        draw_kind = "files"

    number = len(draws) + 1
    seed = args.seed if args.seed is not None else 1 + max([int(s) for _, s, _, _ in draws] or [0])

    # Files of instances and declarations alone are recorded as drawn, so that the next draw
    # does not take them up again.
    if not wanted and not any(candidates(f) for f in pool_files):
        with open(os.path.join(run.REPO, run.TABLE), "a") as handle:
            handle.write("# draw %d seed %d files: %s\n# draw %d: no rows, no condition or assignment "
                         "in these files\n" % (number, seed, " ".join(pool_files), number))
        print("draw %d: no condition or assignment in %s, no rows added" % (number, " ".join(pool_files)))
        return 0
    folder = os.path.join(os.path.abspath(args.build_dir), "mutants", "draw%d" % number)
    os.makedirs(folder, exist_ok=True)
    rows = run.read_table()
    live = live_lines(folder)
    pool = {"%s:%d" % (f, c[0]): (f,) + c for f in pool_files for c in candidates(f)
            if (f, c[1]) not in {(r["file"], r["old"]) for r in rows} and (f, c[0]) in live}
    # each line of a draw by files counts against the first entry whose file and range hold it
    owner = {key: next((e for e, (path, first, last) in spans.items()
                        if path == entry[0] and first <= entry[1] <= last), None) for key, entry in pool.items()}
    pool = {key: entry for key, entry in pool.items() if owner[key] or not args.files}
    with open(os.path.join(folder, "random_source"), "wb") as handle:
        for counter in range(1 << 15):
            handle.write(hashlib.sha256(("gha-mutants:%d:%d" % (seed, counter)).encode()).digest())
    order = subprocess.run(["shuf", "--random-source=" + os.path.join(folder, "random_source")], check=True,
                           input="\n".join(sorted(pool)) + "\n", text=True,
                           capture_output=True).stdout.split()

    used = {op: sum(r["operator"] == op for r in rows) for op in OPERATORS}
    picked = {}
    # a unit without lines of one class left takes lines of the other in a second pass
    for spare in (False, True):
        for key in order:
            path, line, text, kind, head, expression, klass = pool[key]
            left = quota[owner[key] if args.files else files[path] if wanted else None]
            if key in picked or not (left[klass] > 0 or (spare and sum(left.values()) > 0)):
                continue
            for op in sorted(OPERATORS, key=lambda op: (used[op], OPERATORS.index(op))):
                new = mutate(kind, expression, op)
                new = new is not None and text[:len(head)] + new + text[len(head) + len(expression):]
                if new and builds(path, line, new, folder):
                    picked[key] = [path, str(line), text, new, op, klass, files[path],
                                   FILE_TESTS.get(path, UNIT_TESTS.get(files[path], "top:smoke"))]
                    used[op] += 1
                    left[klass if left[klass] > 0 else min(left, key=lambda c: -left[c])] -= 1
                    break
    if any(sum(left.values()) for left in quota.values()):
        print("draw: not enough lines for %s" % [u for u, left in quota.items() if sum(left.values())])
        return 1

    next_id = 1 + max(int(r["id"][1:]) for r in rows)
    classes = [row[5] for row in picked.values()]
    lines = ["# draw %d seed %d %s: %s" % (number, seed, draw_kind, " ".join(wanted or pool_files)),
             "# draw %d: %d control and %d data lines from %d candidates" % (
                 number, classes.count("control"), classes.count("data"), len(pool))]
    lines += ["\t".join(["M%02d" % (next_id + i)] + row) for i, row in enumerate(picked.values())]
    with open(os.path.join(run.REPO, run.TABLE), "a") as handle:
        handle.write("\n".join(lines) + "\n")
    print("draw %d: %d rows added" % (number, len(picked)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
