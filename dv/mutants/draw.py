#!/usr/bin/env python3
"""Draw mutant lines from the RTL and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, per unit, half from control logic and half from
data paths. Each line gets the first operator of the fixed list that applies to it. Rows already in the
table are kept; a new draw only adds rows for units that have none.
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
    parser.add_argument("unit_spec", nargs="+", help="unit:count:test:file[,file...]")
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle if line.strip() and not line.startswith("#")]
    drawn_units = {row[1] for row in rows}
    next_id = max([int(row[0]) for row in rows] + [0]) + 1

    new_rows = []
    for spec in args.unit_spec:
        unit, count, test, files = spec.split(":")
        if unit in drawn_units:
            continue
        count = int(count)
        control, data = [], []
        for path in files.split(","):
            for number, body in rtl_lines(path):
                name, mutated = first_operator(body)
                if name is None:
                    continue
                key = "%s:%d" % (path, number)
                (control if CONTROL_WORDS.search(body) else data).append(key)
        picked = []
        want_control = (count + 1) // 2
        picked += [(key, "control") for key in shuf(control, args.seed + unit + "c")[:want_control]]
        picked += [(key, "data") for key in shuf(data, args.seed + unit + "d")[:count - len(picked)]]
        for key, kind in picked:
            path, number = key.rsplit(":", 1)
            number = int(number)
            with open(path) as handle:
                body = handle.readlines()[number - 1].rstrip("\n")
            name, mutated = first_operator(body.split("//")[0].rstrip())
            new_rows.append([str(next_id), unit, path, str(number), kind, name, body.strip(), mutated.strip(), test])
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
