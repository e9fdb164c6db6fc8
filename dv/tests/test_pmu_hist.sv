// test_pmu_hist: latency histograms against programmed bounds. Short bursts and short
// response delays on every tap give latencies of a few cycles; phase 1 programs ascending
// bounds 2, 3, 4, ... one cycle apart (so many latencies fall exactly on a bound and the
// rule BOUND[k-1] <= L < BOUND[k] is checked at both edges of every bin), phase 2 bounds
// out of order (random values, some equal) after STOP, with new thresholds; each phase ends
// with STOP and SNAPSHOT checked against the model, and phase 1 has a SNAPSHOT with CLEAR
// during traffic. The latency events of tap +TAP are counted by the trigger unit (EVT_MON0 +
// 4 TAP + 3, also the window-hit events of its windows) and compared with the model. Fails
// when no counted done of a direction had its latency on a bound. Phase 3: START with STOP
// (STOP wins), then window edges (see window_edges).
class test_pmu_hist #(
  int RW = 2
) extends test_pmu_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function void short_traffic(int j);
    profile_mixed(j, 6);
    env.agt[j].len_max = 3;
    env.agt[j].idle_pct = 50;
  endfunction

  // Phase 3, window edges: single full-width beats at sequential addresses, so the next
  // addresses of each direction follow from the record (the end of the last one driven,
  // aligned to 8 bytes, then 8 bytes apart). Window
  // 0 covers reads 5 to 10 from its base to its limit exactly, window 1 writes 5 to 10, window
  // 2 the reads one byte inside window 0's edges (reads 6 to 9): every edge is hit exactly
  // and one byte outside.
  task window_edges();
    bit [39:0] ra;
    bit [39:0] wa;
    int unsigned nr;
    int unsigned nw;
    for (int j = 0; j < env.num_taps; j++) begin
      axi_tap_agent a = env.agt[j];
      axi_txn_rec last_r = null;
      axi_txn_rec last_w = null;
      foreach (a.recs[i]) if (a.recs[i].dir == axi_txn_rec::RD) last_r = a.recs[i];
      if (a.wgen.size() > 0) last_w = a.wgen[a.wgen.size()-1];
      if (last_r == null || last_w == null) env.fail($sformatf("tap %0d: no earlier traffic", j));
      // the agent's next address, aligned down to the 8-byte beats driven from now on
      ra = (last_r.beat_addr(last_r.len) + 40'(1 << last_r.size)) & ~40'h7;
      wa = (last_w.beat_addr(last_w.len) + 40'(1 << last_w.size)) & ~40'h7;
      mdl[j].win_base[0] = ra + 40'(5 * 8);
      mdl[j].win_limit[0] = ra + 40'(10 * 8);
      mdl[j].win_base[1] = wa + 40'(5 * 8);
      mdl[j].win_limit[1] = wa + 40'(10 * 8);
      mdl[j].win_base[2] = ra + 40'(5 * 8 + 1);
      mdl[j].win_limit[2] = ra + 40'(10 * 8 - 1);
      mdl[j].win_en = 3'b111;
      program_mon(j);
      a.seq_pct = 100;
      a.len_max = 0;
      a.narrow_pct = 0;
      a.unaligned_pct = 0;
      a.fixed_pct = 0;
      a.wrap_pct = 0;
      a.lock_pct = 0;
      a.idle_pct = 0;
    end
    for (int j = 0; j < env.num_taps; j++) begin
      clear_agent(j);
      pmu_cmd(j, CMD_CLEAR | CMD_START);
    end
    traffic(all_taps(), 40);
    traffic_wait(all_taps());
    for (int j = 0; j < env.num_taps; j++) begin
      pmu_cmd(j, CMD_STOP | CMD_SNAP);
      check_snap(j, "window edges, STOP with SNAPSHOT");
      nr = 0;
      nw = 0;
      foreach (env.agt[j].recs[i])
      if (env.agt[j].recs[i].dir == axi_txn_rec::RD) nr++;
      else nw++;
      $display("tap %0d window edges: %0d reads, %0d writes; RD_COUNT[0] %0d, WR_COUNT[1] %0d, ",
               j, nr, nw, mdl[j].snap.rd_count[0], mdl[j].snap.wr_count[1], "RD_COUNT[2] %0d",
               mdl[j].snap.rd_count[2]);
      if (nr < 11 || nw < 11) env.fail($sformatf("tap %0d: too few transactions for the edges", j));
      if (mdl[j].snap.rd_count[0] != 6 || mdl[j].snap.wr_count[1] != 6 ||
          mdl[j].snap.rd_count[2] != 4)
        env.fail($sformatf("tap %0d: the model does not give the edge counts 6, 6, 4", j));
    end
  endtask

  virtual task run();
    int unsigned n;
    int unsigned tsel;
    int unsigned evts[4];
    setup();
    n = arg_int("N", 100);
    tsel = arg_int("TAP", 0) % env.num_taps;
    for (int j = 0; j < env.num_taps; j++) begin
      short_traffic(j);
      random_windows(j);
      for (int i = 0; i < int'(hist_bins) - 1; i++) begin
        mdl[j].rd_bound[i] = 16'(2 + i + j % 2);
        mdl[j].wr_bound[i] = 16'(3 + i + j % 2);
      end
      mdl[j].rd_thresh = 16'($urandom_range(3, 8));
      mdl[j].wr_thresh = 16'($urandom_range(4, 10));
      mdl[j].lat_ev_en = 1;
      program_mon(j);
    end
    env.wait_sys(8);
    for (int j = 0; j < env.num_taps; j++) clear_agent(j);
    for (int w = 0; w < 4; w++) evts[w] = EVT_MON0 + 4 * tsel + w;
    arm_counters(evts);
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_START);
    traffic(all_taps(), n);
    env.wait_sys(400);
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_SNAP | CMD_CLEAR);
    for (int j = 0; j < env.num_taps; j++) check_snap(j, "phase 1, SNAPSHOT with CLEAR");
    traffic_wait(all_taps());
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_STOP | CMD_SNAP);
    for (int j = 0; j < env.num_taps; j++) begin
      check_snap(j, "phase 1, STOP with SNAPSHOT");
      report(j);
      if (mdl[j].n_on_bound[0] == 0 || mdl[j].n_on_bound[1] == 0)
        env.fail($sformatf("tap %0d: no read or no write latency fell on a bound", j));
    end
    // phase 2: bounds out of order, new thresholds, CLEAR and START in one write
    for (int j = 0; j < env.num_taps; j++) begin
      for (int i = 0; i < int'(hist_bins) - 1; i++) begin
        mdl[j].rd_bound[i] = 16'($urandom_range(1, 14));
        mdl[j].wr_bound[i] = 16'($urandom_range(1, 14));
      end
      mdl[j].rd_thresh = 16'($urandom_range(2, 12));
      mdl[j].wr_thresh = 16'($urandom_range(2, 12));
      program_mon(j);
    end
    // START with STOP in one write: STOP wins
    for (int j = 0; j < env.num_taps; j++) begin
      pmu_cmd(j, CMD_START | CMD_STOP);
      check_status(j, 1, "START with STOP");
    end
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_CLEAR | CMD_START);
    traffic(all_taps(), n);
    traffic_wait(all_taps());
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_STOP | CMD_SNAP);
    for (int j = 0; j < env.num_taps; j++) begin
      check_snap(j, "phase 2 (bounds out of order), STOP with SNAPSHOT");
      report(j);
    end
    window_edges();
    for (int c = 0; c < 4; c++) begin
      longint unsigned got;
      longint unsigned e;
      read_counter(c, got);
      e = (c < 3) ? mdl[tsel].n_win_pulse[c] : mdl[tsel].n_lat_pulse;
      $display("tap %0d event %0d: %0d counted by the trigger unit, %0d expected", tsel, evts[c],
               got, e);
      if (got != e)
        env.fail(
          $sformatf(
          "trigger counter %0d (event %0d): %0d events, the model gives %0d", c, evts[c], got, e));
    end
    if (mdl[tsel].n_lat_pulse == 0) env.fail("no latency event: the test checks nothing");
  endtask
endclass
