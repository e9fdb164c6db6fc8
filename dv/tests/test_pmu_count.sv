// test_pmu_count: windows, transfer and byte counts, histograms, peaks and CYCLE with random
// traffic on every tap at once (every burst type, narrow and unaligned beats, random strobes,
// write data before its address, errors, stalls, out-of-order responses). Each tap's monitor
// gets random overlapping windows, random ascending bounds and thresholds with latency
// events on; START, then +SNAPS snapshots during traffic at random instants (of every three:
// SNAPSHOT; SNAPSHOT with CLEAR; CLEAR, START while running, SNAPSHOT), each compared whole
// with the model at the cycle the command was accepted (an atomic snapshot: every counter
// consistent with that one cycle); after the traffic START with STOP (STOP wins), SNAPSHOT,
// STOP and STOP with SNAPSHOT while stopped; traffic while stopped and a SNAPSHOT that must
// not change. The window-hit and
// latency events of tap +TAP reach the trigger unit: its four counters count events
// EVT_MON0 + 4 TAP + w (w = 0..2) and EVT_MON0 + 4 TAP + 3 against the model's pulses.
class test_pmu_count #(
  int RW = 2
) extends test_pmu_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned n;
    int unsigned snaps;
    int unsigned tsel;
    int unsigned evts[4];
    pmu_model::cnt_t keep[4];
    setup();
    n = arg_int("N", 500);
    snaps = arg_int("SNAPS", 4);
    tsel = arg_int("TAP", 0) % env.num_taps;
    for (int j = 0; j < env.num_taps; j++) begin
      profile_mixed(j, 12);
      random_windows(j);
      random_bounds(j, 30);
      mdl[j].rd_thresh = 16'($urandom_range(6, 20));
      mdl[j].wr_thresh = 16'($urandom_range(6, 20));
      mdl[j].lat_ev_en = 1;
      program_mon(j);
    end
    env.wait_sys(8);
    for (int j = 0; j < env.num_taps; j++) begin
      clear_agent(j);
      check_status(j, 1, "enabled");
    end
    for (int w = 0; w < 4; w++) evts[w] = EVT_MON0 + 4 * tsel + w;
    arm_counters(evts);
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_START);
    for (int j = 0; j < env.num_taps; j++) check_status(j, 1, "started");
    traffic(all_taps(), n);
    for (int s = 0; s < snaps; s++) begin
      env.wait_sys($urandom_range(150, 500));
      if (s % 3 == 2) begin
        // CLEAR alone, then a START while running (no change), then the snapshot
        for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_CLEAR);
        for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_START);
        env.wait_sys($urandom_range(20, 150));
      end
      for (int j = 0; j < env.num_taps; j++)
      pmu_cmd(j, (s % 3 == 1) ? CMD_SNAP | CMD_CLEAR : CMD_SNAP);
      for (int j = 0; j < env.num_taps; j++) begin
        check_snap(j, $sformatf("snapshot %0d during traffic", s));
        report(j);
      end
    end
    traffic_wait(all_taps());
    // START with STOP while running: STOP wins; then the snapshot, a STOP while stopped and
    // STOP with SNAPSHOT while stopped change nothing
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_START | CMD_STOP);
    for (int j = 0; j < env.num_taps; j++) begin
      pmu_cmd(j, CMD_SNAP);
      check_snap(j, "START with STOP, then SNAPSHOT");
      check_status(j, 1, "stopped");
      pmu_cmd(j, CMD_STOP);
      pmu_cmd(j, CMD_STOP | CMD_SNAP);
      check_snap(j, "STOP, STOP with SNAPSHOT while stopped");
      check_status(j, 1, "stopped");
      report(j);
      keep[j] = mdl[j].snap;
    end
    // traffic while stopped counts nothing
    traffic(all_taps(), 20);
    traffic_wait(all_taps());
    for (int j = 0; j < env.num_taps; j++) begin
      pmu_cmd(j, CMD_SNAP);
      if (mdl[j].compare(mdl[j].snap, keep[j]) != "")
        env.fail($sformatf("tap %0d: the model counted while stopped", j));
      check_snap(j, "SNAPSHOT while stopped");
    end
    // the monitor's events at the trigger unit
    for (int c = 0; c < 4; c++) begin
      longint unsigned got;
      longint unsigned e;
      read_counter(c, got);
      e = (c < 3) ? mdl[tsel].n_win_pulse[c] : mdl[tsel].n_lat_pulse;
      $display("tap %0d event %0d (%s): %0d counted by the trigger unit, %0d expected", tsel,
               evts[c], (c < 3) ? $sformatf("window %0d hit", c) : "latency over", got, e);
      if (got != e)
        env.fail(
          $sformatf(
          "trigger counter %0d (event %0d): %0d events, the model gives %0d", c, evts[c], got, e));
      if (e == 0) env.fail($sformatf("event %0d never occurred: the test checks nothing", evts[c]));
    end
    for (int j = 0; j < env.num_taps; j++)
      for (int w = 0; w < 3; w++)
        if (mdl[j].n_win_pulse[w] == 0)
          env.fail($sformatf("tap %0d: no counted start in window %0d", j, w));
  endtask
endclass
