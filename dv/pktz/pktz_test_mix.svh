// pktz_test_mix: back-to-back random messages (every type and length, flush and flush-only)
// with a FIFO read every cycle: one word per cycle from the first word to the last, also
// across one-word packets and lone markers, where a message must be taken every cycle
// (doc/pktz.rst, Latency and throughput).
task automatic test_mix(int msgs);
  $display("tb_pktz: test mix (%0d back-to-back random messages)", msgs);
  for (int i = 0; i < msgs; i++) pend_q.push_back(rand_msg());
  run_back_to_back("pktz_mix_words_per_cycle");
  require_packet_shapes();
  require(n_b2b > 0, "packet started in the cycle after the previous last word");
endtask
