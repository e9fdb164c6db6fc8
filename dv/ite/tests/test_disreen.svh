// test_disreen: EN is set again while the flush of the disable waits (registers.rst,
// ITE_CTRL: the re-enable takes effect once the flush's entry is written; instructions
// retired before then are not traced, and the new stream starts with its SYNC_START after
// the SYNC_END that ends the previous one). As test_disfull (n entries written with the
// output held, n from 2 to 56, with and without a trap waiting for its handler), but 40
// cycles after the disable EN is set again (retirement quiet around the write) and
// instructions retire from 10 to 40 cycles before the output opens until 40 cycles after.
// Where the flush entry was written at once, the first of them gets the SYNC_START; where it
// waited for room, or for the OVERFLOW message, those retired before the entry is written
// are not traced and the first one retired after it gets the SYNC_START. The model locates
// the restart from the SYNC_START and checks it against the cycle of the flush's entry (the
// timestamp of the SYNC_END, marker or OVERFLOW that ends the flush). Every round must match
// its kind: a re-enable after untraced instructions exactly in the rounds whose flush
// waited. As in test_disfull, rounds around the first overflow are repeated (at most 48)
// where the sweep missed the full buffer.
task automatic test_disreen();
  ite_model::dis_rec_t rec;
  int n_room;
  int n_wait;
  int n_ovf;
  int first_ovf;
  int q_n[$];
  int q_v[$];
  int retries;
  int hold;
  // IDLE_CLOSE 200: no gap in a fill reaches it, so the open message closes only when full
  start_epoch(0, 200, 64'h0000_0600_0000_0000, 0, 1);
  miss_ring(64'h0000_0600_0000_0000);
  stim.p_trap = 0;
  stim.p_hole = 0;
  stim.p_bubble = 30;
  ts_hold_pct = 0;
  hold = 40;
  n_room = 0;
  n_wait = 0;
  n_ovf = 0;
  first_ovf = -1;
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
    int ns;
    bit waited;
    n = q_n.pop_front();
    v = q_v.pop_front();
    ns = model.n_en_skip;
    dis_round(n, 0, v[0], hold, 1, $urandom_range(40, 10), rec);
    waited = rec.by_ovf || (48'(rec.end_ts - rec.req_ts) > 48'(hold / 2));
    if (rec.by_ovf) begin
      n_ovf++;
      if (first_ovf < 0) first_ovf = n;
    end else if (waited) n_wait++;
    else n_room++;
    if (model.n_en_skip != ns + int'(waited))
      fail($sformatf(
           "n = %0d: the flush of the disable %s, yet %0d %s",
           n,
           rec.by_ovf ? "ended at the OVERFLOW" : waited ? "waited for room" : "did not wait",
           model.n_en_skip - ns,
           "re-enables took effect after untraced instructions"
           ));
    if (q_n.size() == 0 && n_wait == 0 && first_ovf > 2 && retries < 48) begin
      q_n.push_back(first_ovf - 2 + (retries / 2) % 4);
      q_v.push_back(retries % 2);
      retries++;
    end
  end
  ts_hold_pct = 20;
  $display("[disreen] rounds: room %0d, waited for room %0d, overflow %0d (%0d repeated);", n_room,
           n_wait, n_ovf, retries);
  $display("[disreen] %0d instructions not traced", model.n_en_skipped);
  if (n_room == 0 || n_wait == 0 || n_ovf == 0)
    fail(
      $sformatf(
      "a kind of round was not reached (room %0d, waited %0d, overflow %0d)", n_room, n_wait, n_ovf
      ));
  end_epoch();
endtask
