// test_bus_preen: capture enabled while the port carries traffic (doc/axi_tracker.rst, Enable
// during traffic; doc/bte.rst, BTE_SETTLE; doc/stream.rst, XMARK). Per tap (modes BT, MT, BC,
// BT), with BTE_SETTLE.PREEN set and a window of +SETTLE cycles (default 600):
// - before the enable, transactions of IDs 0 to 3 are opened with responses due 120 to 200
//   cycles later; the port is then held still (no handshake) while the encoder is enabled, so
//   the tracker's first cycle lies in a quiet stretch (the scoreboard's en_cyc is taken in
//   its middle);
// - after it, new transactions use IDs 8 to 11 only, so every response of an older
//   transaction is of an ID with no address since the enable: a pre-enable response (XMARK p
//   or q, no orphan mark, no error);
// - inside the window, one B and one R orphan of an ID that has had an address since the
//   enable: pre-enable responses too;
// - after the window, the same again: real orphans, marked and reported (ERR_STATUS[2]).
// Data capture off (+DCAP=1 turns it on). Checked, with no OVERFLOW allowed: every recorded
// cycle's marks and XMARK against the tracker rules with the enable at en_cyc
// (check_cycles), the pre-enable responses rebuilt
// equal to the rules' count, every transaction opened after the enable rebuilt (check_txns),
// the counters (BTE_PREEN_COUNT, BTE_ORPHAN_COUNT, BTE_STATUS[4]), each kind of response
// reached on every tap, and ERR_STATUS[2] set only after the window.
class test_bus_preen #(
  int RW = 2
) extends test_bus_base #(RW);
  localparam int unsigned PICK[4] = '{4, 5, 3, 4};  // mode of tap j (no FT: it overflows)

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // Waits until agent cycle c on every traced tap.
  task wait_cycle(longint c[4]);
    for (int j = 0; j < env.num_taps; j++) while (env.agt[j].cycle < c[j]) env.wait_sys(1);
  endtask

  // The orphans of one round: a B and an R beat of the ID of the tap's latest transaction.
  task orphans(string where, longint deadline[4]);
    for (int j = 0; j < env.num_taps; j++) begin
      axi_txn_rec t;
      t = env.agt[j].recs[env.agt[j].recs.size()-1];
      env.agt[j].orphan_id_from = t.id;
      env.agt[j].inject_orphan(1);
      env.agt[j].inject_orphan(0);
    end
    for (int j = 0; j < env.num_taps; j++) env.agt[j].wait_done();
    for (int j = 0; j < env.num_taps; j++)
      if (deadline[j] >= 0 && env.agt[j].cycle >= deadline[j])
        env.fail($sformatf("tap %0d: %s: the orphans came after cycle %0d", j, where, deadline[j]));
  endtask

  virtual task run();
    int unsigned modes[4];
    int unsigned settle;
    longint en[4];
    longint c[4];
    longint none[4];
    logic [31:0] v;
    bit dc;
    read_cfg();
    chk_xm = 1;
    settle = arg_int("SETTLE", 600);
    dc = arg_int("DCAP", 0);
    env.wr(A_ERR_STATUS, 32'h1F);
    dcap = dc;
    traced = all_taps();
    for (int j = 0; j < env.num_taps; j++) begin
      profile(j, "light");
      env.agt[j].max_rd = 4;
      env.agt[j].max_wr = 4;
      env.agt[j].idle_pct = 0;
      env.agt[j].err_pct = 0;
      env.agt[j].w_first_pct = 0;
      env.agt[j].w_first_pct = 0;
      // Short bursts with stalls: the responses that waited for the enable come at a rate the
      // encoder records without an OVERFLOW (the run allows none).
      env.agt[j].len_max = 3;
      env.agt[j].rready_stall_pct = 40;
      env.agt[j].bready_stall_pct = 40;
      env.agt[j].resp_dly_min = 120;
      env.agt[j].resp_dly_max = 200;
      env.agt[j].id_base = 0;
      env.agt[j].id_bits = 4;
      modes[j] = PICK[j];
      env.bus_orphan_ok[j] = 1;
      clear_agent(j);
      wr_at[j].delete();
      wr_mode[j].delete();
      bound[j] = 1024;
      env.bdec[j].dcap = dc;
      none[j] = -1;
    end
    env.clear_expect();
    env.start_capture(0);
    for (int j = 0; j < env.num_taps; j++) begin
      env.wr(env.bte_addr(j, O_BTE_CTRL), 32'h8000_0000);
      env.wr(env.bte_addr(j, O_BTE_STATUS), 32'h18);
      env.wr(env.bte_addr(j, O_BTE_MODE_BOUND), 1024);
      env.wr(env.bte_addr(j, O_BTE_SETTLE), 32'h8000_0000 | settle);
      env.rd_expect(env.bte_addr(j, O_BTE_SETTLE), 32'h8000_0000 | settle, "BTE_SETTLE");
    end
    // Transactions open at the enable.
    // Every address taken and every write's data sent before the port is held: no data
    // burst is in progress at the enable (those would be given to later AWs, a known limit).
    traffic(all_taps(), 6);
    for (int j = 0; j < env.num_taps; j++) begin
      bit busy;
      do begin
        env.wait_sys(1);
        busy = env.agt[j].recs.size() < 6;
        foreach (env.agt[j].recs[i])
        if (env.agt[j].recs[i].dir == axi_txn_rec::WR &&
            env.agt[j].recs[i].cyc_beat.size() != env.agt[j].recs[i].nbeats())
          busy = 1;
      end while (busy);
    end
    for (int j = 0; j < env.num_taps; j++) env.agt[j].freeze = 1;
    env.wait_sys(8);
    for (int j = 0; j < env.num_taps; j++) begin
      env.wr(env.bte_addr(j, O_BTE_CTRL), (32'(dc) << 8) | modes[j]);
      mode_now[j] = modes[j];
      en[j] = env.agt[j].cycle + 12;
    end
    env.wait_sys(30);
    for (int j = 0; j < env.num_taps; j++) begin
      int unsigned open_n;
      open_n = 0;
      foreach (env.agt[j].recs[i]) if (env.agt[j].recs[i].cyc_resp < 0) open_n++;
      $display("tap %0d: enabled with %0d transactions open, en_cyc %0d", j, open_n, en[j]);
      if (open_n == 0) env.fail($sformatf("tap %0d: no transaction open at the enable", j));
      env.agt[j].resp_dly_min = 4;
      env.agt[j].resp_dly_max = 30;
      env.agt[j].id_base = 8;
      env.agt[j].freeze = 0;
    end
    traffic(all_taps(), 6);
    for (int j = 0; j < env.num_taps; j++) env.agt[j].wait_done();
    for (int j = 0; j < env.num_taps; j++) c[j] = en[j] + settle - 100;
    orphans("inside the window", c);
    env.rd(A_ERR_STATUS, v);
    if (v[2]) env.fail($sformatf("ERR_STATUS %08h: tap protocol error inside the window", v));
    for (int j = 0; j < env.num_taps; j++) c[j] = en[j] + settle + 50;
    wait_cycle(c);
    traffic(all_taps(), 4);
    for (int j = 0; j < env.num_taps; j++) env.agt[j].wait_done();
    orphans("after the window", none);
    traffic_wait(all_taps());
    env.stop_capture();
    env.check_capture(0, 0, 1, 0, 1);
    for (int j = 0; j < env.num_taps; j++) begin
      env.bsb[j].en_cyc = en[j];
      env.bsb[j].preen_en = 1;
      env.bsb[j].settle = settle;
    end
    check_bus(all_taps(), 0);
    for (int j = 0; j < env.num_taps; j++) begin
      bus_scoreboard sb;
      bus_decoder d;
      sb = env.bsb[j];
      d = env.bdec[j];
      if (d.n_preen[0] + d.n_preen[1] != sb.n_xm[sb.XM_WR_PREEN] + sb.n_xm[sb.XM_RD_PREEN])
        env.fail($sformatf(
                 "tap %0d: %0d pre-enable responses rebuilt, the tracker rules give %0d",
                 j,
                 d.n_preen[0] + d.n_preen[1],
                 sb.n_xm[sb.XM_WR_PREEN] + sb.n_xm[sb.XM_RD_PREEN]
                 ));
      $display("tap %0d: pre-enable: %0d B, %0d R beats (%0d in the window); %0d orphans after it",
               j, sb.n_xm[sb.XM_WR_PREEN], sb.n_xm[sb.XM_RD_PREEN], sb.n_preen_win,
               sb.n_orphan_late);
      if (sb.n_xm[sb.XM_WR_PREEN] + sb.n_xm[sb.XM_RD_PREEN] <= sb.n_preen_win)
        env.fail($sformatf("tap %0d: no response of a transaction open at the enable", j));
      if (sb.n_preen_win == 0) env.fail($sformatf("tap %0d: no orphan inside the window", j));
      if (sb.n_orphan_late == 0) env.fail($sformatf("tap %0d: no orphan after the window", j));
      env.bus_orphan_ok[j] = 0;
    end
    env.rd(A_ERR_STATUS, v);
    if (!v[2]) env.fail($sformatf("ERR_STATUS %08h: orphans after the window not reported", v));
    env.wr(A_ERR_STATUS, 32'h4);
  endtask
endclass
