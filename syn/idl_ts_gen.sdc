# idl_ts_gen.sdc: constraints of idl_ts_gen_flat for the per-unit timing run of make
# synth-unit. Times in picoseconds (ASAP7). Clock and port budget as in idl_dts.sdc; the link
# inputs are asynchronous (they enter idl_sync_2ff), as in idl_dts.sdc.
set clk_period  2500.0  ;# trace clock, 400 MHz
set io_fraction 0.3     ;# share of the period taken outside the unit at each port

create_clock -name trace_clk -period $clk_period [get_ports clk_i]
set_input_delay  [expr {$clk_period * $io_fraction}] -clock trace_clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_fraction}] -clock trace_clk [all_outputs]
set_false_path -from [get_ports {link_strobe_i link_data_i}]

# The synchronous reset fans out to every control register and is buffered only at
# placement; before placement its unbuffered net says nothing, so it is not timed here.
set_false_path -from [get_ports rst_ni]
