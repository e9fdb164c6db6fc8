# idl_fifo_async.sdc: constraints of idl_fifo_async_flat (idl_fifo_async alone) for the
# per-unit timing run of make synth-unit. Times in picoseconds (ASAP7). Clocks, crossing
# bound and port budget as in idl_dts.sdc: write side on the core clock, read side on the
# trace clock.
set wr_period   2220.0  ;# core clock, 450 MHz
set rd_period   2500.0  ;# trace clock, 400 MHz
set io_fraction 0.3     ;# share of the period taken outside the unit at each port

create_clock -name core_clk  -period $wr_period [get_ports wr_clk_i]
create_clock -name trace_clk -period $rd_period [get_ports rd_clk_i]

# The clocks are asynchronous. -allow_paths keeps the crossing paths timed, so that the
# datapath-only bound below applies to them (the Gray pointers into the first synchronizer
# flop, the storage read into the trace domain); a crossing without it would show up as an
# ordinary path and fail, rather than pass unnoticed.
set_clock_groups -asynchronous -allow_paths -name idl_async \
  -group [get_clocks core_clk] -group [get_clocks trace_clk]
set cross_bound [expr {min($wr_period, $rd_period)}]
set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks trace_clk] \
  $cross_bound
set_max_delay -ignore_clock_latency -from [get_clocks trace_clk] -to [get_clocks core_clk] \
  $cross_bound

set wr_in  [get_ports {wr_valid_i wr_data_i*}]
set wr_out [get_ports {wr_ready_o wr_count_o*}]
set rd_in  [get_ports {rd_ready_i}]
set rd_out [get_ports {rd_valid_o rd_data_o* rd_count_o*}]
set_input_delay  [expr {$wr_period * $io_fraction}] -clock core_clk  $wr_in
set_output_delay [expr {$wr_period * $io_fraction}] -clock core_clk  $wr_out
set_input_delay  [expr {$rd_period * $io_fraction}] -clock trace_clk $rd_in
set_output_delay [expr {$rd_period * $io_fraction}] -clock trace_clk $rd_out

# The synchronous resets fan out to every control register and are buffered only at
# placement; before placement their unbuffered nets say nothing, so they are not timed here.
set_false_path -from [get_ports {wr_rst_ni rd_rst_ni}]
