// Test classes of the power and clock controller (tb_dts); one class per file.
dv/tests/test_pwr_base.sv
dv/tests/test_pwr_regs.sv
dv/tests/test_pwr_core.sv
dv/tests/test_pwr_latency.sv
dv/tests/test_pwr_idle.sv
dv/tests/test_pwr_cg.sv
dv/tests/test_pwr_timeout.sv
dv/tests/test_pwr_reset.sv
dv/tests/test_pwr_bp.sv
dv/tests/test_pwr_halt.sv
dv/tests/test_pwr_race.sv
dv/tests/test_pwr_pwrup.sv
dv/tests/test_pwr_sysq.sv
dv/tests/test_pwr_tsexit.sv
dv/tests/test_pwr_reflush.sv
dv/tests/test_pwr_srcoff.sv
dv/tests/test_pwr_srcfull.sv
dv/tests/test_pwr_coreonly.sv
