# Sign-off checks of the routed layout: wiring, design rules and timing per corner.
# We time the flow's final database with its extracted parasitics and the
# flow's own final SDC, which has the reset recovery and removal checks back.
# Settings come from the environment: STA_DB, STA_SDC, STA_SPEF, STA_WC_LIBS,
# STA_BC_LIBS and STA_OUT.

foreach name {STA_DB STA_SDC STA_SPEF STA_WC_LIBS STA_BC_LIBS STA_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "route_check.tcl: $name is not set"
    exit 2
  }
}

set out $::env(STA_OUT)
file mkdir $out

# The FF models of XOR2x2 and XNOR2x2 carry an extra non-unate arc that the
# SS models lack. We silence that warning so it does not fill check_setup.
suppress_message STA 1122

define_corners WC BC
foreach lib $::env(STA_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(STA_BC_LIBS) {
  read_liberty -corner BC $lib
}

read_db $::env(STA_DB)
read_sdc $::env(STA_SDC)
set_propagated_clock [all_clocks]
read_spef $::env(STA_SPEF)

# Wiring and design rules
set wiring_faults [check_wiring]
set routed [design_is_routed]
set channel [open $out/wiring.rpt w]
puts $channel "wiring faults $wiring_faults"
puts $channel "design routed $routed"
close $channel
drt::check_drc -output_file $out/drc.rpt

# Constraint gaps: ports without a min or max delay, untimed endpoints
check_setup -verbose > $out/check_setup.rpt

# Timing per corner
foreach corner {WC BC} {
  set tag [string tolower $corner]
  report_checks -corner $corner -path_delay max -group_path_count 100 -format end > $out/setup_$tag.rpt
  report_checks -corner $corner -path_delay min -group_path_count 100 -format end > $out/hold_$tag.rpt
  report_checks -corner $corner -path_delay max -group_path_count 5 -format full_clock_expanded -fields {fanout cap slew} > $out/setup_paths_$tag.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 -format full_clock_expanded -fields {fanout cap slew} > $out/hold_paths_$tag.rpt
  report_check_types -corner $corner -recovery -removal -verbose > $out/reset_$tag.rpt
  report_checks -corner $corner -path_delay min_max -from [get_ports dfi_mc_cmd_i*] -to [get_ports dfi_phy_cmd_o*] -format full > $out/port_paths_$tag.rpt
  report_check_types -corner $corner -max_slew -max_capacitance -max_fanout -violators > $out/drv_$tag.rpt
}
