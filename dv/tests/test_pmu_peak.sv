// test_pmu_peak: peak occupancy and untracked transactions. Phase 1: every tap keeps up to
// MAX_OUTSTANDING single-beat reads and writes in flight with responses 30 to 60 cycles
// late, so the occupancy of each direction reaches the table size; a SNAPSHOT during the
// ramp and STOP with SNAPSHOT after it, against the model's levels (RD_PEAK, WR_PEAK) and
// every counter; the peak must reach MAX_OUTSTANDING. Phase 2 (CLEAR, START): 16 IDs and up
// to 2 MAX_OUTSTANDING + 2 in flight per direction, so the tables fill and starts are
// untracked; which ones is given by bus_scoreboard's independent model of the tracker's
// tables (doc/axi_tracker.rst, Full table and untracked transactions) from the agent's
// per-cycle log; RD_UNTRK, WR_UNTRK, the peaks and the counts of the tracked transactions
// against the model, with at least one untracked start per direction.
class test_pmu_peak #(
  int RW = 2
) extends test_pmu_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function void deep(int j, int unsigned inflight, int unsigned ids, int unsigned dmin,
                     int unsigned dmax);
    axi_tap_agent a;
    profile_mixed(j, dmax);
    a = env.agt[j];
    a.id_bits = ids;
    a.max_rd = inflight;
    a.max_wr = inflight;
    a.len_max = 0;
    a.lock_pct = 0;
    a.resp_dly_min = dmin;
    a.resp_dly_max = dmax;
    a.idle_pct = 0;
    a.aw_stall_pct = 0;
    a.ar_stall_pct = 0;
    a.awready_stall_pct = 0;
    a.arready_stall_pct = 0;
  endfunction

  virtual task run();
    int unsigned n;
    bus_scoreboard sb;
    setup();
    n = arg_int("N", 60);
    for (int j = 0; j < env.num_taps; j++) begin
      deep(j, max_out, 4, 30, 60);
      random_windows(j);
      random_bounds(j, 90);
      program_mon(j);
    end
    env.wait_sys(8);
    for (int j = 0; j < env.num_taps; j++) clear_agent(j);
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_START);
    traffic(all_taps(), n);
    env.wait_sys(60);
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_SNAP);
    for (int j = 0; j < env.num_taps; j++) check_snap(j, "phase 1, SNAPSHOT during the ramp");
    traffic_wait(all_taps());
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_STOP | CMD_SNAP);
    for (int j = 0; j < env.num_taps; j++) begin
      check_snap(j, "phase 1, STOP with SNAPSHOT");
      report(j);
      if (mdl[j].snap.rd_peak != max_out || mdl[j].snap.wr_peak != max_out)
        env.fail($sformatf(
                 "tap %0d: peaks %0d/%0d: the stimulus did not fill the tables (%0d)",
                 j,
                 mdl[j].snap.rd_peak,
                 mdl[j].snap.wr_peak,
                 max_out
                 ));
    end
    // phase 2: more in flight than the tables hold
    for (int j = 0; j < env.num_taps; j++) begin
      clear_agent(j);
      deep(j, 2 * max_out + 2, 16, 60, 90);
      env.agt[j].log_cycles = 1;
    end
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_CLEAR | CMD_START);
    traffic(all_taps(), n);
    traffic_wait(all_taps());
    sb = new();
    for (int j = 0; j < env.num_taps; j++) begin
      int unsigned nu[2];
      sb.build_expected(env.agt[j], max_out);
      mdl[j].untrk = sb.exp_untrk;
      nu = '{0, 0};
      foreach (env.agt[j].recs[i])
      if (!mdl[j].tracked(env.agt[j].recs[i])) nu[env.agt[j].recs[i].dir==axi_txn_rec::WR]++;
      $display("tap %0d: %0d reads and %0d writes untracked by the tracker rules", j, nu[0], nu[1]);
      if (nu[0] == 0 || nu[1] == 0) env.fail($sformatf("tap %0d: the tables never filled", j));
      pmu_cmd(j, CMD_STOP | CMD_SNAP);
      check_snap(j, "phase 2 (tables full), STOP with SNAPSHOT");
      report(j);
    end
  endtask
endclass
