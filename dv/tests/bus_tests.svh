// bus_tests.svh: the tb_dts tests of the bus trace (bus trace encoders, outstanding trackers), included in tb_dts.
// make_test_bus returns the test named by +TEST, or null when the name is not one of them.
function automatic dts_test#(RW) make_test_bus(string name);
  return null;
endfunction
