// pktz_test_tput: back-to-back 32-byte PKT_SYNC messages (40-byte packets, the longest) with
// a FIFO read every cycle: one word per cycle from the first word to the last, and every
// packet takes MAX_PKT_BYTES / (W/8) words (doc/pktz.rst, Latency and throughput).
task automatic test_tput(int msgs);
  mdl_msg_t m;
  int       words0;
  $display("tb_pktz: test tput (%0d back-to-back 32-byte SYNC messages)", msgs);
  words0 = n_words;
  for (int i = 0; i < msgs; i++) begin
    m = rand_msg();
    m.mtype = PKT_SYNC;
    m.nbytes = MSG_BYTES;
    m.flush = 0;
    pend_q.push_back(m);
  end
  run_back_to_back("pktz_words_per_cycle");
  if (n_words - words0 != msgs * int'(PKT_WORDS)) fail("tput: word count");
endtask
