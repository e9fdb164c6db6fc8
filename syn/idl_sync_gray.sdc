# idl_sync_gray.sdc: constraints of idl_sync_gray for the per-unit timing run of make
# synth-unit. Times in picoseconds (ASAP7). Source on the trace clock, destination on the
# core clock (the fastest); the Gray register crosses with the datapath-only bound of one
# destination period of idl_dts.sdc.
set src_period  2500.0  ;# trace clock, 400 MHz
set dst_period  2220.0  ;# core clock, 450 MHz
set io_fraction 0.3     ;# share of the period taken outside the unit at each port

create_clock -name trace_clk -period $src_period [get_ports src_clk_i]
create_clock -name core_clk  -period $dst_period [get_ports dst_clk_i]
set_clock_groups -asynchronous -allow_paths -name idl_async \
  -group [get_clocks trace_clk] -group [get_clocks core_clk]
set_max_delay -ignore_clock_latency -from [get_clocks trace_clk] -to [get_clocks core_clk] \
  $dst_period
set_input_delay  [expr {$src_period * $io_fraction}] -clock trace_clk [get_ports src_bin_i*]
set_output_delay [expr {$dst_period * $io_fraction}] -clock core_clk  [get_ports dst_bin_o*]

# The synchronous resets are buffered only at placement; they are not timed here.
set_false_path -from [get_ports {src_rst_ni dst_rst_ni}]
