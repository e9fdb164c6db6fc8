# idl_dts.sdc: functional-mode timing constraints of idl_dts (OpenSTA syntax, ASAP7).
# Times are in picoseconds, the time unit of the ASAP7 libraries. The file reads the number
# of cores and retirement slots from the netlist's ports, so one file serves every
# configuration. doc/synthesis.rst gives the assumptions behind each number.

# ---- clocks ------------------------------------------------------------------------------
set core_period  2220.0   ;# core clocks, 450 MHz
set sys_period   2500.0   ;# system bus clock, 400 MHz
set trace_period 2500.0   ;# trace clock, 400 MHz
set tck_period   20000.0  ;# JTAG TCK, 50 MHz
set tp_period    5000.0   ;# trace port clock, 200 MHz

# External budget: logic and wires outside the block take at most this fraction of the
# period of the port's clock, on inputs and on outputs; the block meets the rest.
set io_fraction 0.3

# Bit b of port name: a one-bit port appears as a scalar in the netlist.
proc idl_port_bit {name b} {
  set p [get_ports -quiet "${name}\[$b\]"]
  if {[llength $p] == 0 && $b == 0} {
    set p [get_ports -quiet $name]
  }
  return $p
}

# Number of bits of port name in the netlist (a scalar port counts 1).
proc idl_port_width {name} {
  if {[llength [get_ports -quiet "${name}\[0\]"]] == 0} {
    return [llength [get_ports -quiet $name]]
  }
  set w 0
  while {[llength [get_ports -quiet "${name}\[$w\]"]] != 0} {
    incr w
  }
  return $w
}

# Bits lo..hi of port name.
proc idl_port_bits {name lo hi} {
  set bits {}
  for {set b $lo} {$b <= $hi} {incr b} {
    set bits [concat $bits [idl_port_bit $name $b]]
  }
  return $bits
}

set num_cores [idl_port_width core_clk_i]
set core_clocks {}
for {set i 0} {$i < $num_cores} {incr i} {
  create_clock -name core_clk_$i -period $core_period [idl_port_bit core_clk_i $i]
  lappend core_clocks core_clk_$i
}
create_clock -name sys_clk   -period $sys_period   [get_ports sys_clk_i]
create_clock -name trace_clk -period $trace_period [get_ports trace_clk_i]
create_clock -name tck       -period $tck_period   [get_ports jtag_tck_i]
create_clock -name tp_clk    -period $tp_period    [get_ports tp_clk_i]

# ---- clock-domain crossings --------------------------------------------------------------
# Every clock is asynchronous to every other, including the core clocks to each other.
# -allow_paths keeps the crossing paths timed so that the max-delay exceptions below apply
# (a plain asynchronous group would turn them into false paths and override them); any
# crossing left without an exception is then timed as an ordinary path and shows up as a
# violation instead of passing unnoticed.
set group_args {}
foreach c $core_clocks {
  lappend group_args -group [get_clocks $c]
}
set_clock_groups -asynchronous -allow_paths -name idl_async \
  {*}$group_args -group [get_clocks sys_clk] -group [get_clocks trace_clk] \
  -group [get_clocks tck] -group [get_clocks tp_clk]

# All crossings go through the common cells: Gray pointers and the Gray timestamp into the
# first flop of idl_sync_2ff, single-bit levels and toggles into idl_sync_2ff, and payloads
# held stable by a handshake (idl_cdc_req_ack request and response registers, the
# idl_fifo_async storage read through rd_data_o). Each crossing gets a datapath-only bound
# (clock latency ignored: OpenSTA's form of -datapath_only) of the shorter of the two
# periods, which is at most one source period. Reasons: a Gray bus whose bits arrive within
# one source period is never sampled with two changes mixed (the bound also limits the
# bit-to-bit skew); a payload is stable for two destination cycles before it is sampled;
# a synchronizer input needs a bounded path so that its resolution time is not eaten by wire.
proc idl_cross {from_clk from_period to_clk to_period} {
  set bound [expr {min($from_period, $to_period)}]
  set_max_delay -ignore_clock_latency -from [get_clocks $from_clk] -to [get_clocks $to_clk] \
    $bound
}
foreach c $core_clocks {
  idl_cross $c $core_period trace_clk $trace_period  ;# FIFO words, Gray pointer, flush ack
  idl_cross trace_clk $trace_period $c $core_period  ;# timestamp, FIFO pointer, flush
  idl_cross sys_clk $sys_period $c $core_period      ;# register bridge request
  idl_cross $c $core_period sys_clk $sys_period      ;# register bridge response
}
idl_cross sys_clk $sys_period trace_clk $trace_period  ;# register bridge request
idl_cross trace_clk $trace_period sys_clk $sys_period  ;# bridge response, sink threshold, lock loss
idl_cross sys_clk $sys_period tck $tck_period          ;# debug-access response, ack
idl_cross tck $tck_period sys_clk $sys_period          ;# debug-access request
idl_cross tck $tck_period trace_clk $trace_period      ;# TAP activity, power-up request
idl_cross trace_clk $trace_period tck $tck_period      ;# power-up acknowledge
idl_cross trace_clk $trace_period tp_clk $tp_period    ;# port FIFO, enable, trigger, stop
idl_cross tp_clk $tp_period trace_clk $trace_period    ;# FIFO pointer, status snapshot
idl_cross sys_clk $sys_period tp_clk $tp_period        ;# idle-gate policy and idle count

# ---- resets and DFT ----------------------------------------------------------------------
# rst_ni asserts asynchronously at the idl_rst_sync flops and is released through their
# two-flop synchronizer, so no timing relation to any clock exists; recovery and removal on
# those flops are checked by the library arcs. jtag_trst_ni resets the TCK domain through
# its own idl_rst_sync in the same way, and also forces jtag_tdo_oe_o low directly.
set_false_path -from [get_ports rst_ni]
set_false_path -from [get_ports jtag_trst_ni]

# These constraints are for functional mode: scan enable and test mode are held low. Scan
# shift and the reset bypass are timed in a separate test-mode constraint set.
set_case_analysis 0 [get_ports dft_scan_en_i]
set_case_analysis 0 [get_ports dft_test_mode_i]

# ---- port delays -------------------------------------------------------------------------
proc idl_in {clk period ports} {
  if {[llength $ports] != 0} {
    set_input_delay [expr {$period * $::io_fraction}] -clock [get_clocks $clk] $ports
  }
}
proc idl_out {clk period ports} {
  if {[llength $ports] != 0} {
    set_output_delay [expr {$period * $::io_fraction}] -clock [get_clocks $clk] $ports
  }
}

# Core i: the retirement slots and the run-control handshake of core i.
set rt_slots [expr {[idl_port_width rt_valid_i] / $num_cores}]
set rt_fields {rt_valid_i 1 rt_pc_i 64 rt_itype_i 3 rt_priv_i 2 rt_cause_i 8 \
               rt_mem_valid_i 1 rt_mem_store_i 1 rt_mem_size_i 2 rt_mem_addr_i 64}
for {set i 0} {$i < $num_cores} {incr i} {
  foreach {name bits} $rt_fields {
    set w [expr {$rt_slots * $bits}]
    idl_in core_clk_$i $core_period [idl_port_bits $name [expr {$i * $w}] \
                                       [expr {($i + 1) * $w - 1}]]
  }
  foreach name {rc_halted_i rc_running_i} {
    idl_in core_clk_$i $core_period [idl_port_bit $name $i]
  }
  foreach name {rc_halt_req_o rc_resume_req_o rc_step_o} {
    idl_out core_clk_$i $core_period [idl_port_bit $name $i]
  }
}

# JTAG: TMS and TDI are sampled on the rising edge of TCK; TDO changes on the falling edge
# and is sampled by the debugger on the next rising edge.
idl_in tck $tck_period [get_ports {jtag_tms_i jtag_tdi_i jtag_trst_ni}]
set_output_delay [expr {$tck_period * $io_fraction}] -clock [get_clocks tck] \
  [get_ports {jtag_tdo_o jtag_tdo_oe_o}]

# System domain: every other port. The Q-Channel requests are asynchronous (synchronized
# inside by idl_sync_2ff) and rst_ni is asynchronous; they get a nominal input delay and a
# false path, so no port is left unconstrained.
set core_port_re {^(rt_(valid|pc|itype|priv|cause|mem_\w+)_i|rc_\w+)(\[\d+\])?$}
set skip_in_re {^(core_clk_i|sys_clk_i|trace_clk_i|tp_clk_i|jtag_\w+)(\[\d+\])?$}
set sys_in {}
foreach p [all_inputs] {
  set n [get_full_name $p]
  if {![regexp $core_port_re $n] && ![regexp $skip_in_re $n]} {
    lappend sys_in $p
  }
}
idl_in sys_clk $sys_period $sys_in
set sys_out {}
foreach p [all_outputs] {
  set n [get_full_name $p]
  if {![regexp $core_port_re $n] && ![regexp {^(jtag_|tp_|ts_link_)} $n]} {
    lappend sys_out $p
  }
}
idl_out sys_clk $sys_period $sys_out

# The Q-Channel requests are asynchronous levels into a two-flop synchronizer.
set_false_path -from [get_ports {core_qreq_ni* sys_qreq_ni}]

# Trace port outputs (tp_clk) and the timestamp link's leader outputs (trace domain).
idl_out tp_clk $tp_period [get_ports {tp_data_rise_o* tp_data_fall_o* tp_ctl_rise_o \
                                      tp_ctl_fall_o tp_clk_en_o}]
idl_out trace_clk $trace_period [get_ports {ts_link_strobe_o ts_link_data_o}]

# Asynchronous inputs: the timestamp link's follower side, the authentication levels and the
# static device key (in the system group above, with a false path).
set_false_path -from [get_ports {ts_link_strobe_i ts_link_data_i auth_dbgen_i auth_niden_i \
                                 auth_required_i auth_key_i*}]
