// Test classes of the debug access (JTAG TAP and debug-access port) (tb_dts); one class per file.
dv/tests/test_jtag_base.sv
dv/tests/test_jtag_idcode.sv
dv/tests/test_jtag_bypass.sv
dv/tests/test_jtag_states.sv
dv/tests/test_jtag_regs.sv
dv/tests/test_jtag_busy.sv
dv/tests/test_jtag_error.sv
dv/tests/test_jtag_concurrent.sv
dv/tests/test_jtag_reset.sv
