# the design files of a file list, or of one .v file, without comments and include folders
proc rtl_files {flist} {
    if {[string match "*.v" $flist]} {
        return [list $flist]
    }
    set files {}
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
    return $files
}

# read_rtl options for parameters given as name=value,..., empty or - for none
proc rtl_param_options {params} {
    set options {}
    if {$params ne "" && $params ne "-"} {
        foreach pair [split $params ","] {
            lappend options -parameter $pair
        }
    }
    return $options
}
