// Test classes of the trace filters (doc/filter.rst) in tb_dts: the filter coverage, the base
// (instruction, sequencer and bus filter helpers), then the tests, one class per file.
dv/ite/ite_filt_cov.sv
dv/tests/test_filter_base.sv
dv/tests/test_filter_inner.sv
dv/tests/test_filter_priv.sv
dv/tests/test_filter_range.sv
dv/tests/test_filter_ss.sv
dv/tests/test_filter_seq.sv
dv/tests/test_filter_rand.sv
dv/tests/test_filter_bus.sv
