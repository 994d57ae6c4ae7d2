#!/usr/bin/env python3
"""Draw RTL lines for mutants and add them to the mutant table.

Half of the lines come from control logic (assignments inside always_ff and
always_comb, and if and case conditions) and half from the rest. shuf draws
them with a random source made from a fixed seed, and each line gets its fault
from a fixed list of operators. Rows already in the table stay as they are.
A later draw can be limited to some units, and to the lines that changed since
a given commit.
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]
HEADER = """\
# Deliberate test bugs: each row is one RTL fault that is applied to a copy of
# rtl/ under build/mutants/ and run against its test. No row is ever applied to
# the product. Rows were drawn by draw.py, the test column is filled by hand, and
# status is open, `waived REASON` (at most two rows) or `known REASON` (a survivor listed in
# the known-issues list, reported apart). Rows of units named ol_lbist_* belong to the logic
# BIST and rows of ol_lockstep and ol_ls_* to the lockstep block, and each block's rows run
# against its own tests (make mutants selects them by unit name).
"""

# Declarations, assertions, reset tests, enum and constant items, lint sinks
# and generate conditions on parameters hold no logic worth a mutant.
SKIP = re.compile(r"^\s*(`|\.|(module|endmodule|import|package|endpackage|typedef|parameter|"
                  r"localparam|input|output|inout|logic|wire|reg|genvar|function|endfunction|"
                  r"task|endtask)\b)|\b(assert|assume|cover|property|OL_ASSERT\w*|OL_COVER)\b|"
                  r"\$(display|write|info|warning|error|fatal)\b|^\s*(end\s+)?(else\s+)?if\s*\(!\w*rst\w*\)|"
                  r"^\s*[A-Z][A-Z0-9_]*\s*=[^=]*,?\s*$|\bunused\w*\s*=")
GENERATE = re.compile(r"^\s*(end\s+)?(else\s+)?(if|for)\b.*\bbegin\s*:")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(unique\s+|priority\s+)?(if|case)\s*\(|^\s*[\w'., ]+:(?!:)")
ASSIGNMENT = re.compile(r"^\s*[\w.\[\]:+\-' ]+?\s*(<=|=)(?!=)\s*(.+?);\s*$")
ENUM = re.compile(r"enum\b[^{]*\{([^}]*)\}", re.S)


def enum_groups(texts):
    groups = []
    for text in texts:
        for body in ENUM.findall(re.sub(r"//.*", "", text)):
            names = [item.split("=")[0].strip() for item in body.split(",")]
            if len(names) > 1:
                groups.append(names)
    return groups


def invert(code, groups):
    match = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", code)
    if match:
        return code[:match.start(1)] + f"!({match.group(1)})" + code[match.end(1):]
    return None


def swap_equal(code, groups):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if match:
        return code[:match.start()] + ("!=" if match.group(1) == "==" else "==") + code[match.end():]
    return None


def off_by_one(code, groups):
    for match in re.finditer(r"(?<![\w\[:'$])(\d+)'([dhb])([0-9a-fA-F_]+)|(?<![\w\[:'$.])(\d+)(?![\w.':\]])",
                             code):
        if match.group(4) is not None:
            value = int(match.group(4))
            return code[:match.start()] + str(value + 1 if value == 0 else value - 1) + code[match.end():]
        width, base = int(match.group(1)), {"d": 10, "h": 16, "b": 2}[match.group(2)]
        value = int(match.group(3).replace("_", ""), base)
        value = value + 1 if value + 1 < 2 ** width else value - 1
        digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
        return code[:match.start()] + f"{width}'{match.group(2)}{digits}" + code[match.end():]
    return None


def swap_and_or(code, groups):
    match = re.search(r"(&&|\|\||(?<=[\w)\]] )[&|](?= [\w(!~]))", code)
    if match:
        swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(1)]
        return code[:match.start()] + swap + code[match.end():]
    return None


def drop_term(code, groups):
    match = re.search(r"\s+(&&|\|\||&|\||\^|\+)\s+[!~]?[\w.]+(\[[^\]]*\])?(?=\s*[;)])", code)
    if match:
        return code[:match.start()] + code[match.end():]
    return None


def stuck_bit(code, groups):
    match = ASSIGNMENT.match(code)
    constant = match and re.fullmatch(r"(\d*'[sdhbo]?[0-9a-fA-F_xz]*|\d+)", match.group(2).strip())
    if match and not constant and "?" not in match.group(2):
        return code[:match.start(2)] + f"({match.group(2)}) | 1'b1" + code[match.end(2):]
    return None


def swap_state(code, groups):
    for group in groups:
        for index, name in enumerate(group):
            match = re.search(rf"\b{re.escape(name)}\b", code)
            if match:
                other = group[(index + 1) % len(group)]
                return code[:match.start()] + other + code[match.end():]
    return None


OPERATORS = [("invert", invert), ("swap-equal", swap_equal), ("off-by-one", off_by_one),
             ("swap-and-or", swap_and_or), ("drop-term", drop_term), ("stuck-bit", stuck_bit),
             ("swap-state", swap_state)]


def candidates(path, groups):
    control, other = [], []
    depth, in_always, in_comment = 0, False, False
    # Open parentheses of an assertion macro, open enum bodies and simulation-only blocks
    # carry over lines, since their continuation lines hold no logic either.
    in_macro, in_enum, sim_depth = 0, False, 0
    with open(path) as handle:
        lines = handle.read().splitlines()
    for number, text in enumerate(lines, 1):
        # lines that hold a block comment are passed over
        if in_comment:
            in_comment = "*/" not in text
            continue
        if "/*" in text:
            in_comment = "*/" not in text.split("/*", 1)[1]
            continue
        code = text.split("//", 1)[0].rstrip()
        comment = text[len(code):]
        if sim_depth:
            sim_depth += len(re.findall(r"`if(n?def)\b", code)) - len(re.findall(r"`endif\b", code))
            continue
        if re.match(r"\s*`ifndef\s+SYNTHESIS\b", code):
            sim_depth = 1
            continue
        if in_macro:
            in_macro += code.count("(") - code.count(")")
            continue
        if re.match(r"\s*`OL_(ASSERT|COVER)", code):
            in_macro = max(code.count("(") - code.count(")"), 0)
            continue
        if in_enum:
            in_enum = "}" not in code
            continue
        if re.search(r"\benum\b", code) and "{" in code and "}" not in code:
            in_enum = True
            continue
        if re.match(r"\s*always(_ff|_comb)?\b", code):
            in_always, depth = True, 0
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        if in_always:
            depth += opens - closes
        usable = code.strip() and "\t" not in text and not SKIP.search(code) and \
            not (not in_always and GENERATE.match(code))
        if usable and any(operator(code, groups) for _, operator in OPERATORS):
            control_line = in_always and (CONDITION.match(code) or ASSIGNMENT.match(code))
            (control if control_line else other).append((number, code, comment))
        if in_always and depth <= 0 and (closes or (opens == 0 and code.rstrip().endswith(";"))):
            in_always = False
    return control, other


def changed_lines(path, since):
    # Line numbers of the current file that are new or changed since the commit
    result = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True,
                            text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start, length = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + length))
    return numbers


def shuffle(items, count, seed):
    # shuf reads its random bits from a file, so the same seed draws the same lines.
    with tempfile.NamedTemporaryFile() as source:
        block = seed.encode()
        for _ in range(1 << 14):
            block = hashlib.sha256(block).digest()
            source.write(block)
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True,
                                check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip() or text.startswith("id\t"):
                    continue
                rows.append(dict(zip(COLUMNS, text.rstrip("\n").split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", default="rtl/ol_mbist.f", help="RTL file list")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="olivenite-1")
    parser.add_argument("--exclude", nargs="*", default=[], help="units not to draw from")
    parser.add_argument("--units", nargs="*", help="draw only from these units")
    parser.add_argument("--since", help="draw only lines changed since this commit")
    args = parser.parse_args()

    base = os.path.dirname(args.list)
    with open(args.list) as handle:
        names = [line.split("//")[0].strip() for line in handle]
    files = [os.path.join(base, name) for name in names
             if name.endswith(".sv") and not name.endswith("_pkg.sv")
             and os.path.basename(name)[:-3] not in args.exclude
             and (args.units is None or os.path.basename(name)[:-3] in args.units)]
    texts = []
    for name in names:
        if name.endswith(".sv"):
            with open(os.path.join(base, name)) as handle:
                texts.append(handle.read())
    groups = enum_groups(texts)

    rows = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    pools = {"control": {}, "other": {}}
    for path in files:
        control, other = candidates(path, groups)
        relative = os.path.relpath(path)
        if args.since:
            fresh = changed_lines(relative, args.since)
            control = [item for item in control if item[0] in fresh]
            other = [item for item in other if item[0] in fresh]
        for kind, found in (("control", control), ("other", other)):
            for number, code, comment in found:
                if (relative, (code + comment).strip()) not in taken:
                    pools[kind][f"{relative}:{number}"] = (code, comment)

    half = args.count // 2
    wanted = {"control": half, "other": args.count - half}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    added = []
    for kind in ("control", "other"):
        if len(pools[kind]) < wanted[kind]:
            print(f"only {len(pools[kind])} {kind} lines for {wanted[kind]} mutants", file=sys.stderr)
        for key in shuffle(sorted(pools[kind]), wanted[kind], f"{args.seed}-{kind}"):
            relative, number = key.rsplit(":", 1)
            code, comment = pools[kind][key]
            # The row number picks one of the operators that fit the line. A stuck
            # bit fits nearly every assignment, so it is taken only where nothing else fits.
            fitting = [(name, operator(code, groups)) for name, operator in OPERATORS]
            fitting = [(name, changed) for name, changed in fitting if changed]
            fitting = [item for item in fitting if item[0] != "stuck-bit"] or fitting
            name, changed = fitting[next_id % len(fitting)]
            unit = os.path.basename(relative)[:-3]
            added.append({"id": str(next_id), "unit": unit, "file": relative, "line": number,
                          "kind": kind, "operator": name, "old": (code + comment).strip(),
                          "new": (changed + comment).strip(), "test": "-", "status": "open"})
            next_id += 1

    with open(args.table, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows + added:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"added {len(added)} rows to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
