// Trace-port tests of tb_dts (doc/tport.rst): the capture agent and its decoder, the
// replicator's filter reference and the coverage, then the test classes, one per file.
dv/agents/tport_if.sv
dv/agents/tport_capture.sv
dv/agents/tport_decoder.sv
dv/tb/repl_filter_model.sv
dv/tb/tport_coverage.sv
dv/tests/test_tport_base.sv
dv/tests/test_tport_kernel.sv
dv/tests/test_tport_random.sv
dv/tests/test_tport_pattern.sv
dv/tests/test_tport_trig.sv
dv/tests/test_tport_tput.sv
