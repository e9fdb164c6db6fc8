// Test classes of the cross-trigger matrix, run control and power controller (tb_dts); one class per file.
