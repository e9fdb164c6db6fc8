// Test classes of the debug access (JTAG TAP and debug-access port) (tb_dts); one class per file.
dv/tests/test_jtag_base.sv
dv/tests/test_jtag_idcode.sv
