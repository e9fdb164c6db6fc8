// Test classes of the cross-trigger matrix and run control (tb_dts); one class per file.
// They extend the trigger tests' base (trig_tests.f) and use the monitor tests' preload hook
// (pmu_tests.f).
dv/tests/test_ctm_hooks.sv
dv/tests/test_ctm_cov.sv
dv/tests/test_ctm_base.sv
dv/tests/test_ctm_regs.sv
dv/tests/test_ctm_groups.sv
dv/tests/test_ctm_step.sv
dv/tests/test_ctm_xtrig.sv
dv/tests/test_ctm_reset.sv
dv/tests/test_ctm_latency.sv
dv/tests/test_ctm_order.sv
dv/tests/test_ctm_stepret.sv
dv/tests/test_ctm_stepkeep.sv
dv/tb/tb_ctm_hooks.sv
