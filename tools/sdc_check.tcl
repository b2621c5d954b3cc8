# the constraints read against one design, without synthesis, for make elab
# arguments: top, file list or one .v file, sdc, parameters (name=value,... or -), then liberty files
source tools/rtl_files.tcl
lassign $argv top flist sdc params
set libs [lrange $argv 4 end]
foreach lib $libs {
    read_liberty $lib
}

set files [rtl_files $flist]
set overrides [rtl_param_options $params]

read_rtl -top $top -include rtl/include -library_dir rtl {*}$overrides {*}$files
read_sdc $sdc
puts "sdc_check $top: $sdc read, [llength [all_inputs]] inputs, [llength [all_outputs]] outputs"
