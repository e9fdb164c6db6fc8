// trig_tests.svh: the tb_dts tests of the trigger unit, performance monitors and system message source, included in tb_dts.
// make_test_trig returns the test named by +TEST, or null when the name is not one of them.
function automatic dts_test#(RW) make_test_trig(string name);
  return null;
endfunction
