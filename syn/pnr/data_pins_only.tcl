# Recovery and removal checks on the reset net are left out until the net is
# buffered, because its unbuffered slew would steer repair and placement.
set ::sta_recovery_removal_checks_enabled 0
