# Static timing of the synthesized netlist at the slow (setup) and fast (hold) corners
# Settings come from the environment: STA_TOP, STA_NETLIST, STA_SDC,
# STA_WC_LIBS, STA_BC_LIBS and STA_OUT.

foreach name {STA_TOP STA_NETLIST STA_SDC STA_WC_LIBS STA_BC_LIBS STA_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "sta_check.tcl: $name is not set"
    exit 2
  }
}

set out $::env(STA_OUT)

define_corners WC BC
foreach lib $::env(STA_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(STA_BC_LIBS) {
  read_liberty -corner BC $lib
}

read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Reset networks are left unbuffered until placement, so we time only data
# pins here. Their recovery and removal checks are made after the clock tree.
set_false_path -to [all_registers -async_pins]

proc report_corner {corner delay file} {
  report_checks -corner $corner -path_delay $delay -group_path_count 20 -format full_clock_expanded -fields {fanout cap slew} -digits 2 > $file
}

report_corner WC max $out/sta_setup_wc.rpt
report_corner BC min $out/sta_hold_bc.rpt
report_checks -corner WC -path_delay max -group_path_count 200 -format end > $out/sta_setup_wc_end.rpt
report_checks -corner BC -path_delay min -group_path_count 200 -format end > $out/sta_hold_bc_end.rpt

report_worst_slack -max -digits 2 > $out/sta_setup_wns.rpt
report_worst_slack -min -digits 2 > $out/sta_hold_wns.rpt
report_tns -max -digits 2 > $out/sta_setup_tns.rpt
report_tns -min -digits 2 > $out/sta_hold_tns.rpt
