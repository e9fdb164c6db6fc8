# idl_ts_sync.sdc: constraints of idl_ts_sync for the per-unit timing run of make synth-unit.
# Times in picoseconds (ASAP7). The receiver sits in a core domain, the fastest clock. The
# Gray input comes from the trace domain's Gray register: a crossing with a datapath-only
# bound of one destination period (idl_dts.sdc); here it is an input with no delay budget
# beyond that bound, and the output goes to logic of the same domain.
set clk_period  2220.0  ;# core clock, 450 MHz
set io_fraction 0.3     ;# share of the period taken outside the unit at the output

create_clock -name core_clk -period $clk_period [get_ports clk_i]
set_max_delay -ignore_clock_latency -from [get_ports ts_gray_i*] $clk_period
set_output_delay [expr {$clk_period * $io_fraction}] -clock core_clk [get_ports ts_o*]

# The synchronous reset is buffered only at placement; it is not timed here.
set_false_path -from [get_ports rst_ni]
