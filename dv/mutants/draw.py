#!/usr/bin/env python3
"""Draw RTL lines for the mutant table and pick one fault for each."""

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join("dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "file", "line", "old", "new", "operator", "class", "unit", "test"]

FIRST_DRAW_CONTROL = 15
FIRST_DRAW_DATA = 15

# test target of each unit, where "top:NAME" names a top-level test
UNIT_TESTS = {
    "gha_sf": "test-unit-sf",
    "gha_dbuf": "test-unit-dbuf",
    "gha_regs": "test-unit-regs",
    "gha_evc": "test-unit-regs",
    "gha_snp": "test-unit-snp",
    "gha_trk": "test-unit-trk",
    "gha_bie": "test-unit-bie",
    "gha_dec": "test-unit-dec",
    "gha_ingress": "top:random_contention",
    "gha_egr": "top:random_traffic",
    "gha_axi": "top:axi_errors",
    "gha_fifo": "test-unit-dbuf",
    "gha_ram_1r1w": "test-unit-dbuf",
    "gha_ram_sp": "test-unit-sf",
    "gha_plru": "test-unit-sf",
    "gha_set_index": "test-unit-sf",
    "gha_secded_enc": "test-unit-sf",
    "gha_secded_dec": "test-unit-sf",
    "gha_rr_arbiter": "top:random_traffic",
    "gha_age_matrix": "top:random_contention",
}

# files whose logic only a top-level test reaches, ahead of their unit's test
FILE_TESTS = {
    "rtl/core/gha_bie_walk.v": "top:dom_exit_idle",
    "rtl/core/gha_sf_walk.v": "top:dom_exit_idle",
}

# operators, in the order in which they are preferred on a tie
OPERATORS = [
    "invert_condition",
    "and_to_or",
    "or_to_and",
    "eq_to_ne",
    "ne_to_eq",
    "lt_to_le",
    "le_to_lt",
    "gt_to_ge",
    "ge_to_gt",
    "inc_to_dec",
    "dec_to_inc",
    "const_bit_flip",
    "complement_signal",
    "rhs_to_zero",
]

SKIP_WORDS = {
    "module", "endmodule", "input", "output", "inout", "parameter", "localparam",
    "reg", "integer", "genvar", "generate", "endgenerate", "always", "initial",
    "function", "endfunction", "task", "endtask", "for", "begin", "end", "endcase",
    "assert", "assume", "cover", "bind", "wait", "repeat", "while", "forever",
}
KEYWORDS = SKIP_WORDS | {
    "if", "else", "case", "casez", "casex", "default", "assign", "wire", "posedge", "negedge",
    "or", "and", "not",
}

# last word of a target name that marks control logic
CONTROL_LAST = {
    "state", "valid", "vld", "ready", "rdy", "grant", "gnt", "en", "ena", "enable", "count",
    "cnt", "credit", "credits", "busy", "full", "empty", "ack", "ptr", "push", "pop",
    "stall", "pend", "pending", "done", "fire", "sel", "we", "ce", "req", "idle", "wait",
    "settled", "again", "avail", "blocked", "block", "wake", "live", "active", "alloc",
    "free", "go", "start", "stop", "hit", "match", "granted", "ok", "allowed", "phase",
}
# first word of a target name that marks control logic
CONTROL_FIRST = {"pick", "do", "is", "can", "need", "take", "start", "state"}
NAME_SUFFIXES = {"reg", "next", "q", "d", "n", "r"}

TOKEN = re.compile(
    r"\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+"
    r"|\d[\d_]*"
    r"|[A-Za-z_][\w$]*"
    r"|\$\w+"
    r"|`\w+"
    r'|"(?:[^"\\]|\\.)*"'
    r"|===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:"
    r"|\S"
)


def tokens(text):
    """Tokens of a code fragment as (start, end, text, bracket depth)."""
    result = []
    depth = 0
    for match in TOKEN.finditer(text):
        tok = match.group(0)
        if tok == "]":
            depth -= 1
        result.append((match.start(), match.end(), tok, depth))
        if tok == "[":
            depth += 1
    return result


def split_comment(line, in_block):
    """Code, comment and whether a block comment is still open after the line."""
    code = []
    index = 0
    in_string = False
    while index < len(line):
        if in_block:
            end = line.find("*/", index)
            if end < 0:
                return "".join(code), "", True
            index = end + 2
            in_block = False
            continue
        char = line[index]
        if in_string:
            code.append(char)
            if char == "\\" and index + 1 < len(line):
                code.append(line[index + 1])
                index += 1
            elif char == '"':
                in_string = False
        elif char == '"':
            in_string = True
            code.append(char)
        elif line.startswith("//", index):
            return "".join(code), line[index:], False
        elif line.startswith("/*", index):
            in_block = True
            index += 2
            continue
        else:
            code.append(char)
        index += 1
    return "".join(code), "", in_block


def paren_delta(text):
    return sum(1 for _, _, tok, _ in tokens(text) if tok == "(") - sum(
        1 for _, _, tok, _ in tokens(text) if tok == ")")


def target_class(target):
    words = [w for w in re.split(r"[^A-Za-z0-9]+", target.lower()) if w]
    while len(words) > 1 and words[-1] in NAME_SUFFIXES:
        words.pop()
    if not words:
        return "data"
    if words[-1] in CONTROL_LAST or words[0] in CONTROL_FIRST:
        return "control"
    return "data"


class Candidate:
    def __init__(self, path, number, text, code, kind, region, klass, ends):
        self.path = path
        self.number = number
        self.text = text
        self.code = code
        self.kind = kind  # cond, label, assign, cont
        self.region = region  # (start, end) of the part of code an operator may change
        self.klass = klass
        self.ends = ends  # the statement ends on this line


def logic_lines(path):
    """Candidate lines of one RTL file, in line order."""
    with open(os.path.join(REPO, path)) as handle:
        lines = handle.read().split("\n")
    result = []
    in_block = False
    pending = None  # (kind, class) of a statement that continues on the next line
    depth = 0
    case_depth = 0
    for number, line in enumerate(lines, start=1):
        code, _, in_block = split_comment(line, in_block)
        stripped = code.strip()
        if not stripped:
            continue
        lead = len(code) - len(code.lstrip())

        if pending is not None:
            kind, klass = pending
            depth += paren_delta(code)
            ends = depth <= 0 and (kind == "cond" or stripped.endswith(";"))
            if kind != "skip":
                result.append(Candidate(path, number, line, code, "cont", (lead, len(code.rstrip())),
                                        klass, ends))
            if ends or (kind == "cond" and depth <= 0):
                pending = None
                depth = 0
            continue

        words = re.findall(r"[A-Za-z_]\w*", stripped)
        first = words[0] if words else ""
        if re.match(r"^(case|casez|casex)\b", stripped):
            case_depth += 1
        if stripped.startswith("endcase"):
            case_depth = max(0, case_depth - 1)
            continue

        # strip leading 'end' and 'else' so that 'end else if (...)' is a condition
        body = re.sub(r"^(end\s+)?(else\s+)?", "", stripped)
        body_at = code.find(body) if body else len(code)

        if stripped.startswith("`") or stripped.startswith(".") or stripped.startswith(")"):
            if paren_delta(code) > 0:
                pending, depth = ("skip", None), paren_delta(code)
            continue
        if re.match(r"^(if|case|casez|casex)\s*\(", body):
            open_at = code.find("(", body_at)
            delta = paren_delta(code[open_at:])
            close_at = None
            level = 0
            for start, _, tok, _ in tokens(code[open_at:]):
                if tok == "(":
                    level += 1
                elif tok == ")":
                    level -= 1
                    if level == 0:
                        close_at = open_at + start
                        break
            if close_at is None:
                region = (open_at + 1, len(code.rstrip()))
                result.append(Candidate(path, number, line, code, "cont", region, "control", False))
                pending, depth = ("cond", "control"), delta
            else:
                kind = "cond" if body.startswith("if") else "case"
                result.append(Candidate(path, number, line, code, kind, (open_at + 1, close_at),
                                        "control", True))
            continue
        if first in ("wire",) and "=" in stripped:
            eq = code.find("=")
            target = re.findall(r"[A-Za-z_]\w*", code[:eq])[-1]
            ends = stripped.endswith(";")
            result.append(Candidate(path, number, line, code, "assign", (eq + 1, len(code.rstrip())),
                                    target_class(target), ends))
            if not ends:
                pending, depth = ("assign", target_class(target)), paren_delta(code)
            continue
        if first in SKIP_WORDS or first == "wire" or body in ("", "begin", "else") or \
                re.match(r"^(else\s*)?begin\b", body) or stripped.startswith("end"):
            if paren_delta(code) > 0:
                pending, depth = ("skip", None), paren_delta(code)
            continue
        if re.match(r"^[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()", stripped) and \
                first not in KEYWORDS:
            pending, depth = ("skip", None), paren_delta(code)
            if depth <= 0 and stripped.endswith(";"):
                pending = None
            continue
        if first == "assign":
            eq = code.find("=")
            target = code[code.find("assign") + 6:eq]
            klass = target_class(target)
            ends = stripped.endswith(";")
            result.append(Candidate(path, number, line, code, "assign", (eq + 1, len(code.rstrip())),
                                    klass, ends))
            if not ends:
                pending, depth = ("assign", klass), paren_delta(code)
            continue

        # case item
        if case_depth > 0:
            colon = None
            for start, _, tok, level in tokens(code):
                if tok in ("=", "<=", "?"):
                    break
                if tok == ":" and level == 0:
                    colon = start
                    break
            if colon is not None:
                rest = code[colon + 1:].strip()
                if rest in ("", "begin", ";") or rest.startswith("begin"):
                    if first != "default":
                        result.append(Candidate(path, number, line, code, "label", (lead, colon),
                                                "control", True))
                    continue
                code_rest = code[colon + 1:]
                match = re.match(r"^\s*([^=<]*?)\s*(<=|=)(?!=)", code_rest)
                if match:
                    eq = colon + 1 + match.end()
                    klass = target_class(re.sub(r"\[.*", "", match.group(1)))
                    ends = stripped.endswith(";")
                    result.append(Candidate(path, number, line, code, "assign",
                                            (eq, len(code.rstrip())), klass, ends))
                    if not ends:
                        pending, depth = ("assign", klass), paren_delta(code)
                continue

        # procedural assignment
        match = re.match(r"^(\s*)([A-Za-z_][\w\[\]:+\-*.' {},`]*?)\s*(<=|=)(?!=)", code)
        if match:
            target = match.group(2)
            klass = target_class(re.sub(r"\[.*", "", target))
            ends = stripped.endswith(";")
            result.append(Candidate(path, number, line, code, "assign", (match.end(), len(code.rstrip())),
                                    klass, ends))
            if not ends:
                pending, depth = ("assign", klass), paren_delta(code)
            continue
        if paren_delta(code) > 0:
            pending, depth = ("skip", None), paren_delta(code)
    return result


def flip_constant(tok):
    match = re.match(r"^(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)$", tok)
    if not match:
        return None
    size, signed, base, digits = match.groups()
    clean = digits.replace("_", "")
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
    value = int(clean, radix) ^ 1
    if radix == 2:
        text = format(value, "b").rjust(len(clean), "0")
    elif radix == 8:
        text = format(value, "o").rjust(len(clean), "0")
    elif radix == 16:
        text = format(value, "x").rjust(len(clean), "0")
        if clean.isupper():
            text = text.upper()
    else:
        text = str(value)
    return "%s'%s%s%s" % (size, signed, base, text)


def operand_before(region, at):
    """Name of the operand that ends just before offset at, past any bit select."""
    before = [t for t in tokens(region[:at])]
    level = 0
    while before:
        tok = before.pop()[2]
        if tok == "]":
            level += 1
        elif tok == "[":
            level -= 1
        elif level == 0:
            return tok
    return ""


def is_signal(tok):
    # an increment of a parameter is a constant expression, not logic
    return bool(re.match(r"^[A-Za-z_]\w*$", tok)) and not tok.isupper() and tok not in KEYWORDS


def apply_operator(candidate, operator):
    """New line text for one operator, or None where it does not apply."""
    code = candidate.code
    start, end = candidate.region
    region = code[start:end]
    toks = [t for t in tokens(region) if t[3] == 0]
    tail = candidate.text[len(code):]

    def replace(at, stop, text):
        return code[:start + at] + text + code[start + stop:] + tail

    if operator == "invert_condition":
        if candidate.kind != "cond":
            return None
        return replace(0, len(region), "!(" + region + ")")
    if candidate.kind == "label" and operator != "const_bit_flip":
        return None
    simple = {
        "and_to_or": ("&&", "||"),
        "or_to_and": ("||", "&&"),
        "eq_to_ne": ("==", "!="),
        "ne_to_eq": ("!=", "=="),
        "lt_to_le": ("<", "<="),
        "le_to_lt": ("<=", "<"),
        "gt_to_ge": (">", ">="),
        "ge_to_gt": (">=", ">"),
    }
    if operator in simple:
        old, new = simple[operator]
        for index, (at, stop, tok, _) in enumerate(toks):
            if tok == old:
                return replace(at, stop, new)
        return None
    if operator in ("inc_to_dec", "dec_to_inc"):
        old, new = ("+", "-") if operator == "inc_to_dec" else ("-", "+")
        for index, (at, stop, tok, _) in enumerate(toks[:-1]):
            following = toks[index + 1][2]
            if tok == old and re.match(r"^(1|\d*'[sS]?[bBdDhH]0*1)$", following) and \
                    is_signal(operand_before(region, at)):
                return replace(at, stop, new)
        return None
    if operator == "const_bit_flip":
        for at, stop, tok, _ in tokens(region):
            if "'" in tok and not tok.startswith('"'):
                flipped = flip_constant(tok)
                if flipped and flipped != tok:
                    return replace(at, stop, flipped)
        return None
    if operator == "complement_signal":
        for index, (at, stop, tok, _) in enumerate(toks):
            if not re.match(r"^[A-Za-z_]\w*$", tok) or tok in KEYWORDS or tok.isupper():
                continue
            if index + 1 < len(toks) and toks[index + 1][2] == "(":
                continue
            if index > 0 and toks[index - 1][2] in (".", "`"):
                continue
            return replace(at, at, "~")
        return None
    if operator == "rhs_to_zero":
        if candidate.kind != "assign" or not candidate.ends:
            return None
        body = region.rstrip()
        if not body.endswith(";"):
            return None
        value = body[:-1].strip()
        if value in ("0", "") or re.match(r"^(\{\s*\w+\s*\{\s*)?\d*'[bdh]0+(\s*\}\s*\})?$", value):
            return None
        lead = len(region) - len(region.lstrip())
        return replace(lead, len(body), "0;")
    return None


def builds(path, new_text, number, work_dir):
    """True when the file with one line replaced still elaborates on its own."""
    with open(os.path.join(REPO, path)) as handle:
        lines = handle.read().split("\n")
    lines[number - 1] = new_text
    os.makedirs(work_dir, exist_ok=True)
    copy = os.path.join(work_dir, os.path.basename(path))
    with open(copy, "w") as handle:
        handle.write("\n".join(lines))
    module = os.path.splitext(os.path.basename(path))[0]
    command = ["slang", "-q", "-I", os.path.join(REPO, "rtl", "include"), "--ignore-unknown-modules",
               "--top", module, copy]
    return subprocess.run(command, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL).returncode == 0


def unit_of(path):
    name = os.path.splitext(os.path.basename(path))[0]
    if path.startswith("rtl/lib/"):
        return name
    return "_".join(name.split("_")[:2])


def unit_files():
    files = sorted(glob.glob(os.path.join(REPO, "rtl", "core", "*.v")))
    files += sorted(glob.glob(os.path.join(REPO, "rtl", "lib", "*.v")))
    relative = [os.path.relpath(f, REPO) for f in files]
    return [f for f in relative if os.path.basename(f) != "gha_top.v"]


def random_source(seed, path, size=1 << 20):
    with open(path, "wb") as handle:
        counter = 0
        while counter * 32 < size:
            handle.write(hashlib.sha256(("gha-mutants:%d:%d" % (seed, counter)).encode()).digest())
            counter += 1


def read_table(path):
    rows = []
    draws = []
    if not os.path.exists(path):
        return rows, draws
    with open(path) as handle:
        for line in handle.read().split("\n"):
            if not line:
                continue
            if line.startswith("# draw"):
                match = re.match(r"^# draw (\d+) seed (\d+) files: (.*)$", line)
                if match:
                    draws.append((int(match.group(1)), int(match.group(2)), match.group(3).split()))
                continue
            if line.startswith("#") or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows, draws


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.environ.get("BUILD_DIR", "build"))
    parser.add_argument("--seed", type=int, default=None,
                        help="seed of this draw (default: the draw number)")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, write nothing")
    args = parser.parse_args()

    table = os.path.join(REPO, TABLE)
    rows, draws = read_table(table)
    drawn_files = {f for _, _, files in draws for f in files}
    all_files = unit_files()
    new_files = [f for f in all_files if f not in drawn_files]
    if not new_files:
        print("draw: no unit file outside earlier draws, nothing added")
        return 0

    pool = []
    for path in new_files:
        pool.extend(logic_lines(path))
    if not draws:
        want = {"control": FIRST_DRAW_CONTROL, "data": FIRST_DRAW_DATA}
    else:
        # a later draw adds the new files' share of the first draw's size
        old_lines = sum(len(logic_lines(f)) for f in sorted(drawn_files) if f in all_files)
        share = round((FIRST_DRAW_CONTROL + FIRST_DRAW_DATA) * len(pool) / max(1, old_lines))
        share = max(2, share)
        want = {"control": (share + 1) // 2, "data": share // 2}

    number = len(draws) + 1
    seed = args.seed if args.seed is not None else number
    build_dir = os.path.abspath(args.build_dir)
    work_dir = os.path.join(build_dir, "mutants", "draw%d" % number)
    os.makedirs(work_dir, exist_ok=True)
    source = os.path.join(work_dir, "random_source")
    random_source(seed, source)

    by_key = {"%s:%d" % (c.path, c.number): c for c in pool}
    keys = "\n".join(sorted(by_key, key=lambda k: (k.split(":")[0], int(k.split(":")[1])))) + "\n"
    order = subprocess.run(["shuf", "--random-source=" + source], input=keys, text=True,
                           capture_output=True, check=True).stdout.split()

    used = {op: 0 for op in OPERATORS}
    for row in rows:
        if row.get("operator") in used:
            used[row["operator"]] += 1
    picked = []
    count = {"control": 0, "data": 0}
    for key in order:
        candidate = by_key[key]
        if count[candidate.klass] >= want[candidate.klass]:
            continue
        if count == want:
            break
        options = []
        for operator in OPERATORS:
            new_text = apply_operator(candidate, operator)
            if new_text is not None and new_text != candidate.text:
                options.append((used[operator], OPERATORS.index(operator), operator, new_text))
        for _, _, operator, new_text in sorted(options):
            if builds(candidate.path, new_text, candidate.number, work_dir):
                picked.append((candidate, operator, new_text))
                used[operator] += 1
                count[candidate.klass] += 1
                break
    if count != want:
        print("draw: only %d control and %d data lines found" % (count["control"], count["data"]),
              file=sys.stderr)
        return 1

    next_id = 1 + max([int(r["id"].lstrip("M")) for r in rows] or [0])
    new_rows = []
    for index, (candidate, operator, new_text) in enumerate(picked):
        unit = unit_of(candidate.path)
        new_rows.append({
            "id": "M%02d" % (next_id + index),
            "file": candidate.path,
            "line": str(candidate.number),
            "old": candidate.text,
            "new": new_text,
            "operator": operator,
            "class": candidate.klass,
            "unit": unit,
            "test": FILE_TESTS.get(candidate.path, UNIT_TESTS.get(unit, "top:smoke")),
        })

    header = "# draw %d seed %d files: %s" % (number, seed, " ".join(new_files))
    summary = "# draw %d: %d control and %d data lines from %d candidates" % (
        number, count["control"], count["data"], len(pool))
    if args.dry_run:
        print(header)
        print(summary)
        for row in new_rows:
            print("\t".join(escape(row[c]) for c in COLUMNS))
        return 0

    exists = os.path.exists(table)
    with open(table, "a") as handle:
        if not exists:
            handle.write("\t".join(COLUMNS) + "\n")
        handle.write(header + "\n")
        handle.write(summary + "\n")
        for row in new_rows:
            handle.write("\t".join(escape(row[c]) for c in COLUMNS) + "\n")
    print("draw %d: %d rows added to %s" % (number, len(new_rows), TABLE))
    return 0


if __name__ == "__main__":
    sys.exit(main())
