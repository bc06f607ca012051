# Sign-off checks of the routed layout: wiring, design rules and timing per corner.
# We time the flow's final database with its extracted parasitics and the
# flow's own final SDC, which has the reset recovery and removal checks back.
# Settings come from the environment: STA_DB, STA_SDC, STA_SPEF, STA_WC_LIBS,
# STA_BC_LIBS and STA_OUT, and STA_PORT_PATHS ("FROM TO" port patterns of a
# port-to-port path to report, or empty for a top without one).

foreach name {STA_DB STA_SDC STA_SPEF STA_WC_LIBS STA_BC_LIBS STA_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "route_check.tcl: $name is not set"
    exit 2
  }
}

set out $::env(STA_OUT)
file mkdir $out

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

# Time once here, so that the libraries' notes on the first timing update go
# to the log and not into a report
report_worst_slack -max

# Wiring and design rules
set wiring_faults [check_wiring]
set routed [design_is_routed]
set channel [open $out/wiring.rpt w]
puts $channel "wiring faults $wiring_faults"
puts $channel "design routed $routed"
close $channel
drt::check_drc -output_file $out/drc.rpt

# Sources of the register clears and presets
# We follow each clear back through buffers and inverters. The equivalence
# proofs do not look for glitches on clears, so a clear must come from a
# register, a tie cell or a reset port, never from other logic.
array set clear_source {}
array set is_register {}
foreach cell [all_registers -cells] {
  set is_register([get_full_name $cell]) 1
}

proc clear_source_of {net} {
  global clear_source is_register
  set key [get_full_name $net]
  if {[info exists clear_source($key)]} {
    return $clear_source($key)
  }
  set drivers [get_pins -quiet -of_objects $net -filter "direction==output"]
  if {[llength $drivers] == 1} {
    set cell [get_cells -of_objects $drivers]
    set master [get_property $cell ref_name]
    if {[regexp {^(BUF|INV|CKINV|HB)} $master]} {
      set input [get_pins -of_objects $cell -filter "direction==input"]
      set result [clear_source_of [get_nets -of_objects $input]]
    } elseif {[info exists is_register([get_full_name $cell])]} {
      set result "register [get_full_name $cell]"
    } elseif {[regexp {^TIE(HI|LO)} $master]} {
      set result "tie $master"
    } else {
      set result "logic [get_full_name $cell]"
    }
  } elseif {[llength $drivers] == 0} {
    set ports [get_ports -quiet -of_objects $net]
    if {[llength $ports] == 1} {
      set result "port [get_full_name $ports]"
    } else {
      set result "undriven $key"
    }
  } else {
    set result "several $key"
  }
  set clear_source($key) $result
  return $result
}

set clear_counts [dict create]
foreach pin [all_registers -async_pins] {
  dict incr clear_counts [clear_source_of [get_nets -of_objects $pin]]
}
set channel [open $out/clears.rpt w]
dict for {source count} $clear_counts {
  puts $channel "$count $source"
}
close $channel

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
  if {[info exists ::env(STA_PORT_PATHS)] && $::env(STA_PORT_PATHS) ne ""} {
    lassign $::env(STA_PORT_PATHS) port_from port_to
    report_checks -corner $corner -path_delay min_max -from [get_ports $port_from] -to [get_ports $port_to] -format full > $out/port_paths_$tag.rpt
  }
  report_check_types -corner $corner -max_slew -max_capacitance -max_fanout -violators > $out/drv_$tag.rpt
}
