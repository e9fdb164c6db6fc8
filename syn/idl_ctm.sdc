# idl_ctm.sdc: constraints of idl_ctm_flat (the cross-trigger hub alone) for the per-unit
# timing run of make synth-unit. Times in picoseconds (ASAP7). The hub is in the system
# domain only; the run-control signals of the cores arrive already crossed (the crossings are
# in idl_runctl). The halt path from the hit inputs through the matrix, the groups and the
# queue to the command requests is one system cycle inside the unit; at the top the hit
# inputs come from synchronizer pulse registers and the command request goes to the request
# register of the crossing, so the port budget below is what is left of that cycle.
set sys_period  2500.0  ;# system clock, 400 MHz
set io_fraction 0.3     ;# share of the period taken outside the unit at each port

create_clock -name sys_clk -period $sys_period [get_ports clk_i]

set_input_delay  [expr {$sys_period * $io_fraction}] -clock sys_clk \
  [get_ports {reg_* cmp_hit_* trig_i mon_ovf_i* cmd_busy_i* evt_* status_i* pwr_q_*}]
set_output_delay [expr {$sys_period * $io_fraction}] -clock sys_clk \
  [get_ports {reg_ack_o reg_rdata_o* reg_err_o cmd_valid_o* cmd_o* halted_evt_o*
    resumed_evt_o* ext_trig_o* irq_o q_grant_o* q_deny_o* wake_o* busy_o}]

# The synchronous reset fans out to every control register and is buffered only at
# placement; before placement its unbuffered net says nothing, so it is not timed here.
set_false_path -from [get_ports rst_ni]
# The SoC's invasive debug enable is asynchronous; it enters only the hub's idl_sync_2ff.
set_false_path -from [get_ports dbgen_i]
