# synthesis at the slow corner with the inner stages kept for the equivalence check
# arguments: top, file list or one .v file, output folder, sdc, stages folder, parameters (name=value,...
# or -), then liberty files (macros last)
source tools/rtl_files.tcl
lassign $argv top flist out sdc stages params
set libs [lrange $argv 6 end]
set kit $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

file mkdir $out
foreach lib $libs {
    read_liberty $lib
}
read_lef -tech $kit/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef -library $kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef
set sram_lef [glob -nocomplain $kit/sg13g2_sram/lef/*.lef]
if {[llength $sram_lef] > 0} {
    read_lef -library $sram_lef
}

set files [rtl_files $flist]
set overrides [rtl_param_options $params]

read_rtl -top $top -include rtl/include -library_dir rtl {*}$overrides {*}$files
set_design_rules -same_polarity
set_thread_count 8
read_sdc $sdc

# EQ_SYN_PROVABLE keeps registers as written and leaves out the rewrites that are hardest to prove, for
# units whose proof does not close in its budget otherwise
set provable {}
if {[info exists ::env(EQ_SYN_PROVABLE)] && $::env(EQ_SYN_PROVABLE) ne ""} {
    set_register_policy keep
    set provable -provable
}
synthesize -effort 2 -stages $stages {*}$provable
write_netlist $out/$top.v
report_results
report_cell_usage
