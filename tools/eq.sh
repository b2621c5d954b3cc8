#!/bin/bash
# equivalence of one netlist with the RTL of its top module, by gatesyn ref and eqcheck
# usage: tools/eq.sh TOP NETLIST STAGES OUT [PARAMETERS]
# PARAMETERS: name=value,... as the netlist was synthesized; the environment gives EQ_CLOCKS, EQ_BUDGET_S,
# EQ_RSS_GB, EQ_RESET (input=level, for a proof from a reset), EQ_LIBS (standard cells, slow corner),
# EQ_MACRO_LIBS, EQ_BOXES (modules that stay black boxes in the reference, named by their parameters, which the
# netlist must instantiate under the same names) and EQ_LABEL (the name on the result lines)
set -euo pipefail

top=$1
netlist=$2
stages=$3
out=$4
parameters=${5:-}
clocks=${EQ_CLOCKS:-clk_i}
budget=${EQ_BUDGET_S:-3600}
rss=${EQ_RSS_GB:-12}
cell_lib=${EQ_LIBS:?EQ_LIBS is not set}
macro_libs=${EQ_MACRO_LIBS:-}
reset=${EQ_RESET:-}
boxes=${EQ_BOXES:-}
label=${EQ_LABEL:-$top}

fail() {
    echo "eq $label: FAIL: $*"
    exit 1
}

# inputs
[ -f rtl/$top.v ] || fail "no RTL file rtl/$top.v"
[ -s "$netlist" ] || fail "no netlist $netlist"
[ -d "$stages" ] || fail "no stages folder $stages"
[ -f "$stages/ladder.txt" ] || fail "stages folder $stages holds no ladder.txt"
[ -f "$cell_lib" ] || fail "no cell library $cell_lib"
grep -q "^module $top\b" "$netlist" || grep -q "^module \\\\$top " "$netlist" \
    || fail "$netlist holds no module $top"

# eqcheck takes its inputs one folder below its working folder, never through a link
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

# reference: the RTL as word-level cells, macros as library cells
ref_args=(--top "$top" --lib "$cell_lib")
for lib in $macro_libs; do
    ref_args+=(--lib "$lib")
done
for module in $boxes; do
    ref_args+=(--blackbox "$module")
done
[ -z "$boxes" ] || ref_args+=(--boxes-by-parameters)
if [ -n "$parameters" ]; then
    for pair in ${parameters//,/ }; do
        ref_args+=(-G "$pair")
    done
fi
gatesyn ref "${ref_args[@]}" -I rtl/include -y rtl --findings "$out/in/findings.txt" -o "$out/in/ref.v" \
    "rtl/$top.v" > "$out/ref.log" 2>&1 || { tail -20 "$out/ref.log"; fail "the reference was not written"; }
[ -s "$out/in/ref.v" ] && [ -f "$out/in/ref.v.boxes" ] || fail "the reference or its boxes file is missing"
if grep -q '^stop' "$out/in/findings.txt"; then
    fail "the reference stopped: $(grep '^stop' "$out/in/findings.txt" | head -3)"
fi

# every register clock of the reference, followed back through plain assigns, must be a listed clock
unlisted=$(python3 - "$out/in/ref.v" $clocks <<'PY'
import re
import sys

text = open(sys.argv[1]).read()
listed = set(sys.argv[2:])
alias = dict(re.findall(r"assign\s+(\\?\S+)\s*=\s*(\\?[\w$.\[\]]+)\s*;", text))
for net in sorted(set(re.findall(r"\.\w*CLK\(\s*([^)]*?)\s*\)", text))):
    seen = set()
    while net in alias and net not in seen:
        seen.add(net)
        net = alias[net]
    if net not in listed and not re.match(r"^[0-9]*'|^\{", net):
        print(net)
PY
)
[ -z "$unlisted" ] || fail "register clocks not among the listed clocks ($clocks): $(echo $unlisted)"

# an x of the reference lets any value pass only where the findings name one
x_kinds=$(grep -E '^(x|z|undriven|full_case|parallel_case) ' "$out/in/findings.txt" || true)
golden_x=free
if [ -n "$x_kinds" ]; then
    golden_x=dont_care
    echo "eq $label: the reference holds x, so golden_x is dont_care; findings:"
    echo "$x_kinds" | sed 's/^/    /'
fi

# with a reset the claim is equality from the reset on, which the verdict line then names
reset_keys=""
if [ -n "$reset" ]; then
    reset_keys="reset: {${reset%%=*}: ${reset##*=}}
reset_cycles: 2"
    echo "eq $label: proof from the reset $reset"
fi

clock_list=$(printf "'%s', " $clocks)
lib_list=$(printf "'%s', " $cell_lib $macro_libs)
cat > "$out/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [${clock_list%, }]
hints: ['in/stages']
$reset_keys
budget_wall_s: $budget
budget_rss_gb: $rss
report_json: report.json
log_file: eq.log
EOF

# only exit 0 passes: 1 is a difference, 2 no answer (also an exhausted budget), 3 to 5 a refusal
status=0
(cd "$out" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
verdict=$(grep -h -o 'Verdict: .*' "$out/run.log" "$out/eq.log" 2>/dev/null | tail -1 || true)
summary=$(python3 - "$out/report.json" <<'PY' 2>/dev/null || true
import json
import sys

report = json.load(open(sys.argv[1]))
counted = report.get("counted", {})
print(f"{report['comparison']['compare_points_compared']} points compared, "
      f"{counted.get('box_pins_compared', 0)} macro pins, {counted.get('instances_dropped', [0, 0])[1]} netlist "
      f"instances dropped, {counted.get('sinks_let_off', 0)} load cells let off, "
      f"{report['resources']['wall_s']:.0f} s")
PY
)
hints=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["hints"])' "$out/report.json" \
    2>/dev/null || true)
echo "eq $label: netlist $netlist, exit $status, ${summary:-no report}"
echo "eq $label: ${verdict:-no verdict line}"
echo "eq $label: stages: ${hints:-no hints line in the report}" | cut -c1-300
case $status in
    0) ;;
    1) fail "the netlist differs from the RTL (differences in $out/report.json)" ;;
    2) fail "no answer within the budget of $budget s, so not proved" ;;
    *) tail -20 "$out/run.log"; fail "eqcheck refused the job or could not run (exit $status)" ;;
esac
echo "$verdict" | grep -q '^Verdict: EQUIVALENT' || fail "exit 0 without an equivalent verdict"

# stages that do not describe this netlist are left out, and the proof is then a search alone; that fails, so
# that a ladder of another synthesis is seen
[ -n "$hints" ] || fail "the report does not say whether the stages were read"
if echo "$hints" | grep -q 'ladder left out' || grep -q 'ladder left out' "$out/run.log"; then
    fail "the stages $stages were not read (ladder left out), so the proof ran without them"
fi
echo "eq $label: PASS"
