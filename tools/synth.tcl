# synthesis of one module at the slow corner
# arguments: top, file list, output folder, sdc, then liberty files (macros last)
lassign $argv top flist out sdc
set libs [lrange $argv 4 end]
set kit $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell

file mkdir $out
foreach lib $libs {
    read_liberty $lib
}
read_lef -tech $kit/lef/sg13g2_tech.lef
read_lef -library $kit/lef/sg13g2_stdcell.lef
set sram_lef [glob -nocomplain $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef/*.lef]
if {[llength $sram_lef] > 0} {
    read_lef -library $sram_lef
}

set files {}
if {[string match "*.v" $flist]} {
    set files [list $flist]
    set fh [open /dev/null]
} else {
    set fh [open $flist]
}
foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
        continue
    }
    if {[string match "+incdir+*" $line]} {
        continue
    }
    lappend files $line
}
close $fh

read_rtl -top $top -include rtl/include -library_dir rtl {*}$files
set_design_rules -same_polarity
set_thread_count 8
read_sdc $sdc
synthesize -effort 2
write_netlist $out/$top.v
report_results
report_cell_usage
report_estimate -path_count 4
report_checks -path_count 4
