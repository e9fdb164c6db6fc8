# idl_trig_cmp.sdc: constraints of one core-domain comparator slice (idl_trig_cmp alone) for
# the per-unit timing run of make synth-unit. Times in picoseconds (ASAP7).
set clk_period  2220.0  ;# core clock, 450 MHz
set io_fraction 0.3     ;# share of the period taken outside the unit at each port

create_clock -name core_clk -period $clk_period [get_ports clk_i]

# The lane valid bits come from the core's pins, the lane values from the input register that
# the core's eight slices share (idl_trig_in_reg, same clock; its fan-out to the eight slices
# is outside this run): both take the usual port budget, conservatively for the values.
set_input_delay  [expr {$clk_period * $io_fraction}] -clock core_clk \
  [get_ports {lane_valid_i* in_value_i*}]
set_output_delay [expr {$clk_period * $io_fraction}] -clock core_clk [all_outputs]

# sel_i comes from a system-domain register into the slice's two-flop synchronizer: an
# asynchronous crossing, bounded by one core period (datapath only).
set_input_delay 0.0 -clock core_clk [get_ports sel_i]
set_max_delay -ignore_clock_latency $clk_period -from [get_ports sel_i]

# cfg_i is the comparator's quasi-static configuration from system-domain registers: it is
# locked while the slice runs and changes at least two core cycles before the run enable
# rises (doc/trig.rst, Configuration crossing). It is timed here, conservatively, as a
# single-cycle path from the port (input delay 0) to the hit register.
set_input_delay 0.0 -clock core_clk [get_ports cfg_i*]

# The synchronous reset fans out to every control register and is buffered only at
# placement; before placement its unbuffered net says nothing, so it is not timed here.
set_false_path -from [get_ports rst_ni]
# Functional mode: the clock gate is not forced open.
set_case_analysis 0 [get_ports scan_en_i]
