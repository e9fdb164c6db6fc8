// Test classes of the trigger unit, performance monitors and system message source (tb_dts);
// one class per file.
dv/tb/trig_tap_drv.sv
dv/tb/trig_coverage.sv
dv/tests/test_trig_base.sv
dv/tests/test_trig_pc.sv
dv/tests/test_trig_tap.sv
dv/tests/test_trig_modes.sv
dv/tests/test_trig_seq.sv
dv/tests/test_trig_rearm.sv
dv/tests/test_trig_irq.sv
dv/tests/test_trig_stim.sv
dv/tests/test_trig_sync.sv
dv/tests/test_trig_reset.sv
dv/tests/test_trig_wrap.sv
dv/tests/test_trig_carry.sv
