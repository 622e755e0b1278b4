# The synchronized reset is one unbuffered net until the resize stage buffers it, so floorplan
# and global placement time the data pins only. Recovery and removal are checked from resize on.
sta::set_recovery_removal_checks_enabled 0
