// Test classes of the power and clock controller (tb_dts); one class per file.
dv/tests/test_pwr_base.sv
dv/tests/test_pwr_regs.sv
dv/tests/test_pwr_core.sv
dv/tests/test_pwr_latency.sv
