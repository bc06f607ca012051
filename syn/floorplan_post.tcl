# Restore the reset recovery and removal checks cut in floorplan_pre.tcl
unset_path_exceptions -to [all_registers -async_pins]
