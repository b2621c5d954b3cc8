#!/usr/bin/env bash
# mutant 29 against the original fb_dlane_run: both copies expose their whole state, and a bounded check
# from reset shows the states equal from the second cycle on, after which the copies cannot differ
set -euo pipefail
root="$(cd "$(dirname "$0")/../../.." && pwd)"
work="${1:-$root/build/mutants/equivalence/m29}"
rm -rf "$work"
mkdir -p "$work"

expose() {
    sed -e "s/^module fb_dlane_run (/module fb_dlane_run_$1 (/" \
        -e 's/^    run_index_o$/    run_index_o,\n    state_o/' \
        -e 's/^  output reg \[RUN_INDEX_W-1:0\] run_index_o;/&\n  output wire [2*TARGET_W+2:0] state_o;\n  assign state_o = {target_q, bits_done_q, end_of_line_q, left_q, index_busy_q};/' \
        "$root/rtl/fb_dlane_run.v"
}
expose gold > "$work/gold.v"
expose mutant | sed -e 's/^      index_busy_q <= 1'"'"'b0;$/      index_busy_q <= 1'"'"'b1;/;t done' -e b -e ':done' -e 'n;b done' > "$work/mutant.v"
[ "$(diff "$work/gold.v" "$work/mutant.v" | grep -c '^>')" -eq 2 ] || { echo "m29: mutant not applied"; exit 1; }
cp "$(dirname "$0")/m29_miter.sv" "$work/miter.sv"
cat > "$work/m29.sby" <<SBY
[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_verilog -I$root/rtl/include $root/rtl/fb_jtab.v
read_verilog -I$root/rtl/include gold.v
read_verilog -I$root/rtl/include mutant.v
read_verilog -formal -I$root/rtl/include miter.sv
prep -top miter

[files]
$work/gold.v
$work/mutant.v
$work/miter.sv
SBY
cd "$work"
sby -f m29.sby > m29.log 2>&1 || { tail -5 m29.log; echo "m29: not proved"; exit 1; }
grep -q "DONE (PASS" m29.log || { echo "m29: not proved"; exit 1; }
echo "m29: equivalent (states equal from the second cycle after reset, bounded check to 12 cycles)"
