#!/usr/bin/env bash
# proof runner sourced by the per-mutant scripts, which set:
#   default  mutant id that the script proves
#   module   top module of both sides
#   sources  RTL files of the sides, relative to the project, or a file list by "list:PATH"
#   anchor   line above the mutated one in its file, to find a moved line, or empty
#   loose    the register that may differ (see lane_miter.py)
#   pair     GOLD:GATE values of the loose register, or empty
#   limit    seconds for the solver
#   verdict  what a pass shows
# arguments: [WORK [MUTANT]]; with another mutant of the same files the proof must fail
set -euo pipefail
here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
mutant="${2:-$default}"
work="$(mkdir -p "${1:-$root/build/mutants/equivalence/m$mutant}" && cd "${1:-$root/build/mutants/equivalence/m$mutant}" && pwd)"
find -P "$work" -mindepth 1 -delete
trap 'echo "m$mutant: stopped at line $LINENO of the proof runner"' ERR

[ "$mutant" = "$default" ] || anchor=""
changed="$(python3 "$here/lane_miter.py" mutate --id "$mutant" --after "$anchor" --out "$work/mutant.v" 2>&1)" \
    || { echo "$changed"; echo "m$mutant: no mutant copy"; exit 1; }
file="${changed%%:*}"
echo "mutant $mutant at $changed"
[ "$(diff "$root/$file" "$work/mutant.v" | grep -c '^>' || true)" -eq 1 ] || { echo "m$mutant: mutant not applied"; exit 1; }

if [ "${sources#list:}" != "$sources" ]; then
    mapfile -t files < <(sed -n 's#^\.\./\.\./\.\./\(rtl/.*\.v\)$#\1#p' "$root/${sources#list:}")
else
    read -r -a files <<< "$sources"
fi
printf '%s\n' "${files[@]}" | grep -qx "$file" || { echo "m$mutant: $file is not read by $module"; exit 1; }

# each side flattened, its memories turned into registers, and every register cut into an output and an input
side() {
    local name="$1" read=()
    for source in "${files[@]}"; do
        if [ "$name" = gate ] && [ "$source" = "$file" ]; then
            read+=("$work/mutant.v")
        else
            read+=("$root/$source")
        fi
    done
    yosys -q -l "$work/$name.log" -p "
        read_verilog -I$root/rtl/include ${read[*]}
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
python3 "$here/lane_miter.py" miter --module "$module" --gold "$work/gold.json" --gate "$work/gate.json" \
    --loose "$loose" ${pair:+--pair "$pair"} --out "$work/miter.sv" 2>&1
rm -f "$work/gold.json" "$work/gate.json"

# cells that are identical on identical signals in both sides are merged before the proof, registers
# included, which leaves the solver the loose register's cone; no free-value cell may exist yet, or merging
# two of them would tie values that are independent
cat > "$work/proof.sby" <<SBY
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
timeout "$limit" sby -f proof.sby > proof.log 2>&1 || status=$?
rm -rf "$work/gold.il" "$work/gate.il" "$work/proof/model" "$work/proof/src"
if [ "$status" -ne 0 ] || ! grep -q "DONE (PASS" proof.log; then
    grep -E "Assert failed|summary|DONE|ERROR" proof.log | tail -5 || true
    echo "m$mutant: not proved equivalent (solver exit $status)"
    exit 1
fi
echo "m$mutant: equivalent ($verdict, induction proof)"
