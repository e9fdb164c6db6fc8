// test_rate: the encoder's output rate with the message link always ready. Reads and writes
// in BMODE_MT with data capture (random data, WRAP bursts of 2 to 16 beats at sequential
// addresses, two IDs, one control tuple set, no stalls), an idle phase of 4 to 12 cycles
// after each transaction. A tap cycle with a W and an R beat has about 21 bytes of records,
// one group, which closes the open message; a cycle with an R beat only has two groups'
// records in one. The message builder takes one group and hands over up to one message per
// cycle (doc/bte.rst, Latency and throughput), so no cycle may be dropped (a builder that took
// group A and group B one per cycle and handed over a message every two cycles overflows
// here). Every message is checked by the model, the transactions against the agent.
//   FIGURE bte_rate_msgs_per_cycle    messages per cycle while the traffic runs
//   FIGURE bte_rate_groups_per_cycle  groups (tap cycles' records) per cycle
task automatic test_rate();
  longint e0;
  longint e1;
  int unsigned m0;
  int unsigned m1;
  int unsigned g0;
  int unsigned g1;
  start_epoch();
  ag.len_max = 15;
  ag.rd_pct = 50;
  ag.id_bits = 2;
  ag.ooo = 0;
  ag.err_pct = 0;
  ag.narrow_pct = 0;
  ag.strb_pct = 0;
  ag.fixed_pct = 0;
  ag.wrap_pct = 100;
  ag.unaligned_pct = 0;
  ag.w_first_pct = 0;
  ag.ctrl_pool = 1;
  ag.aw_stall_pct = 0;
  ag.w_stall_pct = 0;
  ag.ar_stall_pct = 0;
  ag.bready_stall_pct = 0;
  ag.rready_stall_pct = 0;
  ag.awready_stall_pct = 0;
  ag.wready_stall_pct = 0;
  ag.arready_stall_pct = 0;
  ag.b_stall_pct = 0;
  ag.r_stall_pct = 0;
  ag.resp_dly_min = 1;
  ag.resp_dly_max = 4;
  ag.idle_pct = 100;
  ag.idle_min = 4;
  ag.idle_max = 12;
  ag.seq_pct = 100;
  ready_pct = 100;
  enable(BMODE_MT, 1);
  e0 = e;
  m0 = model.n_msgs;
  g0 = model.n_groups;
  ag.start(400 * scale);
  ag.wait_done();
  e1 = e;
  m1 = model.n_msgs;
  g1 = model.n_groups;
  $display("FIGURE bte_rate_msgs_per_cycle %.3f", real'(m1 - m0) / real'(e1 - e0));
  $display("FIGURE bte_rate_groups_per_cycle %.3f", real'(g1 - g0) / real'(e1 - e0));
  finish();
  if (model.n_ovf != 0)
    fail($sformatf("%0d OVERFLOW with the message link always ready", model.n_ovf));
endtask
