# unit_sta.tcl: per-corner timing figures of one unit after synthesis and after the flow's
# floorplan step (make synth-unit, run through the flow's "run" target so that its variables
# and load_design are in place). SYN_STA_STAGE (synth or floorplan) names the result read;
# the script writes unit_sta_<stage>.rpt and unit_summary_<stage>.txt into the unit's report
# folder. Setup is the figure of record; hold before clock-tree synthesis (ideal clocks) is
# listed for information only.
source $::env(SCRIPTS_DIR)/load.tcl

set rpt_dir $::env(REPORTS_DIR)
set corners $::env(CORNERS)
set stage $::env(SYN_STA_STAGE)
set summary [open $rpt_dir/unit_summary_$stage.txt w]

# State of the RTL copy: commit and the files under rtl/ that differed from it.
set state [string trim [exec cat $::env(SYN_SRC).HEAD]]
set status [string trim [exec cat $::env(SYN_SRC).status]]
if { $status ne "" } {
  set files {}
  foreach line [split $status "\n"] {
    lappend files [lindex $line end]
  }
  append state " with uncommitted changes in: [join $files { }]"
}
puts $summary "unit $::env(DESIGN_NICKNAME) ($::env(DESIGN_NAME)), configuration\
  $::env(FLOW_VARIANT), parameters {$::env(VERILOG_TOP_PARAMS)}"
puts $summary "rtl state: $state"

# Worst path of one corner and delay type (extra: further find_timing_paths options):
# slack, start point, end point.
proc worst_path { corner delay { extra {} } } {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
    -sort_by_slack {*}$extra]
  if { [llength $paths] == 0 } {
    return [list "none" "-" "-"]
  }
  set p [lindex $paths 0]
  set slack [format "%.1f" [get_property $p slack]]
  set from [get_full_name [get_property $p startpoint]]
  set to [get_full_name [get_property $p endpoint]]
  return [list $slack $from $to]
}

# Path classes by start and end: flip-flops, ports, and the clock-gate latches (the enable
# input of idl_clk_gate, which may borrow up to half a period from the latch).
proc path_classes { } {
  set ff_ck [all_registers -edge_triggered -clock_pins]
  set ff_d [all_registers -edge_triggered -data_pins]
  set in [all_inputs -no_clocks]
  set out [all_outputs]
  set classes [list \
    "register to register" [list -from $ff_ck -to $ff_d] \
    "input to register" [list -from $in -to $ff_d] \
    "register to output" [list -from $ff_ck -to $out] \
    "input to output" [list -from $in -to $out]]
  set latch_d [all_registers -level_sensitive -data_pins]
  if { [llength $latch_d] != 0 } {
    lappend classes "to clock-gate latch" [list -to $latch_d]
  }
  return $classes
}

# Number of endpoints with negative slack in one corner.
proc violators { corner delay } {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0]
  return [llength $paths]
}

proc report_stage { stage design sdc summary corners rpt_dir } {
  load_design $design $sdc
  set rpt $rpt_dir/unit_sta_$stage.rpt
  set f [open $rpt w]
  puts $f "unit_sta: $stage ($design with $sdc)"
  close $f
  report_design_area >> $rpt
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set area 0.0
  set cells 0
  # Logic cells only: the tap cells that the floorplan step inserts are left out.
  foreach inst [$block getInsts] {
    set m [$inst getMaster]
    if { [$m getType] ne "CORE" } {
      continue
    }
    set area [expr { $area + double([$m getWidth]) * [$m getHeight] / $dbu / $dbu }]
    incr cells
  }
  set area [format "%.1f" $area]
  puts $summary "$stage: $cells cells, area $area um^2"
  foreach corner $corners {
    foreach delay {max min} {
      lassign [worst_path $corner $delay] slack from to
      set n [violators $corner $delay]
      set kind [expr { $delay eq "max" ? "setup" : "hold (ideal clock)" }]
      puts $summary "  $corner $kind: worst slack $slack ps, $n violating endpoints"
      if { $delay eq "max" } {
        puts $summary "    from $from"
        puts $summary "    to   $to"
        foreach {name sel} [path_classes] {
          lassign [worst_path $corner max $sel] slack from to
          puts $summary "    $name: worst slack $slack ps"
          if { $slack ne "none" } {
            puts $summary "      from $from"
            puts $summary "      to   $to"
          }
        }
      }
      set f [open $rpt a]
      puts $f "\n==== $corner $kind: worst path ===="
      close $f
      report_checks -path_delay $delay -scenes $corner -format full_clock_expanded \
        -fields {slew cap fanout} -digits 1 >> $rpt
      if { $delay eq "max" } {
        set f [open $rpt a]
        puts $f "\n==== $corner $kind: worst register-to-register path ===="
        close $f
        report_checks -path_delay max -scenes $corner \
          -from [all_registers -edge_triggered -clock_pins] \
          -to [all_registers -edge_triggered -data_pins] -format full_clock_expanded \
          -fields {slew cap fanout} -digits 1 >> $rpt
      }
      set f [open $rpt a]
      puts $f "\n==== $corner $kind: 30 worst endpoints ===="
      close $f
      report_checks -path_delay $delay -scenes $corner -group_path_count 30 \
        -endpoint_path_count 1 -format end -digits 1 >> $rpt
    }
  }
}

if { $stage eq "synth" } {
  report_stage synth 1_synth.odb 1_synth.sdc $summary $corners $rpt_dir
} else {
  report_stage floorplan 2_floorplan.odb 2_floorplan.sdc $summary $corners $rpt_dir
}
close $summary
