// Test classes of the debug authentication and the SoC debug enables (tb_dts); one class per
// file. They extend the debug-access tests' base (jtag_tests.f) and use the cross-trigger
// tests' base (ctm_tests.f) for the invasive gate, the monitor tests' base (pmu_tests.f) and the
// bus tests' base (bus_tests.f) for the non-invasive gate.
dv/model/siphash_ref_pkg.sv
dv/tb/auth_soc_if.sv
dv/tb/auth_rng.sv
dv/tests/auth_cov.sv
dv/tests/test_auth_base.sv
dv/tests/test_auth_lock.sv
dv/tests/test_auth_unlock.sv
dv/tests/test_auth_random.sv
dv/tests/test_auth_lockout.sv
dv/tests/test_auth_relock.sv
dv/tests/test_auth_keyscan.sv
dv/tests/test_auth_dbgen.sv
dv/tests/test_auth_niden.sv
dv/tests/test_auth_hooks.sv
dv/tests/test_auth_sat.sv
dv/tests/test_auth_lkend.sv
dv/tests/test_auth_nimon.sv
dv/tests/test_auth_nibus.sv
dv/tests/test_auth_niovf.sv
dv/tests/test_auth_nishort.sv
dv/tests/test_auth_nireset.sv
dv/tests/test_auth_dbgstep.sv
dv/tb/tb_auth_hooks.sv
