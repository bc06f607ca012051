# gatesyn script for make synth and make synth-mcs: a full-size top at the
# ASAP7 slow corner. The Makefile passes the settings through the environment:
#   CPT_ROOT      repository root, for the file lists
#   SYNTH_TOP     top module, SYNTH_FLIST its file list under CPT_ROOT
#   SYNTH_DEFINE  the define that selects the macros of the RAM wrappers
#   SYNTH_RESETS  asynchronous reset inputs
#   SYNTH_OUT     output folder (netlist and reports)
#   SYNTH_LIBS    Liberty files, cells first and macros last
#   SYNTH_DONT_USE, SYNTH_SDC, SYNTH_THREADS, SYNTH_EFFORT,
#   SYNTH_PARAMS (NAME=VALUE words for the top parameters, or "none")
#   SYNTH_PORT_PATHS (optional) "FROM TO" port patterns of a port-to-port path to report

foreach name {CPT_ROOT SYNTH_TOP SYNTH_FLIST SYNTH_DEFINE SYNTH_RESETS SYNTH_OUT SYNTH_LIBS SYNTH_DONT_USE SYNTH_SDC SYNTH_THREADS SYNTH_EFFORT SYNTH_PARAMS} {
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
read_file_list $::env(CPT_ROOT)/$::env(SYNTH_FLIST) sources includes

set top $::env(SYNTH_TOP)
set rtl_options [list -top $top -define $::env(SYNTH_DEFINE)]
foreach dir $includes {
  lappend rtl_options -include $dir
}
foreach word $::env(SYNTH_PARAMS) {
  if {$word ne "none"} {
    lappend rtl_options -parameter $word
  }
}
read_rtl {*}$rtl_options {*}$sources

# Registers keep their polarity so that the netlist can be proved against RTL
set_design_rules -same_polarity
set_reset_inputs $::env(SYNTH_RESETS)

read_sdc $::env(SYNTH_SDC)

synthesize -effort $::env(SYNTH_EFFORT) -stages $out/stages

write_netlist $out/$top.v
write_register_record $out/registers.tsv

report_results > $out/results.rpt
report_cell_usage -flat > $out/cells.rpt
report_design_area > $out/area.rpt
report_worst_slack -max > $out/wns.rpt
report_tns -max > $out/tns.rpt
report_checks -path_count 20 -format full > $out/paths.rpt
report_checks -path_count 200 -format end > $out/endpoints.rpt
if {[info exists ::env(SYNTH_PORT_PATHS)] && $::env(SYNTH_PORT_PATHS) ne ""} {
  lassign $::env(SYNTH_PORT_PATHS) port_from port_to
  report_checks -from [get_ports $port_from] -to [get_ports $port_to] -format full > $out/port_paths.rpt
}
report_estimate -path_count 4 > $out/estimate.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt
report_memories > $out/memories.rpt
