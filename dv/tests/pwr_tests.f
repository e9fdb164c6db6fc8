// Test classes of the power and clock controller (tb_dts); one class per file.
