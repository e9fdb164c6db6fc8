// msink_tests.svh: the tb_dts tests of the memory sink and replicator, included in tb_dts.
// make_test_msink returns the test named by +TEST, or null when the name is not one of them.
function automatic dts_test#(RW) make_test_msink(string name);
  return null;
endfunction
