// Test classes of the trigger unit, performance monitors and system message source (tb_dts); one class per file.
