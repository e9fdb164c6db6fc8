# idl_runctl.sdc: constraints of idl_runctl (run control of one core with its crossings) for
# the per-unit timing run of make synth-unit. Times in picoseconds (ASAP7). The state
# machine, the event and hit sources and the status register run on the core clock; the
# command source, the hit and event destinations and the status synchronizer on the system
# clock. The crossings (toggles, acknowledge levels, the status levels and the command
# payload held by its handshake) are bounded as in idl_dts.sdc.
set core_period 2220.0  ;# core clock, 450 MHz
set sys_period  2500.0  ;# system clock, 400 MHz
set io_fraction 0.3     ;# share of the period taken outside the unit at each port

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name sys_clk  -period $sys_period  [get_ports sys_clk_i]

set_clock_groups -asynchronous -allow_paths -name idl_async \
  -group [get_clocks core_clk] -group [get_clocks sys_clk]
set cross_bound [expr {min($core_period, $sys_period)}]
set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks sys_clk] \
  $cross_bound
set_max_delay -ignore_clock_latency -from [get_clocks sys_clk] -to [get_clocks core_clk] \
  $cross_bound

# Core pins and hits in the core domain; the hub side in the system domain.
set_input_delay  [expr {$core_period * $io_fraction}] -clock core_clk \
  [get_ports {rt_valid_i* rt_itype_i* cmp_hit_i* rc_halted_i rc_running_i}]
set_output_delay [expr {$core_period * $io_fraction}] -clock core_clk \
  [get_ports {rc_halt_req_o rc_resume_req_o rc_step_o}]
set_input_delay  [expr {$sys_period * $io_fraction}] -clock sys_clk \
  [get_ports {cmd_valid_i cmd_i*}]
set_output_delay [expr {$sys_period * $io_fraction}] -clock sys_clk \
  [get_ports {cmd_busy_o hit_o* evt_halted_o evt_step_o evt_resumed_o status_o*}]

# The synchronous resets fan out to every control register and are buffered only at
# placement; before placement their unbuffered nets say nothing, so they are not timed here.
set_false_path -from [get_ports {rst_ni sys_rst_ni}]
# The SoC's invasive debug enable is asynchronous; it enters only an idl_sync_2ff.
set_false_path -from [get_ports dbgen_i]
