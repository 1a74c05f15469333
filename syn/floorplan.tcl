# The reset net has no buffers until placement builds them, so the floorplan's
# repair times data pins only and leaves recovery and removal to later steps.
set ::sta_recovery_removal_checks_enabled 0
