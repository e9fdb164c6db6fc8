// Test classes of the bus trace (bus trace encoders, outstanding trackers) (tb_dts); one class per file.
dv/bus/bus_rate_pkg.sv
dv/bus/bus_rate_mon.sv
dv/bus/bind_bus_rate.sv
dv/tests/test_bus_base.sv
dv/tests/test_bus_modes.sv
dv/tests/test_bus_mchg.sv
dv/tests/test_bus_forced.sv
dv/tests/test_bus_full.sv
dv/tests/test_bus_orphan.sv
dv/tests/test_bus_early.sv
dv/tests/test_bus_preen.sv
dv/tests/test_bus_ovf.sv
dv/tests/test_bus_reset.sv
dv/tests/test_bus_itrace.sv
dv/tests/test_bus_noovf.sv
