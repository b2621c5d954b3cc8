#!/bin/bash
# synthesis of a unit by parts, each with stages of its own for eqcheck: every module that the unit's top
# instantiates is synthesized alone at the parameters of its instance, the top with those modules as black
# boxes, and the parts and the top are joined into one netlist
# usage: tools/partsyn.sh UNIT OUT PART..
# the environment gives PARTSYN_FLAGS (what every gatesyn run takes beside the top, its file, stages, stat and
# netlist) and PARTSYN_LIB (the standard cells, for the reference that names the boxes); OUT receives synth.v,
# synth_stat.txt, stages/MODULE for the top and each part, and the runs' own files in parts/
set -euo pipefail

unit=$1
out=$2
shift 2
parts=$*
flags=${PARTSYN_FLAGS:?PARTSYN_FLAGS is not set}
cell_lib=${PARTSYN_LIB:?PARTSYN_LIB is not set}
[ -n "$parts" ] || { echo "partsyn $unit: no parts named"; exit 1; }

fail() {
    echo "partsyn $unit: FAIL: $*"
    exit 1
}

# gatesyn only warns (SDC-002) on a constraint that it cannot apply
sdc_check() {
    ! grep -H 'SDC-002' "$1" || fail "a line of the constraints was not applied in $1"
}

rm -rf "$out/parts" "$out/stages"
mkdir -p "$out/parts" "$out/stages"
box_args=()
for module in $parts; do
    box_args+=(--blackbox "$module")
done

# parameters of each part's instance: the reference with the parts as boxes names a box for each set
gatesyn ref --top "$unit" --lib "$cell_lib" --boxes-by-parameters "${box_args[@]}" -I rtl/include -y rtl \
    -o "$out/parts/boxes.v" "rtl/$unit.v" > "$out/parts/boxes.log" 2>&1 \
    || { tail -20 "$out/parts/boxes.log"; fail "the reference with the parts as boxes was not written"; }
python3 - "$out/parts/boxes.v.boxes" $parts > "$out/parts/list.txt" <<'PY' || fail "the boxes do not match the parts"
import re
import sys

text = open(sys.argv[1]).read()
parts = sys.argv[2:]
found = {}
for box, module, values in re.findall(r"^// (\S+): (\S+) #\((.*)\)\s*$", text, re.M):
    pairs = []
    for key, value in re.findall(r"\.(\w+)\(([^)]*)\)", values):
        number = re.fullmatch(r"(\d+)'(s?)h([0-9a-fA-F]+)", value)
        if not number:
            sys.exit(f"parameter {module}.{key} has a value that is not a number: {value}")
        width, signed, digits = int(number.group(1)), number.group(2), int(number.group(3), 16)
        if signed and digits >= 1 << (width - 1):
            digits -= 1 << width
        pairs.append(f"{key}={digits}")
    if module in found:
        sys.exit(f"{module} is instantiated with two sets of parameters")
    found[module] = (box, ",".join(pairs) or "-")
for name in re.findall(r"^module (\S+)\(", text, re.M):
    if name in parts and name not in found:
        found[name] = (name, "-")
missing = [part for part in parts if part not in found]
if missing:
    sys.exit(f"parts that the unit does not instantiate: {' '.join(missing)}")
for part in parts:
    print(part, *found[part])
PY

# each part alone, at the parameters of its instance
while read -r module box values; do
    parameters=()
    if [ "$values" != - ]; then
        for pair in ${values//,/ }; do
            parameters+=(-G "$pair")
        done
    fi
    start=$(date +%s)
    # shellcheck disable=SC2086
    gatesyn $flags --top "$module" "${parameters[@]}" "rtl/$module.v" --stages "$out/stages/$module" \
        --stat "$out/parts/$module.stat" -o "$out/parts/$module.v" > "$out/parts/$module.log" 2>&1 \
        || { tail -20 "$out/parts/$module.log"; fail "$module was not synthesized"; }
    sdc_check "$out/parts/$module.log"
    echo "partsyn $unit: $module ($values) $(grep -o 'FLOW-040\] [0-9]* cells, [0-9]* of them registers' \
        "$out/parts/$module.log" | cut -d' ' -f2-), $(( $(date +%s) - start )) s"
done < "$out/parts/list.txt"

# the top, with each part a black box named by its parameters
# shellcheck disable=SC2086
gatesyn $flags --top "$unit" "${box_args[@]}" --boxes-by-parameters "rtl/$unit.v" --stages "$out/stages/$unit" \
    --stat "$out/parts/$unit.stat" -o "$out/parts/$unit.v" > "$out/parts/$unit.log" 2>&1 \
    || { tail -20 "$out/parts/$unit.log"; fail "the top was not synthesized"; }
sdc_check "$out/parts/$unit.log"
echo "partsyn $unit: top $(grep -o 'FLOW-040\] [0-9]* cells, [0-9]* of them registers' "$out/parts/$unit.log" \
    | cut -d' ' -f2-)"

# join: the top's boxes become the parts' modules, each instantiated once; a part's netlist holds its module alone
python3 - "$out" "$unit" > "$out/synth.v" <<'PY' || fail "the netlists could not be joined"
import re
import sys

out, unit = sys.argv[1:]
modules = re.compile(r"^module (\S+?)\s*\(.*?^endmodule\s*$", re.M | re.S)
top = open(f"{out}/parts/{unit}.v").read()
if [m.group(1) for m in modules.finditer(top)] != [unit]:
    sys.exit(f"the netlist of the top holds other modules than {unit}")
texts = []
for line in open(f"{out}/parts/list.txt"):
    module, box, _ = line.split()
    text = open(f"{out}/parts/{module}.v").read()
    if [m.group(1) for m in modules.finditer(text)] != [module]:
        sys.exit(f"the netlist of {module} holds other modules than {module}")
    texts.append(text)
    top, count = re.subn(r"^(\s*)" + re.escape(box) + r"(\s+\S+\s*\()", r"\g<1>" + module + r"\g<2>", top, flags=re.M)
    if count != 1:
        sys.exit(f"the top instantiates the box {box} of {module} {count} times, the RTL once")
stray = re.findall(r"^\s*(\S+__[0-9a-f]+)\s+\S+\s*\(", top, re.M)
if stray:
    sys.exit(f"the top holds boxes that are not parts: {' '.join(stray)}")
sys.stdout.write("".join(texts) + top)
PY
for module in $(cut -d' ' -f1 "$out/parts/list.txt") "$unit"; do
    cat "$out/parts/$module.stat"
done > "$out/synth_stat.txt"
echo "partsyn $unit: $out/synth.v, stages in $out/stages"
