#!/usr/bin/env python3
"""Helpers of the equivalence proofs: a mutant copy of one RTL file, and a miter of two flattened sides.

Each side comes from Yosys with every register cut into an output, its value, and an input, the value that
the side's logic reads. The miter feeds the registers of the gold side to the logic of both sides, so the
mutant side computes its outputs and next state from the same state. It asserts that every output and every
register of the two sides agree in every cycle from reset, which makes equal states an induction invariant.
One register is named loose: each side keeps its own, and it may differ while reset is asserted and in the
first cycle after it. With a pair of values, it may instead differ at any time, but only with the gold side
holding the first value and the mutant side the second. Registers without a reset start equal.
"""
import argparse
import json
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parent))
import run  # noqa: E402


def mutate(args):
    rows = [row for name in ("mutants.tsv", "probes.tsv") for row in run.read_table(ROOT / "dv" / "mutants" / name)]
    matches = [row for row in rows if row["id"] == args.id]
    if len(matches) != 1:
        sys.exit("no mutant %s" % args.id)
    row = matches[0]
    lines = (ROOT / row["file"]).read_text().split("\n")
    if args.after:
        # the line is found by its text, as the first one below the anchor line
        anchors = [number for number, text in enumerate(lines) if text.strip() == args.after]
        found = [number for number, text in enumerate(lines) if text.strip() == row["old"]
                 and anchors and number > anchors[0]]
        if len(anchors) != 1 or not found:
            sys.exit("mutant %s: line gone" % args.id)
        # the mutant runner must change the same line
        check = list(lines)
        if not run.mutate(row, check) or check[found[0]] == lines[found[0]]:
            sys.exit("mutant %s: the table's row changes another line than line %d" % (args.id, found[0] + 1))
        row = dict(row, line=found[0] + 1)
    if not run.mutate(row, lines):
        sys.exit("mutant %s: line gone" % args.id)
    out = pathlib.Path(args.out)
    out.write_text("\n".join(lines))
    print("%s:%d" % (row["file"], row["line"]))


def ports(path, module):
    design = json.loads(pathlib.Path(path).read_text())
    return {name: (port["direction"], len(port["bits"])) for name, port in design["modules"][module]["ports"].items()}


def registered(path, module):
    """Ports whose every bit is the output of a register."""
    design = json.loads(pathlib.Path(path).read_text())["modules"][module]
    outputs = set()
    for cell in design["cells"].values():
        if cell["type"].startswith("$") and "ff" in cell["type"]:
            outputs.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))
    return {name for name, port in design["ports"].items() if all(bit in outputs for bit in port["bits"])}


def escape(name):
    return name if name.replace("_", "a").isalnum() and not name[0].isdigit() else "\\%s " % name


def miter(args):
    gold = ports(args.gold, args.module + "_gold")
    gate = ports(args.gate, args.module + "_gate")
    if gold != gate:
        only = sorted(set(gold) ^ set(gate)) or sorted(name for name in gold if gold[name] != gate[name])
        sys.exit("the two sides differ in their ports: %s" % ", ".join(only[:10]))
    # a register n is an output n and an input n.i, the value that the logic reads
    state = [name for name in gold if gold[name][0] == "output" and gold.get(name + ".i", ("",))[0] == "input"]
    cut = {name + ".i" for name in state}
    inputs = [name for name in gold if gold[name][0] == "input" and name not in cut]
    outputs = [name for name in gold if gold[name][0] == "output"]
    registers = registered(args.gold, args.module + "_gold") & set(outputs)
    if args.loose not in state:
        sys.exit("no register %s" % args.loose)
    if args.clock not in inputs or args.reset not in inputs:
        sys.exit("no clock or reset port")
    if not set(state) <= registers:
        sys.exit("not registers: %s" % ", ".join(sorted(set(state) - registers)[:10]))

    def vector(width):
        return "" if width == 1 else "[%d:0] " % (width - 1)

    if args.pair:
        gold_value, gate_value = (int(value, 0) for value in args.pair.split(":"))
    index = {name: number for number, name in enumerate(outputs)}
    out = []
    out.append("module miter (")
    out.append(",\n".join("    %s" % escape(name) for name in inputs))
    out.append(");")
    for name in inputs:
        out.append("  input wire %s%s;" % (vector(gold[name][1]), escape(name)))
    for name in outputs:
        out.append("  wire %sgold_%d;" % (vector(gold[name][1]), index[name]))
        out.append("  wire %sgate_%d;" % (vector(gold[name][1]), index[name]))
    for side in ("gold", "gate"):
        connections = ["      .%s(%s)" % (escape(name), escape(name)) for name in inputs]
        connections += ["      .%s(%s_%d)" % (escape(name), side, index[name]) for name in outputs]
        # both sides read the registers of the gold side, except the loose one, which each side keeps
        connections += ["      .%s(%s_%d)" % (escape(name + ".i"), side if name == args.loose else "gold", index[name])
                        for name in state]
        out.append("  %s_%s %s (" % (args.module, side, side))
        out.append(",\n".join(connections))
        out.append("  );")
    out.append("")
    out.append("  // reset in the first cycle, then whenever the inputs ask")
    out.append("  reg start_q = 1'b1;")
    out.append("  always @(posedge %s) start_q <= 1'b0;" % escape(args.clock))
    out.append("  always @(*) if (start_q) assume (!%s);" % escape(args.reset))
    out.append("")
    out.append("  reg first_q;")
    out.append("  always @(posedge %s or negedge %s) begin" % (escape(args.clock), escape(args.reset)))
    out.append("    if (!%s) first_q <= 1'b1;" % escape(args.reset))
    out.append("    else first_q <= 1'b0;")
    out.append("  end")
    out.append("")
    out.append("  always @(*) begin")
    for name in outputs:
        number = index[name]
        if name == args.loose and args.pair:
            width = gold[name][1]
            relation = "(gold_%d == gate_%d) || ((gold_%d == %d'd%d) && (gate_%d == %d'd%d))" % (
                number, number, number, width, gold_value, number, width, gate_value)
            out.append("    if (start_q) assume (%s);" % relation)
            out.append("    assert (%s);" % relation)
        elif name == args.loose:
            out.append("    if (%s && !first_q) assert (gold_%d == gate_%d);" % (escape(args.reset), number, number))
        else:
            if name in registers:
                out.append("    if (start_q) assume (gold_%d == gate_%d);" % (number, number))
            out.append("    assert (gold_%d == gate_%d);" % (number, number))
    out.append("  end")
    out.append("endmodule")
    pathlib.Path(args.out).write_text("\n".join(out) + "\n")
    print("%d inputs, %d registers and %d outputs compared" % (len(inputs), len(state),
                                                              len(outputs) - len(state)))


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    copy = commands.add_parser("mutate", help="write the file of a mutant with its line changed")
    copy.add_argument("--id", required=True)
    copy.add_argument("--after", default="", help="find the line by its text, below this anchor line")
    copy.add_argument("--out", required=True)
    build = commands.add_parser("miter", help="write the miter of two flattened sides")
    build.add_argument("--gold", required=True, help="port list of the gold side (JSON)")
    build.add_argument("--gate", required=True, help="port list of the mutant side (JSON)")
    build.add_argument("--module", required=True)
    build.add_argument("--clock", default="clk_i")
    build.add_argument("--reset", default="rst_ni")
    build.add_argument("--loose", required=True, help="the exposed register allowed to differ after reset")
    build.add_argument("--pair", default="", help="GOLD:GATE, the only values in which the loose register may differ")
    build.add_argument("--out", required=True)
    args = parser.parse_args()
    (mutate if args.command == "mutate" else miter)(args)


if __name__ == "__main__":
    main()
