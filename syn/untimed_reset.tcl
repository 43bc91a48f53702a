# recovery and removal stay untimed until placement has buffered the reset tree, because repair at the
# floorplan would otherwise upsize every gate near the one unbuffered net to all registers
set ::sta_recovery_removal_checks_enabled 0
