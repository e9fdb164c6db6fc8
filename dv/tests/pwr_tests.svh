// pwr_tests.svh: the tb_dts tests of the power and clock controller, included in tb_dts.
// make_test_pwr returns the test named by +TEST, or null when the name is not one of them.
function automatic dts_test#(RW) make_test_pwr(string name);
  return null;
endfunction
