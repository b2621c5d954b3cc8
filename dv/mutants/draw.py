#!/usr/bin/env python3
"""Draw mutant lines from the RTL and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, per unit, half from control logic and half from
data paths. Each line gets the first operator of the fixed list that applies to it. Rows already in the
table are kept; a new draw only adds rows for units that have none.

With --diff BASE a draw takes only the lines that were added or changed since the commit BASE, and it may add
rows to a unit that has some. Its count can then name the control and the data rows apart (2/1). The draw
leaves out lines that a row already holds and generate conditions on parameters, and it adds only as many rows of each kind as the unit lacks on
the changed lines, so the same command run again adds nothing.
"""
import argparse
import hashlib
import os
import re
import subprocess
import sys

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("le-to-lt", r"<=(?=\s*[^=])", "<"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?![&|^])", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
]

CONTROL_WORDS = re.compile(r"\b(if|case)\b|_valid|_ready|_en\b|_en_|state|_done|_start|_last|_free|busy|count")


def rtl_lines(path):
    """Candidate lines: logic statements, no declarations, comments or instance connections."""
    out = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            body = text.split("//")[0].rstrip()
            stripped = body.strip()
            if not stripped or stripped.startswith(("`", "localparam", "parameter", "input", "output",
                                                   "wire", "reg", "integer", "genvar", "module", ".")):
                continue
            if "<=" not in stripped and "assign" not in stripped and "=" not in stripped and "if" not in stripped:
                continue
            # the reset branch, loop headers and conditions on parameters alone are not logic
            if "rst_ni" in stripped or stripped.startswith("for ") or re.match(r"^if \([A-Z0-9_ <>=!&|+-]+\)", stripped):
                continue
            out.append((number, body))
    return out


def parameter_condition(stripped):
    """A condition on parameters alone, nested parentheses included, as a generate block has."""
    match = re.match(r"^(?:end\s+else\s+)?if\s*(\(.*\))\s*(?:begin\b.*)?$", stripped)
    if not match:
        return False
    condition = re.sub(r"\d*'[bdh][0-9a-fA-F_]+", "0", match.group(1))
    return re.fullmatch(r"[\sA-Z0-9_<>=!&|+*()-]+", condition) is not None


def changed_lines(base, path):
    """Line numbers of the working tree's file that were added or changed since the commit base."""
    result = subprocess.run(["git", "diff", "-U0", "--no-color", base, "--", path], capture_output=True,
                            text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start, length = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(start, start + length))
    return numbers


def split_count(text):
    """A count of rows, half of them control (rounded up), or control/data counts given apart."""
    if "/" in text:
        control, data = text.split("/")
        return int(control), int(data)
    count = int(text)
    return (count + 1) // 2, count - (count + 1) // 2


def protected_spans(code):
    """Index and part-select brackets and replication counts, where a change only breaks the build."""
    spans = []
    for match in re.finditer(r"\[[^\[\]]*\]|\{\([^{}]*?\)", code):
        spans.append((match.start(), match.end()))
    return spans


def first_operator(body):
    code = body
    stripped = code.strip()
    lhs, rhs = "", code
    # keep a non-blocking assignment itself intact
    if "<=" in stripped and not re.match(r"^(if|else|end|assign|case|while)\b", stripped):
        cut = code.index("<=") + 2
        lhs, rhs = code[:cut], code[cut:]
    spans = protected_spans(rhs)
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, rhs):
            if any(start <= match.start() < end for start, end in spans):
                continue
            new_rhs = rhs[:match.start()] + replacement + rhs[match.end():]
            return name, lhs + new_rhs
    return None, None


def shuf(items, seed):
    source = os.path.join(os.environ.get("TMPDIR", "/tmp"), "fb_mutant_seed_%s" % seed)
    with open(source, "wb") as handle:
        data = b""
        block = seed.encode()
        while len(data) < 1 << 16:
            block = hashlib.sha256(block).digest()
            data += block
        handle.write(data)
    text = "\n".join(items) + "\n"
    result = subprocess.run(["shuf", "--random-source=" + source], input=text, capture_output=True,
                            text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="frogbit-ls")
    parser.add_argument("--diff", metavar="BASE", help="draw only from lines added or changed since BASE")
    parser.add_argument("unit_spec", nargs="+", help="unit:count:test:file[,file...]; count may be control/data")
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle if line.strip() and not line.startswith("#")]
    drawn_units = {row[1] for row in rows}
    drawn_lines = {(row[2], row[6]) for row in rows}
    unit_lines = {(row[1], row[2], row[6]) for row in rows}
    next_id = max([int(row[0]) for row in rows] + [0]) + 1

    new_rows = []
    for spec in args.unit_spec:
        unit, count, test, files = spec.split(":")
        if unit in drawn_units and not args.diff:
            continue
        want_control, want_data = split_count(count)
        suffix = "@" + args.diff if args.diff else ""
        control, data = [], []
        for path in files.split(","):
            changed = changed_lines(args.diff, path) if args.diff else None
            with open(path) as handle:
                texts = [text.strip() for text in handle]
            for number, body in rtl_lines(path):
                if changed is not None and (number not in changed or parameter_condition(body.strip())):
                    continue
                name, mutated = first_operator(body)
                if name is None:
                    continue
                kind_list = control if CONTROL_WORDS.search(body) else data
                if changed is not None and (path, texts[number - 1]) in drawn_lines:
                    # a row of this unit on a changed line counts towards the draw, any row keeps its line
                    if (unit, path, texts[number - 1]) in unit_lines:
                        if kind_list is control:
                            want_control -= 1
                        else:
                            want_data -= 1
                    continue
                kind_list.append("%s:%d" % (path, number))
        picked = []
        picked += [(key, "control") for key in shuf(control, args.seed + unit + "c" + suffix)[:max(want_control, 0)]]
        picked += [(key, "data") for key in shuf(data, args.seed + unit + "d" + suffix)[:max(want_data, 0)]]
        for key, kind in picked:
            path, number = key.rsplit(":", 1)
            number = int(number)
            with open(path) as handle:
                body = handle.readlines()[number - 1].rstrip("\n")
            name, mutated = first_operator(body.split("//")[0].rstrip())
            new_rows.append([str(next_id), unit, path, str(number), kind, name, body.strip(), mutated.strip(), test])
            drawn_lines.add((path, body.strip()))
            unit_lines.add((unit, path, body.strip()))
            next_id += 1

    with open(args.table, "a") as handle:
        if not rows:
            handle.write("# deliberate test bugs: each row is applied to a copy of rtl/ and must be caught by its test\n")
            handle.write("# id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print("mutants: %d rows added" % len(new_rows))
    return 0


if __name__ == "__main__":
    sys.exit(main())
