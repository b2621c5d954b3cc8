# the constraints read against one design, without synthesis, for make elab
# arguments: top, file list or one .v file, sdc, parameters (name=value,... or -), then liberty files
lassign $argv top flist sdc params
set libs [lrange $argv 4 end]
foreach lib $libs {
    read_liberty $lib
}

set files {}
if {[string match "*.v" $flist]} {
    lappend files $flist
} else {
    set fh [open $flist]
    foreach line [split [read $fh] "\n"] {
        set line [string trim $line]
        if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]
            || [string match "+incdir+*" $line]} {
            continue
        }
        lappend files $line
    }
    close $fh
}
set overrides {}
if {$params ne "-"} {
    foreach pair [split $params ","] {
        lappend overrides -parameter $pair
    }
}

read_rtl -top $top -include rtl/include -library_dir rtl {*}$overrides {*}$files
read_sdc $sdc
puts "sdc_check $top: $sdc read, [llength [all_inputs]] inputs, [llength [all_outputs]] outputs"
