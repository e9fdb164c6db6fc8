# idl_fifo_funnel.sdc: constraints of idl_fifo_funnel_flat (the FIFOs' read sides on
# idl_funnel) for the per-unit timing run of make synth-unit. Times in picoseconds (ASAP7).
# Clocks, crossing bound and port budget as in idl_dts.sdc.
set wr_period   2220.0  ;# core clock, 450 MHz
set rd_period   2500.0  ;# trace clock, 400 MHz
set io_fraction 0.3     ;# share of the period taken outside the unit at each port

create_clock -name core_clk  -period $wr_period [get_ports core_clk_i]
create_clock -name trace_clk -period $rd_period [get_ports trace_clk_i]

# Asynchronous clocks; -allow_paths keeps the crossings timed against the bound below.
set_clock_groups -asynchronous -allow_paths -name idl_async \
  -group [get_clocks core_clk] -group [get_clocks trace_clk]
set cross_bound [expr {min($wr_period, $rd_period)}]
set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks trace_clk] \
  $cross_bound
set_max_delay -ignore_clock_latency -from [get_clocks trace_clk] -to [get_clocks core_clk] \
  $cross_bound

set wr_in  [get_ports {wr_valid_i* wr_data_i*}]
set wr_out [get_ports {wr_ready_o* wr_count_o*}]
set rd_in  {}
foreach p [all_inputs -no_clocks] {
  if {[lsearch -exact $wr_in $p] < 0} {
    lappend rd_in $p
  }
}
set rd_out {}
foreach p [all_outputs] {
  if {[lsearch -exact $wr_out $p] < 0} {
    lappend rd_out $p
  }
}
set_input_delay  [expr {$wr_period * $io_fraction}] -clock core_clk  $wr_in
set_output_delay [expr {$wr_period * $io_fraction}] -clock core_clk  $wr_out
set_input_delay  [expr {$rd_period * $io_fraction}] -clock trace_clk $rd_in
set_output_delay [expr {$rd_period * $io_fraction}] -clock trace_clk $rd_out

# The synchronous resets are buffered only at placement: not timed here.
set_false_path -from [get_ports {core_rst_ni trace_rst_ni}]
