// Test classes of the cross-trigger matrix and run control (tb_dts); one class per file.
