-f rtl/idl_dts.f
-f dv/model/model.f
-f dv/agents/agents.f
-f dv/assert/assert.f
dv/tb/tb_ctrl_if.sv
dv/tb/clk_mon.sv
dv/tb/itrace_tap_if.sv
dv/tb/dts_pkt.sv
dv/tb/stream_decoder.sv
dv/tb/itrace_decoder.sv
dv/tb/exp_trace.sv
dv/tb/itrace_scoreboard.sv
dv/tb/dts_coverage.sv
dv/tb/bus_decoder.sv
dv/tb/bus_scoreboard.sv
dv/tb/bus_coverage.sv
dv/tb/runctl_scoreboard.sv
dv/tb/dts_env.sv
+incdir+dv/tests
dv/tests/dts_test.sv
dv/tests/test_kernel.sv
dv/tests/test_multi.sv
dv/tests/test_random.sv
dv/tests/test_wrap.sv
dv/tests/test_trigger.sv
dv/tests/test_overflow.sv
dv/tests/test_flush.sv
dv/tests/test_readout.sv
dv/tests/test_reset.sv
dv/tests/test_discovery.sv
dv/tests/test_slices.sv
-f dv/tests/bus_tests.f
-f dv/tests/msink_tests.f
-f dv/tests/trig_tests.f
-f dv/tests/ctm_tests.f
-f dv/tests/pwr_tests.f
-f dv/tests/jtag_tests.f
-f dv/tests/pmu_tests.f
-f dv/tests/auth_tests.f
-f dv/tests/tport_tests.f
-f dv/tests/tport_vt_tests.f
-f dv/tests/filter_tests.f
dv/tb/tb_dts.sv
