# idl_trig.sdc: constraints of idl_trig_flat (idl_trig alone) for the per-unit timing run of
# make synth-unit. Times in picoseconds (ASAP7). Clocks, crossing bound and port budget as
# in idl_dts.sdc: the comparator slices of core i on core_clk_i[i], registers, counters,
# sequencer and system slices on the system clock, the sink trigger on the trace clock.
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
# the datapath-only bound below applies to them: the Gray hit counts and the active flags
# into the system domain, the slice selects into the core domains, the sink trigger toggle,
# and the quasi-static comparator configuration from the system registers to the core
# slices' compare (doc/trig.rst, Configuration crossing: it needs less than one core period).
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

# Ports: the retirement pins and the core hit pulses belong to their core domains; the flat
# port vectors mix the cores' bits, so every core clock constrains all of them (the core
# periods are equal, so this is the same budget, and conservative). Everything else is in
# the system domain except the sink trigger (trace domain).
foreach c $core_clks {
  set_input_delay [expr {$core_period * $io_fraction}] -clock $c -add_delay \
    [get_ports {rt_valid_i* rt_pc_i* rt_itype_i*}]
  set_output_delay [expr {$core_period * $io_fraction}] -clock $c -add_delay \
    [get_ports cmp_hit_core_o*]
}
set sys_in [get_ports {reg_* tap_* ext_trig_i* mon_evt_i*}]
set sys_out [get_ports {reg_ack_o reg_rdata_o* reg_err_o cmp_hit_sys_o* trig_o trig_cause_o*
  seq_chg_o seq_byte_o* state_o*}]
set_input_delay  [expr {$sys_period * $io_fraction}] -clock sys_clk $sys_in
set_output_delay [expr {$sys_period * $io_fraction}] -clock sys_clk $sys_out
set_output_delay [expr {$trace_period * $io_fraction}] -clock trace_clk \
  [get_ports sink_trig_o]

# The synchronous resets fan out to every control register and are buffered only at
# placement; before placement their unbuffered nets say nothing, so they are not timed here.
set_false_path -from [get_ports {sys_rst_ni trace_rst_ni core_rst_ni*}]
# Functional mode: the clock gates are not forced open.
set_case_analysis 0 [get_ports scan_en_i]
# The SoC non-invasive debug enable is asynchronous; it enters only idl_sync_2ff cells.
set_false_path -from [get_ports niden_i]
