# dts_sta.tcl: timing figures of the whole subsystem after synthesis (make synth), run through
# the flow's "run" target so that its variables and load_design are in place. Ideal clocks,
# no placement. Writes unit_summary_dts.txt (per clock group: the worst setup path into the
# group's registers and outputs, and its violating endpoints; the path classes; the cell
# count) and unit_sta_dts.rpt (the full worst path per clock group) into the report folder.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set rpt_dir $::env(REPORTS_DIR)
set summary [open $rpt_dir/unit_summary_dts.txt w]
set rpt $rpt_dir/unit_sta_dts.rpt
set corner [lindex $::env(CORNERS) 0]

set state [string trim [exec cat $::env(SYN_SRC).HEAD]]
set status [string trim [exec cat $::env(SYN_SRC).status]]
if { $status ne "" } {
  append state " with uncommitted changes under rtl/"
}
puts $summary "design idl_dts, configuration $::env(FLOW_VARIANT),\
  parameters {$::env(VERILOG_TOP_PARAMS)}, corner $corner"
puts $summary "rtl state: $state"

set block [ord::get_db_block]
set cells 0
set macros 0
set icgs 0
foreach inst [$block getInsts] {
  set m [$inst getMaster]
  if { [$m getType] eq "BLOCK" } {
    incr macros
  } elseif { [$m getType] eq "CORE" } {
    incr cells
    if { [string match "ICG*" [$m getName]] } {
      incr icgs
    }
  }
}
puts $summary "cells $cells (integrated clock gates $icgs), macros $macros"

set f [open $rpt w]
puts $f "dts_sta: idl_dts after synthesis, corner $corner"
close $f

# Worst setup path ending at the registers (and outputs) of each clock.
foreach clk [all_clocks] {
  set name [get_name $clk]
  set paths [find_timing_paths -path_delay max -scenes $corner -to $clk \
    -group_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    puts $summary "clock $name: no constrained path"
    continue
  }
  # The path objects of one find_timing_paths call are freed by the next, so every property
  # is read before the violator count is taken.
  set p [lindex $paths 0]
  set slack [format "%.1f" [get_property $p slack]]
  set from [get_full_name [get_property $p startpoint]]
  set to [get_full_name [get_property $p endpoint]]
  set n [llength [find_timing_paths -path_delay max -scenes $corner -to $clk \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]]
  puts $summary "clock $name: worst setup slack $slack ps, $n violating endpoints"
  puts $summary "  from $from"
  puts $summary "  to   $to"
  set f [open $rpt a]
  puts $f "\n==== clock $name: worst setup path ===="
  close $f
  report_checks -path_delay max -scenes $corner -to $clk -format full_clock_expanded \
    -fields {slew cap fanout} -digits 1 >> $rpt
}

set hold [find_timing_paths -path_delay min -scenes $corner -group_path_count 1 -sort_by_slack]
if { [llength $hold] != 0 } {
  puts $summary "hold (ideal clocks): worst slack\
    [format "%.1f" [get_property [lindex $hold 0] slack]] ps"
}
close $summary
