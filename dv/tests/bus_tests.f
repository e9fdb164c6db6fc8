// Test classes of the bus trace (bus trace encoders, outstanding trackers) (tb_dts); one class per file.
