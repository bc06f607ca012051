# gatesyn script for make synth: full-size cpt_top at the ASAP7 slow corner.
# The Makefile passes the settings through the environment:
#   CPT_ROOT      repository root, for the file lists
#   SYNTH_OUT     output folder (netlist and reports)
#   SYNTH_LIBS    Liberty files, cells first and macros last
#   SYNTH_DONT_USE, SYNTH_SDC, SYNTH_THREADS, SYNTH_EFFORT,
#   SYNTH_PARAMS (NAME=VALUE words for the top parameters)

foreach name {CPT_ROOT SYNTH_OUT SYNTH_LIBS SYNTH_DONT_USE SYNTH_SDC SYNTH_THREADS SYNTH_EFFORT SYNTH_PARAMS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 2
  }
}

set out $::env(SYNTH_OUT)
file mkdir $out

set_thread_count $::env(SYNTH_THREADS)

# The first library sets the time unit (ps for the ASAP7 cells)
read_liberty -dont_use $::env(SYNTH_DONT_USE) $::env(SYNTH_LIBS)

# Expand a .f list into sources and include folders
proc read_file_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    set line [string map [list {${CPT_ROOT}} $::env(CPT_ROOT)] $line]
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      read_file_list $nested sources includes
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> folder]} {
      foreach dir [split [string trimright $folder +] +] {
        if {$dir ni $includes} {
          lappend includes $dir
        }
      }
    } elseif {[string match {[-+]*} $line]} {
      error "read_file_list: $path: unknown option '$line'"
    } else {
      lappend sources $line
    }
  }
}

set sources [list]
set includes [list]
read_file_list $::env(CPT_ROOT)/rtl/cpt_top.f sources includes

set rtl_options [list -top cpt_top -define CPT_ASAP7_MACROS]
foreach dir $includes {
  lappend rtl_options -include $dir
}
foreach word $::env(SYNTH_PARAMS) {
  lappend rtl_options -parameter $word
}
read_rtl {*}$rtl_options {*}$sources

# Registers keep their polarity so that the netlist can be proved against RTL
set_design_rules -same_polarity
set_reset_inputs {phy_rst_ni rst_ni}

read_sdc $::env(SYNTH_SDC)

synthesize -effort $::env(SYNTH_EFFORT) -stages $out/stages

write_netlist $out/cpt_top.v
write_register_record $out/registers.tsv

report_results > $out/results.rpt
report_cell_usage -flat > $out/cells.rpt
report_design_area > $out/area.rpt
report_worst_slack -max > $out/wns.rpt
report_tns -max > $out/tns.rpt
report_checks -path_count 20 -format full > $out/paths.rpt
report_checks -path_count 200 -format end > $out/endpoints.rpt
report_checks -from [get_ports dfi_mc_cmd_i*] -to [get_ports dfi_phy_cmd_o*] -format full > $out/port_paths.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt
report_memories > $out/memories.rpt
