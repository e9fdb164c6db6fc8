# idl_jtag.sdc: constraints of idl_jtag_flat (idl_dap with its TAP, and idl_dap_regs) for the
# per-unit timing run of make synth-unit. Times in picoseconds (ASAP7). Clocks, crossing
# bound and port budget as in idl_dts.sdc: the TAP and the port's TCK side on TCK, the
# crossing's system side, the register-bus host and frame 9 on the system clock.
set tck_period  20000.0  ;# JTAG TCK, 50 MHz
set sys_period  2500.0   ;# system clock, 400 MHz
set io_fraction 0.3      ;# share of the period taken outside the unit at each port

create_clock -name tck     -period $tck_period [get_ports tck_i]
create_clock -name sys_clk -period $sys_period [get_ports sys_clk_i]

# The clocks are asynchronous. -allow_paths keeps the crossing paths timed, so that the
# datapath-only bound below applies to them (the request and response payloads of
# idl_cdc_req_ack, the levels into the idl_sync_2ff first flops); a crossing without it
# would show up as an ordinary path and fail, rather than pass unnoticed.
set_clock_groups -asynchronous -allow_paths -name idl_async \
  -group [get_clocks tck] -group [get_clocks sys_clk]
set cross_bound [expr {min($tck_period, $sys_period)}]
set_max_delay -ignore_clock_latency -from [get_clocks tck] -to [get_clocks sys_clk] \
  $cross_bound
set_max_delay -ignore_clock_latency -from [get_clocks sys_clk] -to [get_clocks tck] \
  $cross_bound

# JTAG pins: TMS and TDI are sampled on the rising edge of TCK; TDO and its enable leave
# falling-edge registers and are sampled by the debugger on the next rising edge, so the
# path gets half a period less the external budget.
set_input_delay  [expr {$tck_period * $io_fraction}] -clock tck [get_ports {tms_i tdi_i}]
set_output_delay [expr {$tck_period * $io_fraction}] -clock tck \
  [get_ports {tdo_o tdo_oe_o active_o pwrup_tck_o}]
# The power controller's acknowledge enters an idl_sync_2ff on TCK (asynchronous level); it
# gets the TCK input budget.
set_input_delay  [expr {$tck_period * $io_fraction}] -clock tck [get_ports pwrup_ack_i]

# System side: the register-bus host and the frame's device side.
set sys_in  [get_ports {bus_ack_i bus_rdata_i* bus_err_i reg_req_i reg_we_i reg_addr_i* \
  reg_wdata_i* reg_wstrb_i* dap_level_i* dap_policy_ro_i}]
set sys_out [get_ports {bus_req_o bus_we_o bus_addr_o* bus_wdata_o* bus_wstrb_o* reg_ack_o \
  reg_rdata_o* reg_err_o pwrup_req_o}]
set_input_delay  [expr {$sys_period * $io_fraction}] -clock sys_clk $sys_in
set_output_delay [expr {$sys_period * $io_fraction}] -clock sys_clk $sys_out

# The synchronous resets fan out to every control register and are buffered only at
# placement; before placement their unbuffered nets say nothing, so they are not timed here.
# tck_rst_ni also gates tdo_oe_o directly (TDO released at TRST without TCK): asynchronous.
set_false_path -from [get_ports {tck_rst_ni tck_sys_rst_ni sys_rst_ni}]
