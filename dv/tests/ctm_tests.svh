// ctm_tests.svh: the tb_dts tests of the cross-trigger matrix and run control, included in tb_dts.
// make_test_ctm returns the test named by +TEST, or null when the name is not one of them.
function automatic dts_test#(RW) make_test_ctm(string name);
  return null;
endfunction
