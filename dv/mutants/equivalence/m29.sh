#!/usr/bin/env bash
# mutant 29 against the design, as two whole decoder lanes: every output and every register of the mutant
# must equal the design's in every cycle from reset, except the run unit's busy flag while reset is asserted
# and in the first cycle after it; k-induction, so the proof is unbounded
# usage: m29.sh [WORK [MUTANT]]; with another mutant of the lane in place of 29 the proof must fail
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
work="$(mkdir -p "${1:-$root/build/mutants/equivalence/m29}" && cd "${1:-$root/build/mutants/equivalence/m29}" && pwd)"
mutant="${2:-29}"
find -P "$work" -mindepth 1 -delete

# the changed line is found by its text in the reset branch, so moved lines do not matter
anchor=""
[ "$mutant" = 29 ] && anchor='if (!rst_ni) begin'
changed="$(python3 "$here/lane_miter.py" mutate --id "$mutant" --after "$anchor" --out "$work/mutant.v")"
file="${changed%%:*}"
echo "mutant $mutant at $changed"
[ "$(diff "$root/$file" "$work/mutant.v" | grep -c '^>')" -eq 1 ] || { echo "m$mutant: mutant not applied"; exit 1; }

# the lane's RTL files, from the file list of its unit test
mapfile -t sources < <(sed -n 's#^\.\./\.\./\.\./\(rtl/.*\.v\)$#\1#p' "$root/dv/unit/fb_dlane/files.f")
printf '%s\n' "${sources[@]}" | grep -qx "$file" || { echo "m$mutant: $file is not part of the lane"; exit 1; }

# each side flattened, its memories turned into registers, and every register cut into an output and an input
side() {
    local name="$1" files=()
    for source in "${sources[@]}"; do
        if [ "$name" = gate ] && [ "$source" = "$file" ]; then
            files+=("$work/mutant.v")
        else
            files+=("$root/$source")
        fi
    done
    yosys -q -l "$work/$name.log" -p "
        read_verilog -I$root/rtl/include ${files[*]}
        hierarchy -check -top fb_dlane
        proc
        flatten
        memory -nomap
        memory_map
        opt_clean
        expose -cut -dff
        rename fb_dlane fb_dlane_$name
        write_json $work/$name.json
        write_rtlil $work/$name.il
    " > /dev/null 2>&1 || { tail -5 "$work/$name.log"; echo "m$mutant: the $name side does not build"; exit 1; }
}
side gold
side gate
python3 "$here/lane_miter.py" miter --module fb_dlane --gold "$work/gold.json" --gate "$work/gate.json" \
    --loose u_run.index_busy_q --out "$work/miter.sv"

# cells that are identical on identical signals in both sides are merged before the proof, registers
# included, which leaves the solver the busy flag's cone; no free-value cell may exist yet, or merging two of
# them would tie values that are independent
cat > "$work/m29.sby" <<SBY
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
timeout 3000 sby -f m29.sby > m29.log 2>&1 || status=$?
if [ "$status" -ne 0 ] || ! grep -q "DONE (PASS" m29.log; then
    grep -E "Assert failed|summary|DONE|ERROR" m29.log | tail -5
    echo "m$mutant: not proved equivalent"
    exit 1
fi
echo "m$mutant: equivalent (two whole decoder lanes agree in every output and register from reset, induction proof)"
