#!/bin/bash
# equivalence of a routed unit whose synthesis kept the modules that its top instantiates, in two links:
#   layout  the routed netlist against the synthesized netlist, gate to gate, register by register, from any
#           state (the layout only buffers, resizes, clones gates and adds hold and tie cells)
#   parts   each part of the synthesized netlist against the RTL of its module, at the parameters of its
#           instance in the unit's RTL, and the top against the unit's RTL with the parts as black boxes, by
#           tools/eq.sh, each with the stages of its own synthesis (tools/partsyn.sh)
# usage: tools/eqparts.sh UNIT ROUTED SYNTHESIZED STAGES OUT
# STAGES holds one stages folder for each part and for the top, named by its module
# the environment gives EQ_PARTS (the kept modules), EQ_JOBS (parts proved at once, 1 by default) and what
# tools/eq.sh takes; EQ_RESET applies to the top and to every part that has that input, the others are proved
# from any power-up state
set -uo pipefail

unit=$1
routed=$2
synthesized=$3
stages=$4
out=$5
parts=${EQ_PARTS:?EQ_PARTS is not set}
clocks=${EQ_CLOCKS:-clk_i}
budget=${EQ_BUDGET_S:-3600}
rss=${EQ_RSS_GB:-12}
cell_lib=${EQ_LIBS:?EQ_LIBS is not set}
macro_libs=${EQ_MACRO_LIBS:-}
reset=${EQ_RESET:-}

results=()
failed=""
note() {
    results+=("$(printf '%-24s %s' "$1" "$2")")
    case $2 in PASS*) ;; *) failed="$failed $1" ;; esac
}
finish() {
    echo "eq $unit: results"
    for line in "${results[@]}"; do
        echo "    $line"
    done
    if [ -n "$failed" ]; then
        echo "eq $unit: FAIL: not proved:$failed"
        exit 1
    fi
    echo "eq $unit: PASS: the routed netlist equals the synthesized one, and each of its parts and its top the RTL"
    exit 0
}

[ -s "$routed" ] || { note layout "FAIL: no routed netlist $routed"; finish; }
[ -s "$synthesized" ] || { note layout "FAIL: no synthesized netlist $synthesized"; finish; }
rm -rf "$out"
mkdir -p "$out"
out=$(realpath "$out")

# link 1: routed against synthesized, with no mode named, so registers are paired one to one
mkdir -p "$out/layout/in"
cp "$synthesized" "$out/layout/in/synth.v"
cp "$routed" "$out/layout/in/routed.v"
clock_list=$(printf "'%s', " $clocks)
lib_list=$(printf "'%s', " $cell_lib $macro_libs)
cat > "$out/layout/job.yaml" <<EOF
input_paths: ['in/synth.v', 'in/routed.v']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
clock: [${clock_list%, }]
budget_wall_s: $budget
budget_rss_gb: $rss
report_json: report.json
log_file: eq.log
EOF
status=0
(cd "$out/layout" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
verdict=$(grep -h -o 'Verdict: .*' "$out/layout/run.log" "$out/layout/eq.log" 2>/dev/null | tail -1 || true)
echo "eq $unit layout: routed $routed against synthesized $synthesized, exit $status"
echo "eq $unit layout: ${verdict:-no verdict line}"
if [ $status -eq 0 ] && echo "$verdict" | grep -q '^Verdict: EQUIVALENT'; then
    note layout "PASS (${verdict#Verdict: })"
else
    tail -5 "$out/layout/run.log"
    note layout "FAIL: exit $status, ${verdict:-no verdict}"
fi

# the kept modules as black boxes of the unit's RTL: each box is one module at the parameters of its
# instance, and its comment line gives them
mkdir -p "$out/boxes"
box_args=()
for module in $parts; do
    box_args+=(--blackbox "$module")
done
if ! gatesyn ref --top "$unit" --lib "$cell_lib" --boxes-by-parameters "${box_args[@]}" -I rtl/include -y rtl \
    -o "$out/boxes/ref.v" "rtl/$unit.v" > "$out/boxes/ref.log" 2>&1; then
    tail -20 "$out/boxes/ref.log"
    note top "FAIL: the reference with the parts as boxes was not written"
    finish
fi

# one line a box: box module parameters reset; a module in two boxes, or a part of EQ_PARTS that the unit
# does not instantiate, fails
if ! python3 - "$out/boxes/ref.v.boxes" "$synthesized" "$unit" "$out" ${reset%%=*} $parts > "$out/boxes.txt" 2> "$out/boxes.err" <<'PY'
import re
import sys

boxes_file, netlist, unit, out, reset = sys.argv[1:6]
parts = sys.argv[6:]
text = open(boxes_file).read()
params = {}
for name, module, values in re.findall(r"^// (\S+): (\S+) #\((.*)\)\s*$", text, re.M):
    pairs = []
    for key, value in re.findall(r"\.(\w+)\(([^)]*)\)", values):
        number = re.fullmatch(r"(\d+)'(s?)h([0-9a-fA-F]+)", value)
        if not number:
            sys.exit(f"parameter {module}.{key} has a value that is not a number: {value}")
        width, signed, digits = int(number.group(1)), number.group(2), int(number.group(3), 16)
        if signed and digits >= 1 << (width - 1):
            digits -= 1 << width
        pairs.append(f"{key}={digits}")
    params[name] = (module, ",".join(pairs))
boxes = {}
for name, ports in re.findall(r"^module (\S+)\(.*?\);(.*?)^endmodule", text, re.M | re.S):
    module, values = params.get(name, (name, ""))
    if module in boxes:
        sys.exit(f"{module} is instantiated with two sets of parameters")
    has_reset = bool(reset) and re.search(r"^\s*input\s+" + re.escape(reset) + r"\s*;", ports, re.M)
    boxes[module] = (name, values, "reset" if has_reset else "free")
missing = [part for part in parts if part not in boxes]
if missing:
    sys.exit(f"parts that {unit} does not instantiate: {' '.join(missing)}")
stray = [module for module in boxes if module not in parts]
if stray:
    sys.exit(f"boxes that are not parts: {' '.join(stray)}")

# the netlist's modules: the top with each part's instances named as their box, and each part alone
modules = {m.group(1): m.group(0) for m in re.finditer(r"^module (\S+?)\s*\(.*?^endmodule\s*$", open(netlist).read(),
                                                          re.M | re.S)}
if unit not in modules:
    sys.exit(f"the netlist holds no module {unit}")
extra = [name for name in modules if name != unit and name not in parts]
if extra:
    sys.exit(f"the netlist holds modules that are neither the top nor a part: {' '.join(extra)}")
top = modules[unit]
for module, (name, values, _) in boxes.items():
    if module not in modules:
        sys.exit(f"the netlist holds no module {module}")
    top, count = re.subn(r"^(\s*)" + re.escape(module) + r"(\s+\S+\s*\()", r"\g<1>" + name + r"\g<2>", top,
                         flags=re.M)
    if count != 1:
        sys.exit(f"the netlist's top instantiates {module} {count} times, the RTL once")
    open(f"{out}/part_{module}.v", "w").write(modules[module] + "\n")
size = {module: len(re.findall(r"^\s*\S+\s+\S+\s*\(", modules[module], re.M)) for module in boxes}
for module in sorted(boxes, key=lambda name: -size[name]):
    print(module, boxes[module][1] or "-", boxes[module][2])
open(f"{out}/top.v", "w").write(top + "\n")
PY
then
    note top "FAIL: $(tail -1 "$out/boxes.err")"
    finish
fi

# link 2: each part against its RTL module, the largest first and EQ_JOBS at a time, then the top against
# the unit's RTL with the parts as boxes
prove_part() {
    local module=$1 values=$2 from=$3 part_reset=""
    [ "$from" = reset ] && part_reset=$reset
    EQ_RESET=$part_reset EQ_LABEL="$unit/$module" tools/eq.sh "$module" "$out/part_$module.v" "$stages/$module" \
        "$out/$module" "$([ "$values" = - ] || echo "$values")" > "$out/$module.log" 2>&1
    echo $? > "$out/$module.status"
}
jobs_at_once=${EQ_JOBS:-1}
while read -r module values from; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs_at_once" ]; do
        wait -n
    done
    prove_part "$module" "$values" "$from" &
done < "$out/boxes.txt"
wait
while read -r module values from; do
    grep "^eq $unit/$module: " "$out/$module.log"
    if [ "$(cat "$out/$module.status" 2>/dev/null)" = 0 ]; then
        note "$module" "PASS ($values, $([ "$from" = reset ] && echo "from the reset" || echo "from any state"))"
    else
        note "$module" "$(grep -o 'FAIL: .*' "$out/$module.log" | tail -1)"
    fi
done < "$out/boxes.txt"

EQ_BOXES="$parts" EQ_LABEL="$unit/top" tools/eq.sh "$unit" "$out/top.v" "$stages/$unit" "$out/top" > "$out/top.log" \
    2>&1
status=$?
grep "^eq $unit/top: " "$out/top.log"
if [ $status -eq 0 ]; then
    note top "PASS (the parts as boxes)"
else
    note top "$(grep -o 'FAIL: .*' "$out/top.log" | tail -1)"
fi
finish
