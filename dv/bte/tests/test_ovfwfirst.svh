// test_ovfwfirst: overflow restarts in BMODE_BT while writes are open and their data comes
// ahead of the address. Mostly writes of two IDs with short response delays, so that after a
// restart a B of a write opened before it often shares its cycle with a new AW of its ID,
// and write data bursts end before their AWs on both sides of the drops. The message link is
// held back in stretches, so the encoder drops cycles, writes PKT_OVERFLOW, a SYNC and the
// restart cycle's records. The model checks every message byte for byte (the OVERFLOW
// count, the restart of the coders at the SYNC's cycle); the decoded transactions are
// compared with the agent's record wherever an overflow left them attributable. Fails when
// no restart came with writes open, or the traffic had no AW in the cycle of a B of its ID
// or no write data ahead of its address.
task automatic test_ovfwfirst();
  int unsigned n_same;   // cycles with an AW and a B of the same ID
  int unsigned n_wfirst; // writes whose first data beat came before their AW
  int unsigned n_rst_open;  // restarts with writes open on the port
  int unsigned last_ovf;
  start_epoch();
  ag.rd_pct = 15;
  ag.id_bits = 2;
  ag.w_first_pct = 50;
  ag.len_max = 3;
  ag.idle_pct = 0;
  ag.aw_stall_pct = 0;
  ag.w_stall_pct = 0;
  ag.resp_dly_min = 1;
  ag.resp_dly_max = 6;
  enable(BMODE_BT, 0);
  ag.start(800 * scale);
  n_rst_open = 0;
  last_ovf = 0;
  for (int i = 0; i < 12; i++) begin
    ready_pct = 0;
    wait_cycles($urandom_range(30, 120));
    ready_pct = 100;
    for (int c = 0; c < 200; c++) begin
      wait_cycles(1);
      if (model.n_ovf != last_ovf) begin
        last_ovf = model.n_ovf;
        if (ag.in_flight_wr() != 0) n_rst_open++;
      end
    end
  end
  ag.wait_done();
  finish(0);
  compare_decoded(0);
  n_same = 0;
  n_wfirst = 0;
  foreach (ag.recs[i]) begin
    axi_txn_rec t = ag.recs[i];
    if (t.dir != axi_txn_rec::WR || t.cyc_addr < 0) continue;
    if (t.cyc_beat.size() > 0 && t.cyc_beat[0] < t.cyc_addr) n_wfirst++;
    foreach (ag.recs[j])
    if (ag.recs[j].dir == axi_txn_rec::WR && ag.recs[j].id == t.id &&
        ag.recs[j].cyc_resp == t.cyc_addr)
      n_same++;
  end
  $display({"ovfwfirst: %0d overflows, %0d with writes open, %0d AWs in the cycle of a B of ",
            "their ID, %0d writes with data first"}, model.n_ovf, n_rst_open, n_same, n_wfirst);
  if (model.n_ovf == 0 || n_rst_open == 0) fail("no overflow restart with writes open");
  if (n_same == 0 || n_wfirst == 0) fail("no AW in a B's cycle of its ID, or no data first");
endtask
