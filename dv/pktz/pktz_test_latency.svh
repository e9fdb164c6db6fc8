// pktz_test_latency: random messages offered one at a time to an empty packetizer with room
// in the FIFO: each is taken at once and its first word is offered PKTZ_LATENCY (1) cycles
// after it was taken (doc/pktz.rst, Latency and throughput).
task automatic test_latency(int msgs);
  int n0;
  $display("tb_pktz: test latency (%0d isolated messages)", msgs);
  n0 = n_lat;
  lat_min = 1 << 30;
  lat_max = 0;
  lat_mode = 1;
  tput_mode = 1;
  rd_permille = 1000;
  for (int i = 0; i < msgs; i++) pend_q.push_back(rand_msg());
  drain(msgs * (PKT_WORDS + 8) + 100);
  lat_mode = 0;
  tput_mode = 0;
  require(n_lat - n0 >= msgs, "every message started with the pipeline empty");
  $display("FIGURE pktz_latency_cycles %0d", lat_max);
endtask
