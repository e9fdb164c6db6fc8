// test_auth_nimon: the performance monitors and the trigger comparators stop while the
// non-invasive debug enable is low and count on from their held values when it returns
// (doc/auth.rst, Non-invasive debug disabled: Monitors and comparators stop; doc/pmu.rst and
// doc/trig.rst, SoC non-invasive debug enable), auth_required_i = 0.
// Every tap's monitor runs (random windows, bounds and thresholds, latency events on) and
// the trigger unit counts, on its four counters, comparator 0's hits, comparator 2's hits, the
// window-0 hits of tap 0's monitor and its latency events. Comparators (CMODE_IN over every
// value, so every lane hits): 0 on tap 0's read-address handshakes, 1 on its write-address
// handshakes, 2 on core 0's retired pcs, 3 on the last core's retired pcs. Three phases of
// random bus traffic on every tap and random retirement on every core, each ended and quiet
// before the pin changes: phase 0 with the enable high, phase 1 with it low, phase 2 high
// again (+N transactions per tap and phase, +N_RET events per core and phase).
// Expected values, from the page and the testbench's models, never from the design:
// * monitors: pmu_model given a STOP where the system domain sees the enable fall and a START
//   where it sees it rise (the page: as if stopped, counting on from the held values; the
//   traffic is quiet around both, so only CYCLE depends on the synchronizer's 2 to 3 edges:
//   CYCLE is checked within +-CYC_TOL cycles of the model, every other counter exactly);
//   PMU_STATUS still shows the monitor running while the enable is low;
// * CMP_HITS: the handshakes (comparators 0, 1) and the non-trap slots (2, 3) of phases 0
//   and 2 only;
// * trigger counters: comparator hits as CMP_HITS, monitor events as the model's pulses (no
//   event of phase 1 reaches the trigger unit);
// * after phase 1 the snapshot taken with the enable low equals the one taken before the
//   fall (nothing counted, CYCLE held within the tolerance).
class test_auth_nimon #(
  int RW = 2
) extends test_pmu_base #(RW);
  localparam logic [16:0] A_TRIG = 17'h05000;
  localparam int unsigned CYC_TOL = 4;  // CYCLE tolerance: the synchronizer's edges and one
  localparam int unsigned CSRC_PC = 0;
  localparam int unsigned CSRC_AR = 1;
  localparam int unsigned CSRC_AW = 2;
  localparam int unsigned CMODE_IN = 1;
  localparam int unsigned EVT_CMP0 = 0;  // doc/trig.rst, Events

  virtual auth_soc_if aif;
  auth_cov            acov;
  longint unsigned    exp_hits[4];  // per comparator 0..3
  longint             ph_lo[3];     // agent cycle range of each phase's traffic
  longint             ph_hi[3];

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    acov = new();
  endfunction

  function void connect_auth(virtual auth_soc_if v);
    aif = v;
  endfunction

  function logic [16:0] cmp_addr(int k, int r);
    return A_TRIG + 17'h100 + 17'(32 * k) + 17'(4 * r);
  endfunction

  // Comparator k: CMODE_IN over [0, 2^64 - 1] on src/idx (EN rising clears CMP_HITS).
  task set_cmp_all(int k, int unsigned src, int unsigned idx);
    env.wr(cmp_addr(k, 1), 32'h0);
    env.wr(cmp_addr(k, 2), 32'h0);
    env.wr(cmp_addr(k, 3), 32'hFFFF_FFFF);
    env.wr(cmp_addr(k, 4), 32'hFFFF_FFFF);
    env.wr(cmp_addr(k, 0), 32'h1 | (32'(CMODE_IN) << 1) | (32'(src) << 4) | (32'(idx) << 8));
  endtask

  // The pin, at a system edge; returns tap 0's agent cycle of that edge.
  task set_niden(bit v, output longint c);
    env.wait_sys(1);
    aif.niden <= v;
    c = env.agt[0].cycle;
    env.wait_sys(40);  // every domain's synchronizer
  endtask

  // One phase: traffic on every tap and a random stream on every core, all ended.
  task phase(int p, int unsigned n, int unsigned n_ret, bit counted);
    int unsigned rd_n;
    int unsigned wr_n;
    int unsigned n0;
    ph_lo[p] = env.agt[0].cycle;
    for (int j = 0; j < env.num_taps; j++) env.agt[j].start(n);
    for (int c = 0; c < env.num_cores; c++) env.rt[c].gen_random(n_ret, 100 * p + c + 7);
    env.run_cores(all_cores());
    traffic_wait(all_taps());
    env.wait_sys(40);
    ph_hi[p] = env.agt[0].cycle;
    rd_n = 0;
    wr_n = 0;
    foreach (env.agt[0].recs[i]) begin
      axi_txn_rec t = env.agt[0].recs[i];
      if (t.cyc_addr < ph_lo[p] || t.cyc_addr > ph_hi[p] || t.orphan) continue;
      if (t.dir == axi_txn_rec::RD) rd_n++;
      else wr_n++;
    end
    if (rd_n == 0 || wr_n == 0)
      env.fail($sformatf(
               "phase %0d: tap 0 had %0d reads, %0d writes: the test checks nothing", p, rd_n, wr_n
               ));
    n0 = env.rt[0].retired_pcs.size();
    if (counted) begin
      exp_hits[0] += rd_n;
      exp_hits[1] += wr_n;
      exp_hits[2] += n0;
      exp_hits[3] += env.rt[env.num_cores-1].retired_pcs.size();
    end
    $display("auth_nimon: phase %0d (%s): tap 0 %0d reads %0d writes, core 0 %0d instructions", p,
             counted ? "counted" : "enable low", rd_n, wr_n, n0);
  endtask

  // Snapshot of tap j against its model; CYCLE within CYC_TOL.
  task check_snap_tol(int j, string where);
    pmu_model::cnt_t got;
    pmu_model::cnt_t e;
    string           s;
    read_snap(j, got);
    e = mdl[j].snap;
    $display("auth_nimon: tap %0d %s: CYCLE %0d, model %0d (read - model %0d)", j, where,
             got.cycle, e.cycle, longint'(got.cycle) - longint'(e.cycle));
    if (got.cycle + CYC_TOL >= e.cycle && got.cycle <= e.cycle + CYC_TOL) got.cycle = e.cycle;
    s = mdl[j].compare(got, e);
    if (s != "") begin
      $display("tap %0d %s: snapshot (read/expected):%s", j, where, s);
      env.fail($sformatf("tap %0d %s: snapshot differs from the model", j, where));
    end
  endtask

  task check_hits(string where);
    logic [31:0] d;
    for (int k = 0; k < 4; k++) begin
      env.rd(cmp_addr(k, 6), d);
      if (64'(d) != exp_hits[k])
        env.fail($sformatf("%s: CMP_HITS_%0d %0d, expected %0d", where, k, d, exp_hits[k]));
    end
  endtask

  virtual task run();
    int unsigned     n;
    int unsigned     n_ret;
    int unsigned     evts[4];
    longint          c_fall;
    longint          c_rise;
    pmu_model::cnt_t held[4];
    setup();
    n = arg_int("N", 120);
    n_ret = arg_int("N_RET", 300);
    for (int c = 0; c < env.num_cores; c++) env.rt[c].bubble_pct = 30;
    for (int j = 0; j < env.num_taps; j++) begin
      profile_mixed(j, 10);
      env.agt[j].err_pct = 0;
      random_windows(j);
      random_bounds(j, 30);
      mdl[j].rd_thresh = 16'($urandom_range(6, 16));
      mdl[j].wr_thresh = 16'($urandom_range(6, 16));
      mdl[j].lat_ev_en = 1;
      program_mon(j);
    end
    env.wait_sys(8);
    for (int j = 0; j < env.num_taps; j++) clear_agent(j);
    set_cmp_all(0, CSRC_AR, 0);
    set_cmp_all(1, CSRC_AW, 0);
    set_cmp_all(2, CSRC_PC, 0);
    set_cmp_all(3, CSRC_PC, env.num_cores - 1);
    evts = '{EVT_CMP0 + 0, EVT_CMP0 + 2, EVT_MON0 + 0, EVT_MON0 + 3};
    arm_counters(evts);
    env.wait_sys(20);
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_START);
    // Phase 0: enable high.
    phase(0, n, n_ret, 1);
    check_hits("phase 0");
    for (int j = 0; j < env.num_taps; j++) begin
      pmu_cmd(j, CMD_SNAP);
      check_snap(j, "phase 0");
    end
    // Phase 1: enable low; the system domain sees it 2 to 3 edges after the pin.
    set_niden(0, c_fall);
    for (int j = 0; j < env.num_taps; j++) begin
      mdl[j].command(c_fall + 2, CMD_STOP);
      held[j] = mdl[j].live;
    end
    acov.sample_gate(auth_cov::GATE_NI_MON);
    acov.sample_gate(auth_cov::GATE_NI_CMP);
    phase(1, n, n_ret, 0);
    check_hits("phase 1, enable low");
    for (int j = 0; j < env.num_taps; j++) begin
      // The monitor still shows the running state that software set.
      logic [31:0] v;
      pmu_rd(j, O_STATUS, v);
      if (v[0] !== 1'b1) env.fail($sformatf("tap %0d: PMU_STATUS %08h with the enable low", j, v));
      // A snapshot with the enable low: the model is stopped, so it gives the held values.
      pmu_wr(j, O_CMD, 32'(CMD_SNAP));
      mdl[j].snap = held[j];
      mdl[j].snap_taken = 1;
      check_snap_tol(j, "phase 1, snapshot with the enable low");
    end
    // Phase 2: enable high again, counting on from the held values.
    set_niden(1, c_rise);
    for (int j = 0; j < env.num_taps; j++) mdl[j].command(c_rise + 2, CMD_START);
    phase(2, n, n_ret, 1);
    for (int j = 0; j < env.num_taps; j++) begin
      pmu_cmd(j, CMD_SNAP);
      check_snap_tol(j, "phase 2, after the enable returned");
      report(j);
    end
    check_hits("phase 2");
    for (int c = 0; c < 4; c++) begin
      longint unsigned got;
      longint unsigned e;
      read_counter(c, got);
      case (c)
        0: e = exp_hits[0];
        1: e = exp_hits[2];
        2: e = mdl[0].n_win_pulse[0];
        default: e = mdl[0].n_lat_pulse;
      endcase
      $display("auth_nimon: trigger counter %0d (event %0d): %0d counted, %0d expected", c,
               evts[c], got, e);
      if (got != e)
        env.fail($sformatf(
                 "trigger counter %0d (event %0d): %0d events, expected %0d", c, evts[c], got, e));
      if (e == 0) env.fail($sformatf("event %0d never counted: the test checks nothing", evts[c]));
    end
    $display("auth_nimon: CMP_HITS %0d %0d %0d %0d, nothing counted while the enable was low",
             exp_hits[0], exp_hits[1], exp_hits[2], exp_hits[3]);
  endtask
endclass
