# idl_dts.sdc: functional-mode timing constraints of idl_dts and of every unit top that the
# flows read (make synth, make synth-unit, make pnr), in OpenSTA syntax on ASAP7 (ps, fF).
# The file constrains the clocks and ports that exist in the design being read: a clock is
# created only where its port exists, and every other port gets the delay of its domain,
# found from its name by the rules below. doc/synthesis.rst gives the reason of each number.

# ---- domains ------------------------------------------------------------------------------
# Period (ps) of each clock domain.
array set idl_period {core 2220.0 sys 2500.0 trace 2500.0 tck 20000.0 tp 5000.0}
# Setup uncertainty: period jitter of the clock source plus a margin for on-chip variation,
# which the flow does not derate. Hold: the variation margin only (same edge, no jitter).
array set idl_unc_setup {core 80.0 sys 80.0 trace 80.0 tck 500.0 tp 100.0}
set idl_unc_hold 20.0
# Clock transition at the sinks before clock-tree synthesis (ideal clocks only; the tree's
# own slews replace it once the clocks are propagated).
set idl_clk_transition 50.0
# Every input is driven by a mid-size buffer of the library; every output drives this load.
set idl_drive_cell BUFx2_ASAP7_75t_R
set idl_drive_pin Y
set idl_out_load 4.0
# External budget: logic and wires outside the block take at most this fraction of the
# period of the port's clock, on inputs and on outputs; the block meets the rest.
set io_fraction 0.3

set idl_design [current_design]

# Clock ports by name and their domain. A port with a generic name (clk_i, wr_clk_i, ...)
# takes its domain from the table of the unit top below.
array set idl_clock_port_domain {
  core_clk_i core sys_clk_i sys trace_clk_i trace jtag_tck_i tck tck_i tck tp_clk_i tp
}
# Unit tops: domain of their generic clock ports, then ordered port rules {pattern kind}.
# A kind is a domain, "slow:<domain>" (a configuration input held steady while the logic it
# feeds is in use: no input delay, a one-period datapath bound) or "cross:<domain>" (an
# asynchronous bus into a synchronizer of <domain>: a nominal input delay of 0 so that no port
# is left unconstrained, a one-period datapath bound, and no hold check, as the bus has no
# timing relation to the clock).
array set idl_unit_clocks {
  idl_ite_flat {clk_i core}        idl_pktz_flat {clk_i core}
  idl_funnel_flat {clk_i trace}    idl_sink_sram_flat {clk_i trace}
  idl_sink_mem_flat {clk_i sys}    idl_axi_tracker_flat {clk_i sys}
  idl_pmu_flat {clk_i sys}         idl_bte_flat {clk_i sys}
  idl_ctm_flat {clk_i sys}         idl_runctl {clk_i core}
  idl_trig_cmp {clk_i core}        idl_ts_sync {clk_i core}
  idl_fifo_async_flat {wr_clk_i core rd_clk_i trace}
  idl_sync_gray {src_clk_i trace dst_clk_i core}
  idl_core_dom {clk_i core sys_gclk_i sys trace_gclk_i trace}
  idl_tap_dom {clk_i sys}
  idl_trace_dom {
    trace_gclk_i trace sink_gclk_i trace sys_gclk_i sys tp_rgclk_i tp tp_gclk_i tp
  }
  idl_msink_dom {clk_i sys}
  idl_dbg_dom {sys_gclk_i sys}
  idl_auth_flat {clk_i sys}        idl_ts_gen_flat {clk_i trace}
  idl_tport_flat {clk_i trace}
}
array set idl_unit_rules {
  idl_fifo_funnel_flat {wr_* core * trace}
  idl_jtag_flat {tms_i tck tdi_i tck tdo_o tck tdo_oe_o tck active_o tck}
  idl_runctl {hit_o* sys}
  idl_trig_flat {cmp_hit_sys_o* sys cmp_hit_core_o* core sink_trig_o trace}
  idl_trig_cmp {sel_i slow:core cfg_i* slow:core}
  idl_ts_sync {ts_gray_i* cross:core ts_jump_i cross:core}
  idl_core_dom {
    cmd_* sys hit_o* sys evt_* sys status_o* sys seq_state_i* sys ts_gray_i* trace flush_* trace
    fifo_* trace
  }
  idl_tap_dom {flush_* trace fifo_* trace}
  idl_trace_dom {
    msink_valid_o sys msink_ready_i sys msink_data_o* sys msink_marker_o* sys
    msink_capture_i sys msink_flush_req_i sys
  }
  idl_ctrl_dom {
    core_reg_* core rc_cmd_* sys rc_hit_i* sys rc_evt_* sys rc_status_i* sys
    cmp_hit_core_o* core core_cg_force_o* core core_idle_i* core
    treg_* trace ts_gray_i* trace ts_stop_o trace pwr_flush_* trace src_flush_* trace
    funnel_empty_i trace funnel_tail_i* trace funnel_usable_i* trace core_q_off_o* trace
    sink_idle_i trace sink_wake_i trace sink_thresh_i trace
    sink_trig_o trace msink_fifo_empty_i trace sys_fifo_* trace
  }
  idl_pwr_flat {
    flush_done_i* trace src_flush_i* trace funnel_empty_i trace funnel_tail_i* trace
    funnel_usable_i* trace core_q_off_o* trace sink_idle_i trace
    msink_fifo_empty_i trace sink_wake_i trace flush_req_o* trace ts_stop_o trace
    core_idle_i* core rt_valid_o* core core_cg_force_o* core
  }
}
# Rules of every design, after the unit's own: first match wins. The synchronous reset of a
# domain is on that domain; the Q-Channel handshake outputs come from the power controller's
# channel registers on the trace clock. Ports of a clock with a prefix (wr_clk_i: wr_*)
# follow that clock. The rest go to the unit's default domain (idl_unit_default), else to
# the system clock, or to the only clock of a single-clock design.
set idl_common_rules {
  core_rst_ni* core sys_rst_ni sys trace_rst_ni trace *_qaccept_no* trace *_qdeny_o* trace
  rt_* core rc_* core cmp_hit_* core jtag_* tck tp_* tp ts_link_* trace
}
array set idl_unit_default {idl_core_dom core idl_trace_dom trace idl_tport_flat trace}

# Asynchronous inputs: false paths (they still get a nominal delay so that no port is left
# unconstrained). The subsystem reset rst_ni and the test reset jtag_trst_ni of the designs
# that hold their reset synchronizers (idl_rst_sync) assert asynchronously at its flops and
# are released through it; Q-Channel requests enter a two-flop synchronizer; the debug
# port's active level enters the power controller through one. The follower side of the
# cross-die timestamp link is sampled by its own synchronizer; the authentication levels
# and the device key of the debug unlock are static (set by the SoC at reset).
set idl_async_in {
  core_qreq_ni* sys_qreq_ni ts_link_strobe_i ts_link_data_i* auth_dbgen_i auth_niden_i
  auth_required_i auth_key_i*
}
set idl_async_reset_designs {idl_dts idl_core_dom idl_dbg_dom idl_sys_dom idl_trace_dom}
set idl_async_resets {rst_ni jtag_trst_ni}
array set idl_unit_async_in {idl_pwr_flat {jtag_active_i} idl_ctrl_dom {jtag_active_i}}
# Q-Channel QACTIVE outputs: asynchronous by the protocol (the receiving controller
# synchronizes them), so false paths; they still get a nominal output delay.
set idl_async_out {*_qactive_o*}
# Gated clocks that leave a unit (the root gates of the power controller): a clock, not data;
# its arrival is the insertion delay of the clock tree, which the integration balances with
# the tree of the unit it feeds. False paths, with a nominal delay like every output.
lappend idl_async_out *_gclk_o*
# Every other reset input (*rst_ni) of a unit is a synchronous reset from a synchronizer
# outside it and is timed like any input of its domain once it is buffered: in make pnr,
# which sets IDL_TIME_SYNC_RESETS. Before placement (make synth-unit) its net is unbuffered
# (thousands of loads on one driver) and says nothing, so there it is a false path.
set idl_time_sync_resets [expr {[info exists ::env(IDL_TIME_SYNC_RESETS)] && \
  $::env(IDL_TIME_SYNC_RESETS) eq "1"}]

# Pairs of domains with crossings (through the common cells only). A crossing between any
# other pair has no exception and is timed as an ordinary path, so it shows as a violation.
# tck and trace: the TAP's activity flag and the debugger's power-up request into the power
# controller's always-on part (trace clock), and its acknowledge back into TCK.
set idl_cross_pairs {core trace  sys core  sys trace  sys tck  tck trace  trace tp  sys tp}

# ---- port helpers -------------------------------------------------------------------------
# Base name of a port bit: "rt_pc_i[3]" gives rt_pc_i.
proc idl_base {p} {
  regsub {\[\d+\]$} [get_full_name $p] {} n
  return $n
}
# Bit index of a port bit (0 for a scalar port).
proc idl_index {p} {
  if {[regexp {\[(\d+)\]$} [get_full_name $p] -> i]} {
    return $i
  }
  return 0
}
# Bits of the port called name: its scalar, or name[0], name[1], ... (a pattern such as
# "clk_i[*]" on a scalar port stops OpenSTA, so the bits are found by name).
proc idl_bits {name} {
  set l {}
  foreach p [get_ports -quiet "${name}*"] {
    if {[regexp "^${name}(\\\[\\d+\\\])?\$" [get_full_name $p]]} {
      lappend l $p
    }
  }
  return $l
}
# Number of bits of the port called name (a scalar counts 1).
proc idl_width {name} {
  return [llength [idl_bits $name]]
}
proc idl_match {name patterns} {
  foreach pat $patterns {
    if {[string match $pat $name]} {
      return 1
    }
  }
  return 0
}

# ---- clocks -------------------------------------------------------------------------------
# Clock table: name -> domain and group. Every scalar clock port of one domain belongs to one
# group (a root clock and its gated copies, synchronous to each other); each bit of a clock
# bus is a group of its own (one core each). idl_group_ref gives the clock that the port
# delays of a group refer to: the canonical port's, where the unit has it.
array unset idl_clk_domain
array unset idl_clk_group
array unset idl_group_ref
set idl_clk_bits {}
set idl_clock_prefix {}
set unit_clocks [expr {[info exists idl_unit_clocks($idl_design)] ? \
  $idl_unit_clocks($idl_design) : {}}]
set clock_ports {}
foreach {cport dom} [array get idl_clock_port_domain] {
  lappend clock_ports [list 0 $cport $dom]
}
foreach {cport dom} $unit_clocks {
  lappend clock_ports [list 1 $cport $dom]
}
proc idl_add_clock {name dom group port} {
  create_clock -name $name -period $::idl_period($dom) [get_ports $port]
  set ::idl_clk_domain($name) $dom
  set ::idl_clk_group($name) $group
  if {![info exists ::idl_group_ref($group)]} {
    set ::idl_group_ref($group) $name
  }
  lappend ::idl_clk_bits $port
}
foreach entry [lsort -integer -index 0 $clock_ports] {
  lassign $entry generic cport dom
  set w [idl_width $cport]
  if {$w == 0} {
    continue
  }
  # A generic clock port with a prefix (wr_clk_i) lends that prefix to its ports.
  if {$generic && [regexp {^(\w+_)clk_i$} $cport -> pre]} {
    lappend idl_clock_prefix "${pre}*" $dom
  }
  set base [expr {$dom eq "tck" ? "tck" : "${dom}_clk"}]
  if {[llength [get_ports -quiet $cport]] == 1 && ![regexp {\]$} \
      [get_full_name [lindex [idl_bits $cport] 0]]]} {
    # A scalar clock port: the domain's name, or a second one named after its port.
    set name $base
    if {[info exists idl_clk_domain($name)]} {
      regsub {_i$} $cport {} name
      if {[info exists idl_clk_domain($name)]} {
        set name "${name}_2"
      }
    }
    idl_add_clock $name $dom $dom $cport
  } else {
    for {set i 0} {$i < $w} {incr i} {
      idl_add_clock ${base}_$i $dom ${dom}_$i "${cport}\[$i\]"
    }
  }
}
if {[array size idl_clk_domain] == 0} {
  error "idl_dts.sdc: no clock port found in $idl_design"
}
# Reference clocks of one domain, one per group in index order (one per core).
proc idl_domain_clocks {dom} {
  set l {}
  foreach g [lsort -dictionary [array names ::idl_group_ref]] {
    set c $::idl_group_ref($g)
    if {$::idl_clk_domain($c) eq $dom} {
      lappend l $c
    }
  }
  return $l
}
# Every clock of one group.
proc idl_group_clocks {g} {
  set l {}
  foreach c [lsort [array names ::idl_clk_group]] {
    if {$::idl_clk_group($c) eq $g} {
      lappend l $c
    }
  }
  return $l
}
set idl_domains [lsort -unique [lmap c [array names idl_clk_domain] {set idl_clk_domain($c)}]]

foreach c [array names idl_clk_domain] {
  set d $idl_clk_domain($c)
  set_clock_uncertainty -setup $idl_unc_setup($d) [get_clocks $c]
  set_clock_uncertainty -hold $idl_unc_hold [get_clocks $c]
  set_clock_transition $idl_clk_transition [get_clocks $c]
}

# ---- clock-domain crossings ---------------------------------------------------------------
# Every clock is asynchronous to every other, the core clocks among themselves too.
# -allow_paths keeps the crossing paths timed so that the max-delay exceptions below apply
# (a plain asynchronous group would make them false paths); a crossing without an exception
# is then timed as an ordinary path and shows up as a violation instead of passing unseen.
set idl_groups [lsort -dictionary [array names idl_group_ref]]
if {[llength $idl_groups] > 1} {
  set group_args {}
  foreach g $idl_groups {
    lappend group_args -group [get_clocks [idl_group_clocks $g]]
  }
  set_clock_groups -asynchronous -allow_paths -name idl_async {*}$group_args
}
# Hold between two asynchronous groups has no fixed pair of edges to compare: with
# -allow_paths it would be checked at coincident edges plus the whole latency of each tree,
# which no real crossing has. A synchronizer's first flop resolves whatever it samples, so
# hold is waived on every path between two groups; setup keeps the bounds below.
foreach ga $idl_groups {
  foreach gb $idl_groups {
    if {$ga ne $gb} {
      set_false_path -hold -from [get_clocks [idl_group_clocks $ga]] \
        -to [get_clocks [idl_group_clocks $gb]]
    }
  }
}
# Each crossing gets a datapath-only bound (clock latency ignored: OpenSTA's form of
# -datapath_only) of the shorter of the two periods, at most one source period: a Gray bus
# whose bits arrive within one source period is never sampled with two changes mixed (the
# bound also limits the bit-to-bit skew); a handshake payload is stable for two destination
# cycles before it is sampled; a synchronizer input keeps the resolution time of its flop.
foreach {a b} $idl_cross_pairs {
  set bound [expr {min($idl_period($a), $idl_period($b))}]
  foreach ga $idl_groups {
    foreach gb $idl_groups {
      set da $idl_clk_domain($idl_group_ref($ga))
      set db $idl_clk_domain($idl_group_ref($gb))
      if {!(($da eq $a && $db eq $b) || ($da eq $b && $db eq $a))} {
        continue
      }
      set_max_delay -ignore_clock_latency -from [get_clocks [idl_group_clocks $ga]] \
        -to [get_clocks [idl_group_clocks $gb]] $bound
    }
  }
}

# ---- functional mode ----------------------------------------------------------------------
# Scan enable and test mode are held low: these are functional-mode constraints only. No
# test-mode (scan shift, reset-synchronizer bypass) constraint set exists.
foreach p {dft_scan_en_i dft_test_mode_i scan_en_i} {
  if {[llength [get_ports -quiet $p]] != 0} {
    set_case_analysis 0 [get_ports $p]
  }
}

# ---- port delays --------------------------------------------------------------------------
set rules [concat \
  [expr {[info exists idl_unit_rules($idl_design)] ? $idl_unit_rules($idl_design) : {}}] \
  $idl_common_rules $idl_clock_prefix]
if {[info exists idl_unit_default($idl_design)]} {
  set default_dom $idl_unit_default($idl_design)
} elseif {[llength $idl_domains] == 1} {
  set default_dom [lindex $idl_domains 0]
} elseif {[lsearch -exact $idl_domains sys] >= 0} {
  set default_dom sys
} else {
  set default_dom ""
}
set async_in [concat $idl_async_in \
  [expr {[info exists idl_unit_async_in($idl_design)] ? $idl_unit_async_in($idl_design) : {}}]]
if {[lsearch -exact $idl_async_reset_designs $idl_design] >= 0} {
  set async_in [concat $async_in $idl_async_resets]
}
if {!$idl_time_sync_resets} {
  lappend async_in *rst_ni
}
set async_out $idl_async_out

# Kind of a port: the first matching rule whose domain has a clock here, else the default.
proc idl_kind {name rules default_dom} {
  foreach {pat kind} $rules {
    set dom [lindex [split $kind :] end]
    if {[string match $pat $name] && [llength [idl_domain_clocks $dom]] != 0} {
      return $kind
    }
  }
  return $default_dom
}
# Clock of a port bit in domain dom: with N clocks in the domain (N cores), a port of width
# W splits into N slices of W / N bits, slice i on clock i.
proc idl_bit_clock {p dom} {
  set clks [idl_domain_clocks $dom]
  set n [llength $clks]
  if {$n == 1} {
    return [lindex $clks 0]
  }
  set name [idl_base $p]
  set w [idl_width $name]
  if {$w % $n != 0} {
    error "idl_dts.sdc: port $name ($w bits) does not split over the $n clocks of $dom"
  }
  return [lindex $clks [expr {[idl_index $p] / ($w / $n)}]]
}

set unmatched {}
foreach p [concat [all_inputs] [all_outputs]] {
  set full [get_full_name $p]
  if {[lsearch -exact $idl_clk_bits $full] >= 0} {
    continue
  }
  set name [idl_base $p]
  set is_in [expr {[get_property $p direction] eq "input"}]
  set kind [idl_kind $name $rules $default_dom]
  if {$kind eq ""} {
    lappend unmatched $full
    continue
  }
  set dom [lindex [split $kind :] end]
  set clk [idl_bit_clock $p $dom]
  set per $idl_period($dom)
  if {$is_in} {
    set_driving_cell -lib_cell $idl_drive_cell -pin $idl_drive_pin $p
  } else {
    set_load $idl_out_load $p
  }
  switch -glob -- $kind {
    slow:* {
      set_input_delay 0.0 -clock $clk $p
      set_max_delay -ignore_clock_latency $per -from $p
    }
    cross:* {
      set_input_delay 0.0 -clock $clk $p
      set_max_delay -ignore_clock_latency $per -from $p
      set_false_path -hold -from $p
    }
    default {
      if {$is_in} {
        set_input_delay [expr {$per * $io_fraction}] -clock $clk $p
      } else {
        set_output_delay [expr {$per * $io_fraction}] -clock $clk $p
      }
    }
  }
  if {$is_in && [idl_match $name $async_in]} {
    set_false_path -from $p
  }
  if {!$is_in && [idl_match $name $async_out]} {
    set_false_path -to $p
  }
}
if {[llength $unmatched] != 0} {
  error "idl_dts.sdc: no domain for ports of $idl_design: [lrange $unmatched 0 20]"
}
