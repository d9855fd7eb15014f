# The reset of a unit is one unbuffered net until the placed design is
# repaired, so recovery and removal are left out of timing before that, and
# the floorplan and the timing-driven placement see data pins only.
set ::sta_recovery_removal_checks_enabled 0
