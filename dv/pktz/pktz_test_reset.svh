// pktz_test_reset: the random traffic of pktz_test_random with reset asserted for 1 to 4
// cycles at random points, inside packets and with messages held. After each reset the
// first packet carries all six timestamp bytes and nothing from before the reset appears.
task automatic test_reset(int msgs);
  $display("tb_pktz: test reset (%0d messages, reset under traffic)", msgs);
  run_traffic(msgs, 1);
  require(n_rst_busy > 0, "reset with a message or packet in the packetizer");
  require(n_rst_in_pkt > 0, "reset while a packet is written");
endtask
