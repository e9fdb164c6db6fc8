# idl_tport.sdc: constraints of idl_tport_flat (replicator and trace port) for the per-unit
# timing run of make synth-unit. Times in picoseconds (ASAP7). Trace clock 400 MHz, port
# clock 200 MHz; crossing bound and port budget as in idl_dts.sdc.
set tr_period   2500.0  ;# trace clock, 400 MHz
set tp_period   5000.0  ;# port clock, 200 MHz
set io_fraction 0.3     ;# share of the period taken outside the unit at each port

create_clock -name trace_clk -period $tr_period [get_ports clk_i]
create_clock -name tp_clk    -period $tp_period [get_ports tp_clk_i]

# Asynchronous clocks; -allow_paths keeps the crossings timed under the datapath-only bound.
set_clock_groups -asynchronous -allow_paths -name idl_async \
  -group [get_clocks trace_clk] -group [get_clocks tp_clk]
set cross_bound [expr {min($tr_period, $tp_period)}]
set_max_delay -ignore_clock_latency -from [get_clocks trace_clk] -to [get_clocks tp_clk] \
  $cross_bound
set_max_delay -ignore_clock_latency -from [get_clocks tp_clk] -to [get_clocks trace_clk] \
  $cross_bound

set tp_out [get_ports {tp_idle_o tp_wake_o tp_data_rise_o* tp_data_fall_o* tp_ctl_rise_o \
                       tp_ctl_fall_o tp_clk_en_o}]
set tr_in  [get_ports {fun_valid_i fun_data_i* sram_ready_i mem_ready_i mem_en_i \
                       sram_flush_req_i mem_flush_req_i fun_flush_done_i trig_i reg_*_i*}]
set tr_out [get_ports {fun_ready_o sram_valid_o sram_data_o* mem_valid_o mem_data_o* \
                       mem_marker_o sram_flush_done_o fun_flush_req_o busy_o reg_*_o*}]
set_input_delay  [expr {$tr_period * $io_fraction}] -clock trace_clk $tr_in
set_output_delay [expr {$tr_period * $io_fraction}] -clock trace_clk $tr_out
set_output_delay [expr {$tp_period * $io_fraction}] -clock tp_clk $tp_out

# The synchronous resets fan out to every control register and are buffered only at
# placement; before placement their unbuffered nets say nothing, so they are not timed here.
# The port reset also gates the pins (a quasi-static level).
set_false_path -from [get_ports {rst_ni tp_rst_ni}]
