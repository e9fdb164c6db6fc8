# idl_pwr.sdc: constraints of idl_pwr_flat (idl_pwr alone) for the per-unit timing run of
# make synth-unit. Times in picoseconds (ASAP7). Clocks, crossing bound and port budget as in
# idl_dts.sdc: the Q-Channel machines on the trace clock, the system stop and frame 7 on the
# system clock (frame 7 and the memory-sink gate behind the system root gate, the on-chip
# sink gate behind the trace root gate), the isolation and root gate of core i on its clock.
set core_period  2220.0  ;# core clock, 450 MHz
set sys_period   2500.0  ;# system clock, 400 MHz
set trace_period 2500.0  ;# trace clock, 400 MHz
set io_fraction  0.3     ;# share of the period taken outside the unit at each port

create_clock -name sys_clk   -period $sys_period   [get_ports sys_clk_i]
create_clock -name trace_clk -period $trace_period [get_ports trace_clk_i]
set core_clks {}
foreach p [get_ports core_clk_i*] {
  set n [regsub -all {[^0-9]} [get_name $p] {}]
  create_clock -name core_clk$n -period $core_period $p
  lappend core_clks core_clk$n
}

# Every clock is asynchronous to the others. -allow_paths keeps the crossings timed, so that
# the datapath-only bound below applies to them: the levels into idl_sync_2ff first flops,
# the Gray counters into the system domain, and the quasi-static PWR_TIMEOUT and PWR_SRC_IDLE
# from frame 7 to the trace-domain compares (doc/pwr.rst, Registers).
set groups [list -group [get_clocks sys_clk] -group [get_clocks trace_clk]]
foreach c $core_clks {
  lappend groups -group [get_clocks $c]
}
set_clock_groups -asynchronous -allow_paths -name idl_async {*}$groups
set cross_bound [expr {min($core_period, $sys_period)}]
set all_clks [concat sys_clk trace_clk $core_clks]
foreach a $all_clks {
  foreach b $all_clks {
    if {$a ne $b} {
      set_max_delay -ignore_clock_latency -from [get_clocks $a] -to [get_clocks $b] \
        $cross_bound
    }
  }
}

# Ports of the trace domain: the funnel's flush interface and status, the sink's wake and
# idle, the Q-Channel accept and deny registers.
set trace_in [get_ports {flush_done_i* src_flush_i* funnel_empty_i sink_idle_i \
  msink_fifo_empty_i sink_wake_i}]
set trace_out [get_ports {flush_req_o* ts_stop_o core_qaccept_no* core_qdeny_o* \
  sys_qaccept_no sys_qdeny_o dap_pwrup_ack_o}]
set_input_delay  [expr {$trace_period * $io_fraction}] -clock trace_clk $trace_in
set_output_delay [expr {$trace_period * $io_fraction}] -clock trace_clk $trace_out

# Ports of the system domain: hub interface, idles, debug access, APB, the AXI master's
# handshakes, frame 7.
set sys_in [get_ports {q_grant_i* q_deny_i* wake_i* ctm_busy_i tap_idle_i* sys_src_idle_i \
  msink_idle_i msink_wake_i dap_access_i apb_psel_i apb_penable_i m_* reg_*}]
set sys_out [get_ports {q_req_o* q_active_o* sys_cg_force_o apb_penable_o reg_ack_o \
  reg_rdata_o* reg_err_o}]
set_input_delay  [expr {$sys_period * $io_fraction}] -clock sys_clk $sys_in
set_output_delay [expr {$sys_period * $io_fraction}] -clock sys_clk $sys_out

# Ports of the core domains: the flat vectors mix the cores' bits, so every core clock
# constrains all of them (equal periods: the same budget, conservative).
foreach c $core_clks {
  set_input_delay [expr {$core_period * $io_fraction}] -clock $c -add_delay \
    [get_ports {rt_valid_i* rc_halted_i* core_idle_i*}]
  set_output_delay [expr {$core_period * $io_fraction}] -clock $c -add_delay \
    [get_ports {rt_valid_o* core_cg_force_o*}]
}

# Asynchronous by specification: the Q-Channel requests, the TCK-domain activity level and the
# power-up request go only into idl_sync_2ff first flops and into the combinational QACTIVE;
# QACTIVE is a level that the SoC's controller synchronizes (doc/pwr.rst, Wake and QACTIVE),
# so it has no capturing clock here.
set_false_path -from [get_ports {core_qreq_ni* sys_qreq_ni jtag_active_i dap_pwrup_i}]
set_false_path -to [get_ports {core_qactive_o* sys_qactive_o}]

# The synchronous resets fan out to every control register and are buffered only at
# placement; before placement their unbuffered nets say nothing, so they are not timed here.
set_false_path -from [get_ports {sys_rst_ni trace_rst_ni core_rst_ni*}]
