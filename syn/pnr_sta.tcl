# pnr_sta.tcl: figures of a routed unit (make pnr), run through the flow's "run" target on the
# final layout 6_final.odb with its extracted parasitics 6_final.spef and propagated clocks.
# Writes pnr_summary.txt into the unit's report folder, one figure a line, for
# syn/pnr_check.py: cells, area and utilization, nets without routing, the constraint
# checks, and per corner and per clock the worst setup and hold slack and their violating
# endpoints (paths captured by the clock, outputs included); pnr_sta.rpt holds the paths.
# PNR_STA_STAGE names another result to read (2_floorplan, 3_place, ...; to try the script
# on a run that has not finished), with placement parasitics estimated instead; the summary
# names the stage, and syn/pnr_check.py accepts only 6_final.
source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr { [info exists ::env(PNR_STA_STAGE)] ? $::env(PNR_STA_STAGE) : "6_final" }]
load_design $stage.odb $stage.sdc
if { $stage eq "6_final" } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -placement
}
set_propagated_clock [all_clocks]

set rpt_dir $::env(REPORTS_DIR)
set rpt $rpt_dir/pnr_sta.rpt
set s [open $rpt_dir/pnr_summary.txt w]

set state [string trim [exec cat $::env(SYN_SRC).HEAD]]
set status [string trim [exec cat $::env(SYN_SRC).status]]
puts $s "stage $stage"
puts $s "design $::env(DESIGN_NAME)"
puts $s "config $::env(FLOW_VARIANT)"
puts $s "params {$::env(VERILOG_TOP_PARAMS)}"
puts $s "commit $state"
puts $s "clean [expr { $status eq {} ? {yes} : {no} }]"

# Cells: standard cells that carry logic (no tap, filler or tie-off cells counted apart).
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set physical 0
set area 0.0
foreach inst [$block getInsts] {
  set m [$inst getMaster]
  set a [expr { double([$m getWidth]) * [$m getHeight] / $dbu / $dbu }]
  if { [$m isBlock] } {
    incr macros
    set area [expr { $area + $a }]
  } elseif { [is_physical_only_master $m] } {
    incr physical
  } else {
    incr cells
    set area [expr { $area + $a }]
  }
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts $s "cells $cells"
puts $s "macros $macros"
puts $s "physical_cells $physical"
puts $s "area_um2 [format %.1f $area]"
puts $s "core_area_um2 [format %.1f $core_area]"
puts $s "utilization_pct [format %.1f [expr { 100.0 * $area / $core_area }]]"

# Signal nets with more than one connection and no routed wire.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $s "signal_nets $nets"
puts $s "unrouted_nets $unrouted"

# Constraint checks: unclocked registers, unconstrained endpoints, inputs without delay,
# combinational loops. Each listed object is one line of the report; the count is the
# number of such lines.
set f [open $rpt w]
puts $f "pnr_sta: $::env(DESIGN_NAME) after routing, propagated clocks, extracted parasitics"
puts $f "\n==== check_setup ===="
close $f
with_output_to_variable chk {
  check_setup -verbose -unconstrained_endpoints -no_input_delay -no_clock -multiple_clock \
    -loops -generated_clocks
}
set f [open $rpt a]
puts $f $chk
close $f
set n_chk 0
foreach line [split $chk "\n"] {
  if { [string trim $line] ne "" && ![string match "Warning:*" $line] } {
    incr n_chk
  }
}
puts $s "check_setup_lines $n_chk"
puts $s "clocks [llength [all_clocks]]"

foreach corner $::env(CORNERS) {
  foreach clk [all_clocks] {
    set name [get_name $clk]
    set line "corner $corner clock $name period [format %.1f [get_property $clk period]]"
    foreach {delay kind} {max setup min hold} {
      set paths [find_timing_paths -path_delay $delay -scenes $corner -to $clk \
        -group_path_count 1 -sort_by_slack]
      if { [llength $paths] == 0 } {
        append line " $kind none 0"
        continue
      }
      set slack [format %.1f [get_property [lindex $paths 0] slack]]
      set n [llength [find_timing_paths -path_delay $delay -scenes $corner -to $clk \
        -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]]
      append line " $kind $slack $n"
      set f [open $rpt a]
      puts $f "\n==== $corner $name: worst $kind path ===="
      close $f
      report_checks -path_delay $delay -scenes $corner -to $clk -format full_clock_expanded \
        -fields {slew cap fanout} -digits 1 >> $rpt
    }
    puts $s $line
  }
}

# Electrical limits of the libraries (slew, capacitance), over all corners.
puts $s "max_slew_violations [sta::max_slew_violation_count]"
puts $s "max_cap_violations [sta::max_capacitance_violation_count]"
puts $s "end"
close $s
