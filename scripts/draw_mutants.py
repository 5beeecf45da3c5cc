#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draws RTL lines and their faults for mutation runs
# =============================================================================
"""Draw one-line RTL faults into dv/mutants/mutants.tsv.

The first draw takes --count lines. Every later draw needs --add N and only
appends rows. Lines come from shuf with a random source built from the seed,
half from control logic and half from the datapath. --files limits a draw to
the files of one unit, and --reanchor only moves each row to the line where
its old text stands after an edit.
"""

import argparse
import difflib
import hashlib
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "unit", "test", "waiver"]
HEADER = """\
# =============================================================================
# mutants.tsv : deliberate one-line RTL faults for mutation testing
# =============================================================================
# Every row is a test bug planted on purpose, never a design change. Rows are
# drawn by scripts/draw_mutants.py and applied to a copy of the tree by
# scripts/run_mutants.py. The test column names the run that must catch the
# fault, and a waiver holds the reason a survivor is accepted.
"""

CONTROL_WORDS = {
    "state", "valid", "count", "cnt", "en", "enable", "ready", "busy", "done", "flag", "ptr",
    "addr", "sel", "mode", "rst", "commit", "epoch", "strobe", "inject", "irq", "ack", "req",
    "full", "empty", "level", "tag", "lead", "iter", "armed", "freeze", "err",
    "overflow", "drop", "clear", "start", "stop", "last", "first", "hold", "skip", "timer",
    "window", "head", "tail", "fill", "age", "pending", "load", "issue", "kill", "run",
    "active", "wait", "flip", "keep", "mapped", "access",
}
RESET_IF = re.compile(r"\bif\s*\(\s*(?:!|~)\s*rst_n\s*\)|\bif\s*\(\s*rst_n\s*==\s*1'b0\s*\)")


# -----------------------------------------------------------------------------
# Line parsing
# -----------------------------------------------------------------------------
def code_of(line):
    return line.split("//", 1)[0].rstrip()


def match_close(text, start, pairs="([{", closers=")]}"):
    """Index of the bracket closing the one at start, or -1."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] in pairs:
            depth += 1
        elif text[index] in closers:
            depth -= 1
            if depth == 0:
                return index
    return -1


def depth_map(text):
    depth, depths = 0, []
    for char in text:
        if char in "([{":
            depth += 1
        depths.append(depth)
        if char in ")]}":
            depth -= 1
    return depths


def condition_span(code):
    found = re.search(r"\bif\s*\(", code)
    if not found:
        return None
    start = found.end() - 1
    end = match_close(code, start)
    return (start + 1, end) if end > 0 else None


def assignment_span(code):
    """Span of the right side of the assignment on the line, or None."""
    if ";" not in code or re.match(r"\s*(for|while|repeat|wait)\b", code):
        return None
    depths = depth_map(code)
    for index, char in enumerate(code):
        if depths[index] != 0:
            continue
        if code.startswith("<=", index):
            start = index + 2
            break
        if char == "=" and code[index - 1] not in "=!<>" and code[index + 1:index + 2] != "=":
            start = index + 1
            break
    else:
        return None
    end = code.rfind(";")
    return (start, end) if end > start else None


def region_of(code):
    """Expression that a fault may touch: an if condition, or else an assigned value."""
    return condition_span(code) or assignment_span(code)


# -----------------------------------------------------------------------------
# Fault operators
# -----------------------------------------------------------------------------
def outside_brackets(text, index):
    """True outside part selects and outside a replication count."""
    if text[:index].count("[") != text[:index].count("]"):
        return False
    depth = 0
    for start in range(index - 1, -1, -1):
        if text[start] == ")":
            depth += 1
        elif text[start] == "(":
            if depth == 0:
                end = match_close(text, start)
                return end < 0 or not text[end + 1:].lstrip().startswith("{")
            depth -= 1
    return True


def replace_first(code, span, pattern, replace):
    region = code[span[0]:span[1]]
    for found in re.finditer(pattern, region):
        if outside_brackets(region, found.start()):
            new = region[:found.start()] + replace(found) + region[found.end():]
            return code[:span[0]] + new + code[span[1]:]
    return None


def op_invert_condition(code, context):
    span = condition_span(code)
    # Inverting the reset alone only shows that reset matters
    if not span or RESET_IF.search(code):
        return None
    return code[:span[0]] + "!(" + code[span[0]:span[1]].strip() + ")" + code[span[1]:]


def op_eq_ne(code, context):
    span = region_of(code)
    if not span:
        return None
    return replace_first(code, span, r"(?<![=!<>])(==|!=)(?!=)",
                         lambda m: "!=" if m.group(1) == "==" else "==")


def op_relation_boundary(code, context):
    span = condition_span(code) or assignment_span(code)
    if not span:
        return None
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return replace_first(code, span, r"(?<=\s)(<=|>=|<|>)(?=\s)", lambda m: swap[m.group(1)])


def op_add_sub(code, context):
    span = region_of(code)
    if not span:
        return None
    return replace_first(code, span, r"(?<=\w|\)|\]) ([+-]) (?=[\w(${'])",
                         lambda m: " - " if m.group(1) == "+" else " + ")


def op_and_or(code, context):
    span = region_of(code)
    if not span:
        return None
    result = replace_first(code, span, r"(&&|\|\|)", lambda m: "||" if m.group(1) == "&&" else "&&")
    if result:
        return result
    return replace_first(code, span, r"(?<=\s)([&|])(?=\s)", lambda m: "|" if m.group(1) == "&" else "&")


def bump_constant(found):
    width, base, digits = found.group(1), found.group(2), found.group(3)
    if base is None:
        return str(int(digits) + 1)
    radix = {"d": 10, "h": 16, "b": 2, "o": 8}[base[-1].lower()]
    value = int(digits.replace("_", ""), radix)
    limit = (1 << int(width)) - 1 if width else None
    value = value - 1 if limit is not None and value >= limit else value + 1
    text = {10: str(value), 16: format(value, "X"), 2: format(value, "b"), 8: format(value, "o")}[radix]
    return f"{width or ''}{base}{text}"


def op_constant_off_by_one(code, context):
    span = region_of(code)
    if not span:
        return None
    pattern = r"(?<![\w'$])(\d+)?('[sS]?[dDhHbBoO])([0-9a-fA-F_]+)|(?<![\w'$.])()()(\d+)(?![\w'.])"

    def replace(found):
        if found.group(2):
            return bump_constant(found)
        return str(int(found.group(6)) + 1)

    region = code[span[0]:span[1]]
    for found in re.finditer(pattern, region):
        if not outside_brackets(region, found.start()) or region[found.end():].lstrip().startswith("{"):
            continue
        if found.group(2) and found.group(2)[-1].lower() == "b" and re.search(r"[^01_]", found.group(3)):
            continue
        if found.group(2) and found.group(2)[-1].lower() == "d" and re.search(r"[^0-9_]", found.group(3)):
            continue
        new = region[:found.start()] + replace(found) + region[found.end():]
        return code[:span[0]] + new + code[span[1]:]
    return None


def op_swap_operands(code, context):
    span = assignment_span(code)
    if not span:
        return None
    region = code[span[0]:span[1]]
    depths = depth_map(region)
    marks = [i for i, c in enumerate(region) if c == "?" and depths[i] == 0]
    if len(marks) != 1:
        return None
    colons = [i for i, c in enumerate(region) if c == ":" and depths[i] == 0 and i > marks[0]]
    if len(colons) != 1:
        return None
    first = region[marks[0] + 1:colons[0]].strip()
    second = region[colons[0] + 1:].strip()
    if not first or not second or first == second:
        return None
    new = f"{region[:marks[0] + 1]} {second} : {first}"
    return code[:span[0]] + new + code[span[1]:]


def op_drop_reset_term(code, context):
    span = condition_span(code)
    if span:
        condition = code[span[0]:span[1]]
        for pattern in (r"\s*(?:!|~)\s*rst_n\s*(?:\|\||&&)\s*", r"\s*(?:\|\||&&)\s*(?:!|~)?\s*rst_n\b"):
            if re.search(pattern, condition) and re.search(r"\|\||&&", condition):
                new = re.sub(pattern, "", condition, count=1).strip()
                return code[:span[0]] + new + code[span[1]:]
        return None
    if context.get("in_reset") and assignment_span(code) and not re.search(r"\b(if|else|case)\b", code):
        return ""
    return None


def stuck_at(code, value):
    span = assignment_span(code)
    if not span or condition_span(code) or re.search(r"\b(else|case)\b", code):
        return None
    expression = code[span[0]:span[1]].strip()
    # A constant or a named constant gives an equivalent or trivial fault
    if re.fullmatch(r"(\d*'[sS]?[dDhHbBoO])?[0-9a-fA-F_]+|[A-Z][A-Z0-9_]*", expression):
        return None
    forced = f"({expression}) & ~1" if value == 0 else f"({expression}) | 1"
    return code[:span[0]] + " " + forced + code[span[1]:]


OPERATORS = {
    "invert-condition": op_invert_condition,
    "eq-ne": op_eq_ne,
    "relation-boundary": op_relation_boundary,
    "add-sub": op_add_sub,
    "and-or": op_and_or,
    "constant-off-by-one": op_constant_off_by_one,
    "swap-operands": op_swap_operands,
    "drop-reset-term": op_drop_reset_term,
    "stuck-at-0": lambda code, context: stuck_at(code, 0),
    "stuck-at-1": lambda code, context: stuck_at(code, 1),
}


def read_operators(path):
    names = []
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            names.append(line.split()[0])
    unknown = sorted(set(names) - set(OPERATORS))
    if unknown:
        sys.exit(f"ERROR: {path}: no implementation for {', '.join(unknown)}")
    return names


# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------
def candidates(path, operators):
    """Yield (line number, class, text, {operator: new text}) for each mutable line."""
    lines = path.read_text().splitlines()
    in_block = in_function = opened = False
    depth = reset_depth = 0
    in_reset = reset_single = False
    for number, line in enumerate(lines, 1):
        code = code_of(line)
        words = re.findall(r"\b(begin|end|always|function|endfunction|assign)\b", code)
        starts = "always" in words or "function" in words
        if starts:
            in_block, opened, depth = True, False, 0
            in_function = "function" in words
        statement = in_block or "assign" in words
        context = {"in_reset": in_reset}
        if statement and not code.strip().startswith(("always", "function")) or \
                (starts and "always" in words and assignment_span(code)):
            mutable = {}
            for name in operators:
                new = OPERATORS[name](code, context)
                if new is not None and new.strip() != code.strip():
                    mutable[name] = new.strip()
            if mutable:
                yield number, classify(code), code.strip(), mutable

        # Reset branch and block tracking
        if in_block and RESET_IF.search(code):
            in_reset = True
            reset_depth = depth
            reset_single = "begin" not in words
        elif reset_single and ";" in code:
            in_reset = reset_single = False
        if in_block:
            for word in words:
                if word == "begin":
                    depth += 1
                    opened = True
                elif word == "end":
                    depth -= 1
                    if in_reset and not reset_single and depth <= reset_depth:
                        in_reset = False
            if in_function:
                if "endfunction" in words:
                    in_block = in_function = False
            elif (opened and depth <= 0) or (not opened and ";" in code):
                in_block = in_reset = False


def classify(code):
    if condition_span(code):
        return "control"
    span = assignment_span(code)
    left = code[:span[0]] if span else code
    right = code[span[0]:span[1]] if span else ""
    left = re.sub(r"\[[^\]]*\]", "", left).split(":")[-1]
    words = {word.lower() for name in re.findall(r"[A-Za-z_]\w*", left) for word in name.split("_")}
    if words & CONTROL_WORDS or re.search(r"==|!=|\s(<|>|<=|>=)\s", right):
        return "control"
    return "datapath"


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table(path):
    rows = []
    if path.is_file():
        for line in path.read_text().splitlines():
            if not line.strip() or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.split("\t")
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w") as table:
        table.write(HEADER)
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(str(row[c]).replace("\t", " ") for c in COLUMNS) + "\n")


def random_source(seed, path):
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "wb") as source:
        for block in range(32768):
            source.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffle_pick(keys, count, source, work):
    if count <= 0 or not keys:
        return []
    listing = work / "lines.txt"
    listing.write_text("\n".join(keys) + "\n")
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
                            check=True, capture_output=True, text=True)
    return result.stdout.split()


def mapped_line(root, row):
    """Line of a row in the working tree, followed through the change since HEAD."""
    result = subprocess.run(["git", "-C", str(root), "show", f"HEAD:{row['file']}"],
                            capture_output=True, text=True)
    if result.returncode != 0:
        return None
    before = result.stdout.splitlines()
    after = (root / row["file"]).read_text().splitlines()
    number = int(row["line"])
    matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
    for tag, low, high, new_low, _ in matcher.get_opcodes():
        if tag == "equal" and low < number <= high:
            return number - low + new_low
    return None


def reanchor(root, table):
    """Move each row's line number to where its old text now stands."""
    rows = read_table(table)
    for row in rows:
        lines = (root / row["file"]).read_text().splitlines()
        places = [number for number, line in enumerate(lines, 1) if code_of(line).strip() == row["old"]]
        if not places:
            print(f"{row['id']}: {row['file']}:{row['line']} line gone")
            continue
        followed = mapped_line(root, row)
        if followed in places:
            found = followed
        else:
            found = min(places, key=lambda number: abs(number - int(row["line"])))
            if len(places) > 1:
                print(f"{row['id']}: text stands {len(places)} times, nearest kept")
        if str(found) != row["line"]:
            print(f"{row['id']}: line {row['line']} -> {found}")
            row["line"] = str(found)
    write_table(table, rows)
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30, help="rows of the first draw")
    parser.add_argument("--add", type=int, default=0, help="rows to append to an existing table")
    parser.add_argument("--seed", default="merak-tiadc-mutants", help="seed of the random source")
    parser.add_argument("--root", default=str(ROOT), help="tree to draw from")
    parser.add_argument("--files", default="mk_*.v",
                        help="glob of rtl/ files to draw from, for the share of one unit")
    parser.add_argument("--reanchor", action="store_true",
                        help="only move rows to where their old text now stands")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    table = root / "dv/mutants/mutants.tsv"
    if args.reanchor:
        return reanchor(root, table)
    work = root / "build/mutants/draw"
    work.mkdir(parents=True, exist_ok=True)
    operators = read_operators(root / "dv/mutants/operators.txt")
    rows = read_table(table)
    if rows and not args.add:
        sys.exit(f"ERROR: {table} already holds {len(rows)} rows; later draws use --add N")
    count = args.add or args.count

    # Candidates not drawn before
    taken = {(row["file"], row["line"]) for row in rows}
    pool = {"control": {}, "datapath": {}}
    for path in sorted((root / "rtl").glob(args.files)):
        relative = str(path.relative_to(root))
        for number, kind, text, mutable in candidates(path, operators):
            if (relative, str(number)) not in taken:
                pool[kind][f"{relative}:{number}"] = (text, mutable)
    print(f"candidates: {len(pool['control'])} control, {len(pool['datapath'])} datapath")

    # Draw, half from each class
    source = work / "random-source.bin"
    random_source(f"{args.seed}:{len(rows)}", source)
    half = count // 2
    picked = {"control": shuffle_pick(sorted(pool["control"]), count - half, source, work),
              "datapath": shuffle_pick(sorted(pool["datapath"]), half, source, work)}
    short = count - sum(len(v) for v in picked.values())
    if short:
        sys.exit(f"ERROR: only {count - short} candidate lines for {count} rows")

    # Fault of each drawn line
    next_id = max([int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()] + [0]) + 1
    new_rows = []
    for kind in ("control", "datapath"):
        for key in picked[kind]:
            relative, number = key.rsplit(":", 1)
            text, mutable = pool[kind][key]
            # Stuck-at faults are kept for lines that offer no other operator
            names = [name for name in operators if name in mutable]
            names = [name for name in names if not name.startswith("stuck-at")] or names
            name = random.Random(f"{args.seed}:{key}").choice(names)
            new_rows.append({"file": relative, "line": number, "class": kind, "operator": name,
                             "old": text, "new": mutable[name], "unit": Path(relative).stem,
                             "test": "", "waiver": ""})
    new_rows.sort(key=lambda row: (row["file"], int(row["line"])))
    for row in new_rows:
        row["id"] = f"M{next_id:02d}"
        next_id += 1

    write_table(table, rows + new_rows)
    print(f"{len(new_rows)} rows added to {table.relative_to(root)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
