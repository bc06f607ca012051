# Floorplan runs before the reset nets are buffered, so its timing repair
# would chase recovery checks on unbuffered nets. We cut those checks for this
# step only and restore them in floorplan_post.tcl, before the SDC is written.
set_false_path -to [all_registers -async_pins]
