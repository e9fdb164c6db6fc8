// pktz_test_random: random messages of every type and length, flush and flush-only messages,
// random gaps, and a FIFO whose far side reads in phases (stalled, slow, fast, every cycle)
// behind conservative free counts. Every word is checked against the reference; the test
// demands every timestamp field length, word count and last-word byte count, markers after
// a packet and alone, packets that wait for room, packets started with fifo_free_i exactly
// their need, and a backpressured encoder.
task automatic test_random(int msgs);
  $display("tb_pktz: test random (%0d messages)", msgs);
  run_traffic(msgs, 0);
  require_packet_shapes();
  require(n_free_blocked > 0, "packet waiting for room in the FIFO");
  require(n_tight_start > 0, "packet started with fifo_free_i exactly its words and marker");
  require(n_backpressure > 0, "encoder backpressured");
  require(n_b2b > 0, "packet started in the cycle after the previous last word");
endtask
