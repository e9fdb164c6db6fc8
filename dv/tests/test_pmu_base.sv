// test_pmu_base: base of the performance-monitor tests of tb_dts (frame 24 + j, doc/pmu.rst).
// It programs each tap's monitor from its pmu_model's configuration, writes commands and
// tells the model the cycle in which the monitor accepted each one, reads the snapshot
// registers and compares them with the model, and counts the monitor's events through the
// trigger unit's counters (frame 5, doc/trig.rst, events EVT_MON0 + 4j + w).
// Command cycle: an APB monitor stamps every access with the agents' cycle numbers. A
// system-domain frame that acknowledges one cycle after its request answers in 6 cycles from
// the setup phase T0 (doc/regs_uarch.rst, Access flow and latency: T3 frame request, T4
// ack, T5 PREADY), so the monitor accepts a write in cycle T3 = PREADY cycle - 2; every
// access to frame 24 + j is checked to take exactly those 6 cycles.
class test_pmu_base #(
  int RW = 2
) extends dts_test #(RW);
  // Frame 24 + j (doc/pmu.rst, Registers)
  localparam logic [16:0] A_PMU0 = 17'h18000;
  localparam logic [11:0] O_CTRL = 12'h000;
  localparam logic [11:0] O_CMD = 12'h004;
  localparam logic [11:0] O_STATUS = 12'h008;
  localparam logic [11:0] O_OVF = 12'h00C;
  localparam logic [11:0] O_RD_THRESH = 12'h010;
  localparam logic [11:0] O_WR_THRESH = 12'h014;
  localparam logic [11:0] O_WIN = 12'h020;  // + 0x10 w: BASE_LO, BASE_HI, LIMIT_LO, LIMIT_HI
  localparam logic [11:0] O_RD_BOUND = 12'h080;
  localparam logic [11:0] O_WR_BOUND = 12'h0C0;
  localparam logic [11:0] O_SNAP_CYCLE_LO = 12'h100;
  localparam logic [11:0] O_SNAP_CYCLE_HI = 12'h104;
  localparam logic [11:0] O_SNAP_PEAK = 12'h108;
  localparam logic [11:0] O_SNAP_OVF = 12'h10C;
  localparam logic [11:0] O_SNAP_RD_UNTRK = 12'h110;
  localparam logic [11:0] O_SNAP_WR_UNTRK = 12'h114;
  localparam logic [11:0] O_SNAP_WIN = 12'h120;  // + 0x18 w: RD_COUNT, WR_COUNT, RD_BYTES
  //                                                  LO/HI, WR_BYTES LO/HI
  localparam logic [11:0] O_SNAP_RD_HIST = 12'h180;
  localparam logic [11:0] O_SNAP_WR_HIST = 12'h1C0;
  localparam bit [3:0] CMD_START = 4'b0001;
  localparam bit [3:0] CMD_STOP = 4'b0010;
  localparam bit [3:0] CMD_CLEAR = 4'b0100;
  localparam bit [3:0] CMD_SNAP = 4'b1000;
  // PMU_CTRL fields
  localparam int unsigned CTRL_SAT = 0;
  localparam int unsigned CTRL_WIN_EN = 1;
  localparam int unsigned CTRL_LAT_EV_EN = 4;
  localparam int unsigned CTRL_EN = 5;
  // Frame 0 and frame 5 (doc/registers.rst, doc/trig.rst)
  localparam logic [16:0] A_CFG0 = 17'h00008;
  localparam logic [16:0] A_CFG1 = 17'h0000C;
  localparam logic [16:0] A_TRIG_CTRL = 17'h05000;
  localparam logic [16:0] A_TRIG_STATUS = 17'h05004;
  localparam logic [16:0] A_TRIG_COUNT = 17'h05008;
  localparam logic [16:0] A_CNT_CTRL0 = 17'h05040;  // + 0x10 c
  localparam int unsigned EVT_MON0 = 16;
  localparam int unsigned APB_FRAME_LAT = 6;  // setup to PREADY, inclusive

  int unsigned    hist_bins;
  int unsigned    max_out;
  pmu_model       mdl[4];
  pmu_coverage    cov;
  longint         agt_ofs[4];   // agt[j].cycle - agt[0].cycle
  // APB monitor: the last access completed
  longint         acc_c;        // cycle the frame accepted it (T3), agt[0] numbering
  longint         acc_lat;      // setup to PREADY, cycles
  logic [16:0]    acc_addr;
  int unsigned    n_acc;
  bit             mon_started;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    cov = new();
  endfunction

  function logic [16:0] pmu_addr(int j, logic [11:0] ofs);
    return A_PMU0 + 17'(j) * 17'h01000 + 17'(ofs);
  endfunction

  function bit [3:0] all_taps();
    return 4'((1 << env.num_taps) - 1);
  endfunction

  // Reads the configuration, creates one model per tap and starts the APB monitor.
  task setup();
    logic [31:0] d;
    env.rd(A_CFG0, d);
    max_out = d[23:16];
    env.rd(A_CFG1, d);
    hist_bins = d[15:8];
    if (hist_bins < 2 || hist_bins > 16)
      env.fail($sformatf("CFG1 %08h: HIST_BINS %0d", d, hist_bins));
    for (int j = 0; j < env.num_taps; j++) begin
      mdl[j] = new(env.agt[j], hist_bins, cov);
      mdl[j].verbose = $test$plusargs("PMU_VERBOSE");
      agt_ofs[j] = env.agt[j].cycle - env.agt[0].cycle;
    end
    if (!mon_started) begin
      mon_started = 1;
      fork
        apb_monitor();
      join_none
    end
  endtask

  // Stamps each APB access: values sampled at edge E are those of the cycle that starts at
  // edge E - 1 (the agents' numbering of a handshake completed at edge E - 1 is E - 1).
  protected task apb_monitor();
    longint setup_c;
    bit psel, pen, prdy;
    logic [16:0] addr;
    setup_c = -1;
    forever begin
      @(posedge env.apb.vif.pclk);
      psel = env.apb.vif.psel;
      pen  = env.apb.vif.penable;
      prdy = (env.apb.vif.pready === 1'b1);
      addr = env.apb.vif.paddr;
      #1;
      if (psel && !pen) setup_c = env.agt[0].cycle - 1;
      if (psel && pen && prdy) begin
        acc_c = env.agt[0].cycle - 1 - 2;
        acc_lat = env.agt[0].cycle - 1 - setup_c + 1;
        acc_addr = addr;
        n_acc++;
      end
    end
  endtask

  // Checks the timing of the access just completed to a monitor frame; returns its accept
  // cycle in agt[0] numbering.
  task last_acc(logic [16:0] addr, output longint c);
    #2;
    if (acc_addr != addr)
      env.fail($sformatf("APB monitor: last access %05h, expected %05h", acc_addr, addr));
    if (acc_lat != APB_FRAME_LAT)
      env.fail(
        $sformatf(
        "access to %05h took %0d cycles from setup to PREADY, not %0d", addr, acc_lat, APB_FRAME_LAT
        ));
    c = acc_c;
  endtask

  task pmu_wr(int j, logic [11:0] ofs, logic [31:0] v);
    env.wr(pmu_addr(j, ofs), v);
  endtask

  task pmu_rd(int j, logic [11:0] ofs, output logic [31:0] v);
    env.rd(pmu_addr(j, ofs), v);
  endtask

  // Writes PMU_CMD of tap j and tells its model the accept cycle.
  task pmu_cmd(int j, bit [3:0] cmd);
    longint c;
    cov.sample_cmd(cmd, mdl[j].running);
    pmu_wr(j, O_CMD, 32'(cmd));
    last_acc(pmu_addr(j, O_CMD), c);
    mdl[j].command(c + agt_ofs[j], cmd);
  endtask

  function logic [31:0] ctrl_word(int j, bit en);
    return (32'(mdl[j].sat) << CTRL_SAT) | (32'(mdl[j].win_en) << CTRL_WIN_EN) |
        (32'(mdl[j].lat_ev_en) << CTRL_LAT_EV_EN) | (32'(en) << CTRL_EN);
  endfunction

  // Programs tap j's monitor with its model's configuration, EN set.
  task program_mon(int j);
    pmu_wr(j, O_CTRL, ctrl_word(j, 1));
    pmu_wr(j, O_RD_THRESH, 32'(mdl[j].rd_thresh));
    pmu_wr(j, O_WR_THRESH, 32'(mdl[j].wr_thresh));
    for (int w = 0; w < 3; w++) begin
      logic [11:0] o = O_WIN + 12'(16 * w);
      pmu_wr(j, o, mdl[j].win_base[w][31:0]);
      pmu_wr(j, o + 12'h4, 32'(mdl[j].win_base[w][39:32]));
      pmu_wr(j, o + 12'h8, mdl[j].win_limit[w][31:0]);
      pmu_wr(j, o + 12'hC, 32'(mdl[j].win_limit[w][39:32]));
    end
    for (int i = 0; i < int'(hist_bins) - 1; i++) begin
      pmu_wr(j, O_RD_BOUND + 12'(4 * i), 32'(mdl[j].rd_bound[i]));
      pmu_wr(j, O_WR_BOUND + 12'(4 * i), 32'(mdl[j].wr_bound[i]));
    end
  endtask

  // Random windows for traffic within ADDR_SPAN (addresses below 2^18 or from 2^39 on, see
  // profile_mixed): window 0 every address below 2^39, window 1 a random range that overlaps
  // it, window 2 a range of 16 KiB to 64 KiB among the low addresses.
  function bit [39:0] rand_addr();
    bit [39:0] a = 40'($urandom_range(0, (1 << 18) - 1));
    if ($urandom_range(0, 1)) a[39] = 1'b1;
    return a;
  endfunction

  function void random_windows(int j);
    bit [39:0] a;
    bit [39:0] b;
    mdl[j].win_base[0] = 40'h0;
    mdl[j].win_limit[0] = 40'h7F_FFFF_FFFF;
    a = rand_addr();
    b = rand_addr();
    mdl[j].win_base[1] = (a < b) ? a : b;
    mdl[j].win_limit[1] = (a < b) ? b : a;
    a = 40'($urandom_range(0, (1 << 18) - 1));
    mdl[j].win_base[2] = a;
    mdl[j].win_limit[2] = a + 40'($urandom_range(1 << 14, 1 << 16));
    mdl[j].win_en = 3'b111;
  endfunction

  // Ascending random bounds in 1..span.
  function void random_bounds(int j, int unsigned span);
    for (int d = 0; d < 2; d++) begin
      int unsigned v = 0;
      for (int i = 0; i < int'(hist_bins) - 1; i++) begin
        int unsigned step = $urandom_range(
          1, (span / (hist_bins - 1) < 2) ? 2 : span / (hist_bins - 1)
        );
        v += step;
        if (d == 0) mdl[j].rd_bound[i] = 16'(v);
        else mdl[j].wr_bound[i] = 16'(v);
      end
    end
  endfunction

  // Mixed traffic on tap j: every burst type, narrow and unaligned beats, random strobes,
  // write data before its address, errors, stalls on every channel, out-of-order responses,
  // idle gaps; at most max_out of each direction in flight, so every transaction is tracked.
  function void profile_mixed(int j, int unsigned dly_max);
    axi_tap_agent a = env.agt[j];
    a.id_bits = 4;
    a.max_rd = (max_out < 4) ? max_out : 4;
    a.max_wr = (max_out < 4) ? max_out : 4;
    a.len_max = 15;
    a.rd_pct = 50;
    a.fixed_pct = 15;
    a.wrap_pct = 20;
    a.narrow_pct = 30;
    a.unaligned_pct = 30;
    a.strb_pct = 30;
    a.w_first_pct = 20;
    a.lock_pct = 5;
    a.aw_stall_pct = 10;
    a.w_stall_pct = 10;
    a.ar_stall_pct = 10;
    a.bready_stall_pct = 10;
    a.rready_stall_pct = 10;
    a.awready_stall_pct = 20;
    a.wready_stall_pct = 20;
    a.arready_stall_pct = 20;
    a.b_stall_pct = 10;
    a.r_stall_pct = 10;
    a.resp_dly_min = 1;
    a.resp_dly_max = dly_max;
    a.ooo = 1;
    a.interleave = (j % 2 == 1);
    a.err_pct = 5;
    a.idle_pct = 30;
    a.idle_min = 2;
    a.idle_max = 20;
    a.seq_pct = 40;
    a.near_pct = 30;
    a.addr_mask = 40'h80_0003_FFFF;  // ADDR_SPAN: random addresses below 2^18 or from 2^39
    a.log_cycles = 0;
  endfunction

  // Forgets tap j's records (the port must be idle).
  function void clear_agent(int j);
    if (!env.agt[j].all_done())
      env.fail($sformatf("tap %0d: agent records cleared with traffic open", j));
    env.agt[j].recs.delete();
    env.agt[j].orphans.delete();
    env.agt[j].wgen.delete();
    env.agt[j].cyc_log.delete();
  endfunction

  // Reads tap j's snapshot registers.
  task read_snap(int j, output pmu_model::cnt_t s);
    logic [31:0] lo;
    logic [31:0] hi;
    pmu_rd(j, O_SNAP_CYCLE_LO, lo);
    pmu_rd(j, O_SNAP_CYCLE_HI, hi);
    s.cycle = {hi[15:0], lo};
    pmu_rd(j, O_SNAP_PEAK, lo);
    s.rd_peak = lo[4:0];
    s.wr_peak = lo[20:16];
    pmu_rd(j, O_SNAP_OVF, lo);
    s.ovf = lo[16:0];
    pmu_rd(j, O_SNAP_RD_UNTRK, lo);
    s.rd_untrk = lo;
    pmu_rd(j, O_SNAP_WR_UNTRK, lo);
    s.wr_untrk = lo;
    for (int w = 0; w < 3; w++) begin
      logic [11:0] o = O_SNAP_WIN + 12'(24 * w);
      pmu_rd(j, o, lo);
      s.rd_count[w] = lo;
      pmu_rd(j, o + 12'h4, lo);
      s.wr_count[w] = lo;
      pmu_rd(j, o + 12'h8, lo);
      pmu_rd(j, o + 12'hC, hi);
      s.rd_bytes[w] = {hi[15:0], lo};
      pmu_rd(j, o + 12'h10, lo);
      pmu_rd(j, o + 12'h14, hi);
      s.wr_bytes[w] = {hi[15:0], lo};
    end
    for (int k = 0; k < 16; k++) begin
      s.rd_hist[k] = 0;
      s.wr_hist[k] = 0;
      if (k >= int'(hist_bins)) continue;
      pmu_rd(j, O_SNAP_RD_HIST + 12'(4 * k), lo);
      s.rd_hist[k] = lo;
      pmu_rd(j, O_SNAP_WR_HIST + 12'(4 * k), lo);
      s.wr_hist[k] = lo;
    end
  endtask

  // Compares tap j's snapshot with its model (every counter at the command's cycle); on a
  // mismatch it prints each differing counter, read and expected, then fails.
  task check_snap(int j, string where);
    pmu_model::cnt_t got;
    string e;
    read_snap(j, got);
    e = mdl[j].compare(got, mdl[j].snap);
    if (e != "") begin
      $display("tap %0d %s: snapshot (read/expected):%s", j, where, e);
      env.fail($sformatf("tap %0d %s: snapshot differs from the model", j, where));
    end
  endtask

  // PMU_STATUS against the model: running, EN, an overflow flag, a snapshot taken.
  task check_status(int j, bit en, string where);
    logic [31:0] v;
    logic [3:0] e;
    pmu_rd(j, O_STATUS, v);
    e = {mdl[j].snap_taken, mdl[j].live.ovf != 0, en, mdl[j].running};
    if (v[3:0] !== e)
      env.fail($sformatf("tap %0d %s: PMU_STATUS %08h, expected [3:0] %04b", j, where, v, e));
  endtask

  // Arms the trigger unit with its four counters counting events evts[c] from 0xFFFFFFFF
  // (no trigger condition: it stays armed); counted events are then 0xFFFFFFFF - CNT_VALUE.
  task arm_counters(int unsigned evts[4]);
    env.wr(A_TRIG_CTRL, 32'h0);
    for (int c = 0; c < 4; c++) begin
      env.wr(A_CNT_CTRL0 + 17'(16 * c), 32'(evts[c]) | (32'h1 << 8));
      env.wr(A_CNT_CTRL0 + 17'(16 * c) + 17'h4, 32'hFFFF_FFFF);
    end
    env.wr(A_TRIG_CTRL, 32'h3);
  endtask

  task read_counter(int c, output longint unsigned n);
    logic [31:0] v;
    env.rd(A_CNT_CTRL0 + 17'(16 * c) + 17'h8, v);
    n = 32'hFFFF_FFFF - v;
  endtask

  // Starts n transactions on the taps of mask and waits for them, then idles those ports.
  task traffic(bit [3:0] mask, int unsigned n);
    for (int j = 0; j < env.num_taps; j++) if (mask[j]) env.agt[j].start(n);
  endtask

  task traffic_wait(bit [3:0] mask);
    for (int j = 0; j < env.num_taps; j++) if (mask[j]) env.agt[j].wait_done();
    for (int j = 0; j < env.num_taps; j++) if (mask[j]) env.agt[j].idle();
    env.wait_sys(16);
  endtask

  // Prints what a tap counted, for the log.
  function void report(int j);
    pmu_model::cnt_t s = mdl[j].snap;
    $display("tap %0d: %0d records; snapshot: RD_COUNT %0d/%0d/%0d WR_COUNT %0d/%0d/%0d ", j,
             env.agt[j].recs.size(), s.rd_count[0], s.rd_count[1], s.rd_count[2], s.wr_count[0],
             s.wr_count[1], s.wr_count[2],
             "RD_BYTES[0] %0d WR_BYTES[0] %0d peaks %0d/%0d CYCLE %0d, bounds on %0d/%0d dones, ",
             s.rd_bytes[0], s.wr_bytes[0], s.rd_peak, s.wr_peak, s.cycle, mdl[j].n_on_bound[0],
             mdl[j].n_on_bound[1], "W_EARLY early bursts held %0d times", mdl[j].bound_hits);
  endfunction
endclass
