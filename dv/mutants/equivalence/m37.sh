#!/usr/bin/env bash
# mutant 37 against the design, as two copies of the write master's line setup (fb_wdma_setup): the mutant's
# component register may hold 3 where the design's holds 0, and every other register and every output must
# be equal in every cycle from reset; k-induction, so the proof is unbounded
# usage: m37.sh [WORK [MUTANT]]; with another mutant of the same file in place of 37 the proof must fail
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
work="$(mkdir -p "${1:-$root/build/mutants/equivalence/m37}" && cd "${1:-$root/build/mutants/equivalence/m37}" && pwd)"
mutant="${2:-37}"
module=fb_wdma_setup
find -P "$work" -mindepth 1 -delete

changed="$(python3 "$here/lane_miter.py" mutate --id "$mutant" --out "$work/mutant.v")"
file="${changed%%:*}"
echo "mutant $mutant at $changed"
[ "$file" = "rtl/$module.v" ] || { echo "m$mutant: $file is not the $module file"; exit 1; }
[ "$(diff "$root/$file" "$work/mutant.v" | grep -c '^>')" -eq 1 ] || { echo "m$mutant: mutant not applied"; exit 1; }

# each side flattened, and every register cut into an output and an input
side() {
    local name="$1" source="$root/$file"
    [ "$name" = gate ] && source="$work/mutant.v"
    yosys -q -l "$work/$name.log" -p "
        read_verilog -I$root/rtl/include $source
        hierarchy -check -top $module
        proc
        flatten
        memory -nomap
        memory_map
        opt_clean
        expose -cut -dff
        rename $module ${module}_$name
        write_json $work/$name.json
        write_rtlil $work/$name.il
    " > /dev/null 2>&1 || { tail -5 "$work/$name.log"; echo "m$mutant: the $name side does not build"; exit 1; }
}
side gold
side gate

# comp_q picks the destination base, and its default branch is that of component 0
python3 "$here/lane_miter.py" miter --module "$module" --gold "$work/gold.json" --gate "$work/gate.json" \
    --loose comp_q --pair 0:3 --out "$work/miter.sv"

cat > "$work/m37.sby" <<SBY
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_rtlil gold.il
read_rtlil gate.il
read_verilog -formal miter.sv
prep -flatten -top miter
select -assert-none t:\$anyseq t:\$anyconst t:\$anyinit t:\$allseq t:\$allconst
opt_merge -share_all
opt_expr -full
opt_clean
stat

[files]
$work/gold.il
$work/gate.il
$work/miter.sv
SBY
cd "$work"
status=0
timeout 1800 sby -f m37.sby > m37.log 2>&1 || status=$?
if [ "$status" -ne 0 ] || ! grep -q "DONE (PASS" m37.log; then
    grep -E "Assert failed|summary|DONE|ERROR" m37.log | tail -5
    echo "m$mutant: not proved equivalent"
    exit 1
fi
echo "m$mutant: equivalent (two line setups of the write master agree in every output and register from reset, the component register excepted as 0 against 3, induction proof)"
