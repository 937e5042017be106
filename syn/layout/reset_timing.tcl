# Reset timing after placement

# The SDC cuts rst_ni because its net has no buffers until placement repairs
# it. From clock tree synthesis on, the tree is there, so the cut goes and the
# recovery and removal checks of the reset pins count like any other check.
unset_path_exceptions -from [get_ports rst_ni]
set ::sta_recovery_removal_checks_enabled 1
