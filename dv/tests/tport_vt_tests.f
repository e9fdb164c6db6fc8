// Further trace-port tests of tb_dts (tport_vt_tests.svh): the port's clock controls and
// probes, their coverage, the shared base, then the test classes, one per file. After
// tport_tests.f, whose classes they extend.
dv/tb/tport_clk_if.sv
dv/tb/tport_vt_coverage.sv
dv/tests/tport_vt_base.sv
dv/tests/test_tport_trigunit.sv
dv/tests/test_tport_filters.sv
dv/tests/test_tport_syncper.sv
dv/tests/test_tport_quiesce.sv
dv/tests/test_tport_clkstop.sv
dv/tests/test_tport_refilt.sv
dv/tests/test_tport_noclk.sv
