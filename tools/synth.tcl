# synthesis of one module at the slow corner
# arguments: top, file list, output folder, sdc, then liberty files (macros last)
# SYNTH_KEEP in the environment names modules that are kept and built once each, as the layout builds them
source tools/rtl_files.tcl
lassign $argv top flist out sdc
set libs [lrange $argv 4 end]
set kit $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
set keep {}
if {[info exists ::env(SYNTH_KEEP)]} {
    set keep $::env(SYNTH_KEEP)
}
# SYNTH_EFFORT and SYNTH_SEED in the environment choose the search; a seed above 0 draws the cells anew
set effort 2
if {[info exists ::env(SYNTH_EFFORT)] && $::env(SYNTH_EFFORT) ne ""} {
    set effort $::env(SYNTH_EFFORT)
}
set seed 0
if {[info exists ::env(SYNTH_SEED)] && $::env(SYNTH_SEED) ne ""} {
    set seed $::env(SYNTH_SEED)
}
# SYNTH_PARAMS in the environment gives parameters of the top, name=value,...
set overrides {}
if {[info exists ::env(SYNTH_PARAMS)]} {
    set overrides [rtl_param_options $::env(SYNTH_PARAMS)]
}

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

set files [rtl_files $flist]

if {[llength $keep] > 0} {
    set_keep_hierarchy -ports {*}$keep
}
read_rtl -top $top -include rtl/include -library_dir rtl {*}$overrides {*}$files
set_design_rules -same_polarity
set_thread_count 8
read_sdc $sdc
synthesize -effort $effort -seed $seed

# a kept build is written flat, with the kept units' names as in a flat build
if {[llength $keep] > 0} {
    write_netlist -flat -paths $out/$top.v
} else {
    write_netlist $out/$top.v
}
report_results
report_cell_usage
if {[llength $keep] > 0} {
    report_cell_usage -flat
}
report_estimate -path_count 4
report_checks -path_count 4

# recovery at the asynchronous reset pins, the only corner that synthesis times; a design without such pins,
# or whose pins are all untimed, leaves the section without a slack
set async_pins [all_registers -async_pins]
puts "Recovery: [llength $async_pins] asynchronous reset pins"
if {[llength $async_pins] > 0} {
    report_checks -path_count 4 -to $async_pins
}
puts "Recovery end"

# paths that cross a border of a kept unit pass a net outside the units, the nets without a slash; the
# pattern */* would also take the pins of the cells outside, so each instance is named
if {[llength $keep] > 0} {
    set instances {}
    foreach cell [get_cells *] {
        set name [get_full_name $cell]
        set cut [string first / $name]
        if {$cut > 0} {
            dict set instances [string range $name 0 [expr {$cut - 1}]] 1
        }
    }
    set inside {}
    foreach instance [dict keys $instances] {
        lappend inside "$instance/*"
    }
    set outside_nets {}
    foreach net [get_nets *] {
        if {[string first / [get_full_name $net]] < 0} {
            lappend outside_nets $net
        }
    }
    puts "Border paths: [llength $inside] kept instances, [llength $outside_nets] nets outside them"
    puts "Border paths from unit to unit"
    report_checks -path_count 40 -from $inside -through $outside_nets -to $inside -format end
    puts "Border paths of any kind"
    report_checks -path_count 40 -through $outside_nets -format end
    puts "Border paths from unit to unit, in full"
    report_checks -path_count 10 -from $inside -through $outside_nets -to $inside
    puts "Border paths end"
}
