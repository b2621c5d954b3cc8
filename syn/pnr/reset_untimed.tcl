# before placement the reset net is one unbuffered net to every register, so only data pins are timed there;
# the SDC that a step writes keeps this setting, so reset_timed.tcl restores it before the step writes one
set ::sta_recovery_removal_checks_enabled 0
