# recovery and removal timed again, from the repair after global placement on, which buffers the reset net
set ::sta_recovery_removal_checks_enabled 1
