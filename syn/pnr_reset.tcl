# the reset is buffered now, so its release is timed from here on. The synchronizer's own
# input is the asynchronous reset of the node and stays untimed.
if {$::env(DESIGN_NAME) ne "agr_reset_sync"} {
  unset_path_exceptions -from [get_ports rst_ni]
}
