// test_disfull: EN is cleared while the record buffer is full (registers.rst, ITE_CTRL;
// stream.rst, When a SYNC is emitted). With the output held, the slots write n buffer
// entries, for n from 2 to 56: a buffer with room, then a full one, then an overflow. EN is
// then cleared (retirement quiet around the write) and the output stays held for 60
// cycles. With room the flush entry is written at once; with the buffer full it waits for
// room and is written once the output opens, so the SYNC_END that ends the stream is
// stamped late; with an overflow open the flush ends at the OVERFLOW message with no
// SYNC_END. In every other round a trap slot waits for its handler at the disable: it comes
// out as TRAP with nh = 7 before the SYNC_END (and not at all when the OVERFLOW ends the
// flush). The full buffer is a single fill level, which moves by an entry between rounds
// (record sizes at the start of a round, fill pacing): where the sweep missed it, rounds at
// the levels around the first overflow are repeated, at most 48 times. The test requires
// rounds of all three kinds, with and without the trap.
task automatic test_disfull();
  ite_model::dis_rec_t rec;
  int n_room[2];
  int n_wait[2];
  int n_ovf[2];
  int first_ovf[2];
  int q_n[$];
  int q_v[$];
  int retries;
  int hold;
  // IDLE_CLOSE 200: no gap in a fill reaches it, so the open message closes only when full
  start_epoch(0, 200, 64'h0000_0500_0000_0000, 0, 1);
  miss_ring(64'h0000_0500_0000_0000);
  stim.p_trap = 0;
  stim.p_hole = 0;
  stim.p_bubble = 30;
  ts_hold_pct = 0;
  hold = 60;
  n_room = '{0, 0};
  n_wait = '{0, 0};
  n_ovf = '{0, 0};
  first_ovf = '{-1, -1};
  retries = 0;
  for (int n = 2; n <= 56; n++) begin
    for (int v = 0; v < 2; v++) begin
      q_n.push_back(n);
      q_v.push_back(v);
    end
  end
  while (q_n.size() > 0) begin
    int n;
    int v;
    int nu;
    n = q_n.pop_front();
    v = q_v.pop_front();
    nu = model.n_trap_unknown;
    dis_round(n, 0, v[0], hold, 0, 0, rec);
    if (rec.by_ovf) begin
      n_ovf[v]++;
      if (first_ovf[v] < 0) first_ovf[v] = n;
      if (model.n_trap_unknown != nu)
        fail($sformatf("n = %0d: TRAP with nh = 7 at a disable ended by the OVERFLOW", n));
    end else begin
      if (!rec.sync_end) fail($sformatf("n = %0d: the disable's flush ended without SYNC_END", n));
      if (model.n_trap_unknown != nu + v)
        fail($sformatf(
             "n = %0d: %0d TRAP records with nh = 7 at the disable, expected %0d",
             n,
             model.n_trap_unknown - nu,
             v
             ));
      if (48'(rec.end_ts - rec.req_ts) > 48'(hold / 2)) n_wait[v]++;
      else n_room[v]++;
    end
    if (q_n.size() == 0) begin
      for (int w = 0; w < 2; w++) begin
        if (n_wait[w] == 0 && first_ovf[w] > 2 && retries < 48) begin
          q_n.push_back(first_ovf[w] - 2 + retries % 4);
          q_v.push_back(w);
          retries++;
        end
      end
    end
  end
  ts_hold_pct = 20;
  $display("[disfull] rounds without/with a trap: room %0d/%0d, waited for room %0d/%0d,",
           n_room[0], n_room[1], n_wait[0], n_wait[1]);
  $display("[disfull] overflow %0d/%0d (%0d rounds repeated)", n_ovf[0], n_ovf[1], retries);
  for (int v = 0; v < 2; v++)
    if (n_room[v] == 0 || n_wait[v] == 0 || n_ovf[v] == 0)
      fail($sformatf(
           "%s a trap: a kind of round was not reached (room %0d, waited %0d, overflow %0d)",
           v ? "with" : "without",
           n_room[v],
           n_wait[v],
           n_ovf[v]
           ));
  end_epoch();
endtask
