# idl_auth.sdc: constraints of idl_auth_flat (idl_auth alone) for the per-unit timing run of
# make synth-unit. Times in picoseconds (ASAP7). System clock and port budget as in
# idl_dts.sdc. The key is static (doc/auth.rst, Ports) but is timed here as a system input
# with the same budget, so the first cycle of a computation meets the clock with any source.
set clk_period  2500.0  ;# system clock, 400 MHz
set io_fraction 0.3     ;# share of the period taken outside the unit at each port

create_clock -name sys_clk -period $clk_period [get_ports clk_i]
set_input_delay  [expr {$clk_period * $io_fraction}] -clock sys_clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_fraction}] -clock sys_clk [all_outputs]

# The synchronous reset fans out to every control register and is buffered only at
# placement; before placement its unbuffered net says nothing, so it is not timed here.
set_false_path -from [get_ports rst_ni]
