// Test classes of the memory sink and replicator (tb_dts); one class per file.
dv/tests/test_msink_base.sv
dv/tests/test_msink_kernel.sv
dv/tests/test_msink_both.sv
dv/tests/test_msink_wrap.sv
dv/tests/test_msink_full.sv
dv/tests/test_msink_flush.sv
dv/tests/test_msink_thresh.sv
dv/tests/test_msink_ring.sv
dv/tests/test_msink_stop.sv
dv/tests/test_msink_reset.sv
dv/tests/test_msink_err.sv
dv/tests/test_msink_prot.sv
dv/tests/test_msink_util.sv
dv/tests/test_msink_trig.sv
