// Test classes of the performance monitors (tb_dts), one class per file, after their model
// and coverage.
dv/tb/pmu_coverage.sv
dv/tb/pmu_model.sv
dv/tests/test_pmu_hooks.sv
dv/tests/test_pmu_base.sv
dv/tests/test_pmu_count.sv
dv/tests/test_pmu_hist.sv
dv/tests/test_pmu_peak.sv
dv/tests/test_pmu_ovf.sv
dv/tests/test_pmu_trig.sv
dv/tests/test_pmu_reset.sv
dv/tb/tb_pmu_hooks.sv
