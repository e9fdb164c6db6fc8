// tb_ts: unit test of the timestamp generator idl_ts_gen (trace clock) and NDST idl_ts_sync
// receivers in asynchronous destination clocks, from doc/architecture.rst (Timestamp),
// doc/timestamp.rst (lag and skew bound, stop and load) and doc/registers.rst (frame 1).
// Destinations, drawn from the seed: a 450 MHz core clock; a 400 MHz system clock at the
//   trace period whose phase drifts by a random walk; a clock at the trace period with a
//   fixed phase (edges on the trace edges, or anywhere); a random slower and a random faster
//   clock; a clock at an exact ratio (1:2, 2:1, 3:2, 4:5, 5:4, 3:4) to the trace clock. Trace
//   clock 400 MHz. Each Gray bit reaches each receiver through its own transport delay (up
//   to a quarter of the shorter period), a bit-to-bit skew the Gray code must tolerate.
// Checks on every destination edge (outside a window after a load or a reset): the value is
//   one the generator held, never decreasing except across the 48-bit wrap; its age when
//   first shown is at least 3 Td + Tt and it is replaced no later than 5 Td + Tt after the
//   generator left it; the value is never older than what the count held 5 Td + Tt before;
//   two destinations differ by at most 5 Td(slower) + Tt; no decrease after a receiver's
//   own reset. Generator: advances by one per cycle while TS_CTRL.EN is set and stop_i low,
//   holds otherwise; ts_gray_o is the code of the previous count and changes one bit per
//   cycle except after a load or reset. Register bus: ack exactly one cycle after req,
//   one ack per access, with req dropped in the ack cycle or held into the next.
// Tests, one per file (dv/ts/ts_test_*.svh), selected by +TEST=: regs, cdc, stop, reset, all.
//   Seed: +seed=N. Figures: FIGURE ts_skew_max (450 MHz and 400 MHz domains, ns), lag range
//   per destination in destination cycles. Coverage: dv/ts/ts_cov.svh.
module tb_ts #(
  parameter int unsigned NUM_CORES       = 4,      // configuration of idl_dts (unused here)
  parameter int unsigned RETIRE_WIDTH    = 2,
  parameter int unsigned NUM_TAPS        = 4,
  parameter int unsigned MAX_OUTSTANDING = 16,
  parameter int unsigned DICT_ENTRIES    = 16,
  parameter int unsigned FUNNEL_W        = 64,
  parameter int unsigned SINK_BYTES      = 32768,
  parameter int unsigned HIST_BINS       = 16,
  parameter int unsigned TP_MAX_W        = 16,     // release 2 (unused here)
  parameter int unsigned DTRACE          = 1,      // release 2 (unused here)
  parameter int unsigned TS_LINK         = 1,      // release 2 (unused here)
  parameter int unsigned AUTH            = 1       // release 2 (unused here)
);
  timeunit 1ps; timeprecision 1ps;
  import idl_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Clocks (periods in ps)
  // ---------------------------------------------------------------------------------------
  localparam int NDST = 6;
  localparam int TT_HALF = 1250;  // trace clock 400 MHz
  localparam int TT = 2 * TT_HALF;
  localparam int CORE_T = 2222;  // core clock 450 MHz
  localparam int DRIFT_FLIP = 1000;  // the drift changes direction once in so many cycles
  // The receiver (doc/timestamp.rst, Receiver and Lag and skew bound): two synchronizer flops
  // and two conversion registers, so its value lags the count by at least LAG_LO_TD and at
  // most LAG_HI_TD destination periods plus one trace period.
  localparam int RX_EDGES = 4;  // destination edges from a Gray sample to ts_o
  localparam int LAG_LO_TD = 3;
  localparam int LAG_HI_TD = 5;
  // destination kinds, one destination each
  localparam int DK_CORE = 0;  // 450 MHz core domain
  localparam int DK_DRIFT = 1;  // trace period, phase drifting (400 MHz system domain)
  localparam int DK_EQUAL = 2;  // trace period, fixed phase
  localparam int DK_SLOW = 3;  // random period above the trace period
  localparam int DK_FAST = 4;  // random period below the trace period
  localparam int DK_RATIO = 5;  // exact ratio to the trace period
  localparam int STATED_A = DK_CORE;  // the stated figure: 450 MHz against 400 MHz
  localparam int STATED_B = DK_DRIFT;

  // Frame 1 offsets (doc/registers.rst)
  localparam logic [11:0] A_CTRL = 12'h000;
  localparam logic [11:0] A_VAL_LO = 12'h004;
  localparam logic [11:0] A_VAL_HI = 12'h008;
  localparam logic [11:0] A_LOAD_LO = 12'h00C;
  localparam logic [11:0] A_LOAD_HI = 12'h010;
  localparam logic [47:0] TS_MAX = '1;
  localparam longint WATCHDOG_PS = 64'd4_000_000_000;  // 4 ms of simulated time

  int    td_nom    [NDST];  // nominal period
  int    td_min    [NDST];  // shortest and longest period (the drifting clock varies)
  int    td_max    [NDST];
  int    dst_phase [NDST];  // time of the first rising edge
  int    drift_max;         // largest period change of the drifting clock per cycle
  int    wire_dly  [NDST][TS_W];  // transport delay of each Gray bit into each receiver
  bit    clk_cfg_done = 0;
  bit    rx_kick = 0;       // toggled to copy the Gray code into the delayed crossing

  function automatic string dst_name(int k);
    string s;
    case (k)
      DK_CORE:  s = "core";
      DK_DRIFT: s = "drift";
      DK_EQUAL: s = "equal";
      DK_SLOW:  s = "slow";
      DK_FAST:  s = "fast";
      default:  s = "ratio";
    endcase
    return $sformatf("%s-%0dps", s, td_nom[k]);
  endfunction

  logic tclk;
  logic dclk [NDST];
  logic t_rst_n;
  logic d_rst_n [NDST];
  logic stop;
  logic [TS_W-1:0] gen_ts;
  logic [TS_W-1:0] gen_gray;
  logic [TS_W-1:0] rx_gray [NDST];  // gen_gray after the per-bit wire delays
  logic [TS_W-1:0] dst_ts [NDST];

  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();

  initial begin
    tclk = 1'b0;
    forever #(TT_HALF) tclk = ~tclk;
  end

  // Draw the destination clocks from the seed (before any destination edge).
  task automatic setup_clocks();
    int ratio_t[6] = '{2 * TT, TT / 2, 3 * TT / 2, 4 * TT / 5, 5 * TT / 4, 3 * TT / 4};
    td_nom[DK_CORE] = CORE_T;
    td_nom[DK_DRIFT] = TT;
    td_nom[DK_EQUAL] = TT;
    td_nom[DK_SLOW] = $urandom_range(TT + 1, 5 * TT);
    td_nom[DK_FAST] = $urandom_range(TT / 4, TT - 1);
    td_nom[DK_RATIO] = ratio_t[$urandom_range(0, 5)];
    drift_max = $urandom_range(1, 4);
    for (int k = 0; k < NDST; k++) begin
      td_min[k] = td_nom[k];
      td_max[k] = td_nom[k];
      dst_phase[k] = $urandom_range(0, td_nom[k] - 1);
    end
    td_min[DK_DRIFT] = TT - drift_max;
    td_max[DK_DRIFT] = TT + drift_max;
    // trace rising edges are at TT_HALF + n TT: coincident rising edges, coincident with the
    // trace falling edges, or anywhere
    case ($urandom_range(
      0, 2
    ))
      0: dst_phase[DK_EQUAL] = TT_HALF;
      1: dst_phase[DK_EQUAL] = TT;
      default: dst_phase[DK_EQUAL] = $urandom_range(1, TT - 1);
    endcase
    for (int k = 0; k < NDST; k++) begin
      int m;
      m = (td_min[k] < TT) ? td_min[k] : TT;
      for (int i = 0; i < TS_W; i++) wire_dly[k][i] = $urandom_range(0, m / 4);
      $display("tb_ts: destination %0d %s: period %0d..%0d ps, first edge at %0d ps", k, dst_name(k
               ), td_min[k], td_max[k], dst_phase[k]);
    end
  endtask

  for (genvar k = 0; k < NDST; k++) begin : g_dclk
    initial begin
      int dir;
      int p;
      dclk[k] = 1'b0;
      wait (clk_cfg_done);
      #(dst_phase[k]);
      dir = 1;
      forever begin
        p = td_nom[k];
        if (k == DK_DRIFT) begin
          if ($urandom_range(1, DRIFT_FLIP) == 1) dir = -dir;
          p = TT + dir * $urandom_range(0, drift_max);
        end
        dclk[k] = 1'b1;
        #(p / 2);
        dclk[k] = 1'b0;
        #(p - p / 2);
      end
    end
  end

  // Each Gray bit into each receiver through its own transport delay. One process per
  // receiver applies the changed bits in the order of their delays; the delays are below a
  // quarter of the trace period, so the process is waiting again before the next change.
  // A bit that arrives at a destination edge is updated after the flops sampled (as a
  // nonblocking assignment), so the flop and its checker see the same old value.
  for (genvar k = 0; k < NDST; k++) begin : g_wire
    always @(gen_gray or rx_kick) begin
      logic [TS_W-1:0] nv;
      logic [TS_W-1:0] todo;
      int              t;
      int              best;
      nv = gen_gray;
      todo = nv ^ rx_gray[k];  // bits still on their way
      t = 0;
      while (todo != '0) begin
        best = -1;
        for (int i = 0; i < TS_W; i++) begin
          if (todo[i] && (best < 0 || wire_dly[k][i] < wire_dly[k][best])) best = i;
        end
        #(wire_dly[k][best] - t);
        t = wire_dly[k][best];
        rx_gray[k][best] <= nv[best];
        todo[best] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------------------
  // The generator without the link (its TS_LINK default 0): the release-1 load timing this
  // bench checks; the link and its jump flag are exercised by the link bench.
  logic gen_jump;
  logic gen_link_strobe;
  logic gen_link_data;
  logic gen_lock_loss;
  idl_ts_gen u_gen (
    .clk_i        (tclk),
    .rst_ni       (t_rst_n),
    .regs         (regs),
    .stop_i       (stop),
    .wake_i       (1'b0),
    .ts_o         (gen_ts),
    .ts_gray_o    (gen_gray),
    .ts_jump_o    (gen_jump),
    .link_strobe_o(gen_link_strobe),
    .link_data_o  (gen_link_data),
    .link_strobe_i(1'b0),
    .link_data_i  (1'b0),
    .lock_loss_o  (gen_lock_loss)
  );

  for (genvar k = 0; k < NDST; k++) begin : g_dst
    idl_ts_sync u_sync (
      .clk_i    (dclk[k]),
      .rst_ni   (d_rst_n[k]),
      .ts_gray_i(rx_gray[k]),
      .ts_jump_i(gen_jump),
      .ts_o     (dst_ts[k])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------------------
  int    errors = 0;
  string test_name = "init";
  task automatic fail(string why);
    $display("TEST FAILED: [%s] %s (at %0t ps)", test_name, why, $time);
    errors++;
    $fatal(1, "tb_ts: %s", why);
  endtask

  initial begin
    #(WATCHDOG_PS);
    $display("TEST FAILED: watchdog, simulation did not finish");
    $fatal(1, "tb_ts: watchdog");
  end

  // ---------------------------------------------------------------------------------------
  // Functional coverage (cover points of doc/testplan.rst for the timestamp)
  // ---------------------------------------------------------------------------------------
  `include "ts_cov.svh"

  // ---------------------------------------------------------------------------------------
  // Generator history: the time (ps) at which the count took each value
  // ---------------------------------------------------------------------------------------
  longint    hist_t[bit [TS_W-1:0]];
  longint    chg_t[$];            // the same changes in time order (the last few thousand)
  bit [47:0] chg_v[$];
  bit        gen_disturb;          // generator in reset: receivers are not checked
  longint    disturb_until [NDST]; // receivers not checked before this time (load or reset)
  longint    gen_event_until = 0;  // end of the window after the last load or generator reset

  always @(gen_ts) begin
    hist_t[gen_ts] = $time;
    chg_t.push_back($time);
    chg_v.push_back(gen_ts);
    if (chg_t.size() > 4096) begin
      void'(chg_t.pop_front());
      void'(chg_v.pop_front());
    end
  end

  // The value the count held at time t, if the history reaches back that far.
  function automatic bit value_at(longint t, output bit [47:0] v);
    for (int i = chg_t.size() - 1; i >= 0; i--) begin
      if (chg_t[i] <= t) begin
        v = chg_v[i];
        return 1;
      end
    end
    return 0;
  endfunction

  // After a load or a reset the Gray code jumps: a receiver may show a mix for a few cycles
  // (doc/timestamp.rst, Stop and load). The history is restarted from the current value.
  task automatic restart_history(longint t_event);
    longint t0;
    t0 = hist_t.exists(gen_ts) ? hist_t[gen_ts] : $time;
    hist_t.delete();
    hist_t[gen_ts] = t0;
    chg_t.delete();
    chg_v.delete();
    chg_t.push_back(t0);
    chg_v.push_back(gen_ts);
    for (int k = 0; k < NDST; k++) begin
      disturb_until[k] = t_event + 3 * TT + (RX_EDGES + 3) * td_max[k];
      gen_reset_seen[k] = 1;
      if (disturb_until[k] > gen_event_until) gen_event_until = disturb_until[k];
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Receiver checks: validity, monotonic, lag, skew
  // ---------------------------------------------------------------------------------------
  bit        cur_ok  [NDST];   // receiver k shows a checked value
  bit [47:0] cur_val [NDST];
  longint    age_min [NDST];   // smallest age of a value when first shown (ps)
  longint    age_max [NDST];
  longint    stale_max [NDST]; // largest time a value was still shown after the count left it
  longint    n_samples [NDST];
  longint    n_changes [NDST];
  longint    n_skips [NDST];   // changes by more than one count
  longint    skew_max [NDST][NDST];   // ps
  longint    n_skew = 0;
  bit        rst_win [NDST];        // receiver k is in the window after its own reset
  bit        rst_mono_ok [NDST];
  bit [47:0] rst_mono [NDST];       // last value shown in that window
  bit        gen_reset_seen [NDST]; // the generator was reset or loaded in that window

  function automatic longint lag_hi(int k);
    return LAG_HI_TD * td_max[k] + TT;
  endfunction
  function automatic longint lag_lo(int k);
    return LAG_LO_TD * td_min[k] + TT;
  endfunction

  initial begin
    for (int k = 0; k < NDST; k++) begin
      cur_ok[k] = 0;
      rst_win[k] = 0;
      gen_reset_seen[k] = 1;
      age_min[k] = 64'h7fff_ffff_ffff_ffff;
      age_max[k] = 0;
      stale_max[k] = 0;
      n_samples[k] = 0;
      n_changes[k] = 0;
      n_skips[k] = 0;
      disturb_until[k] = 0;
      for (int j = 0; j < NDST; j++) skew_max[k][j] = 0;
    end
  end

  task automatic check_dst(int k, longint t_edge);
    bit [47:0] v;
    bit [47:0] p;
    bit [47:0] f;
    bit        was_ok;
    longint    age;
    longint    stale;
    longint    skew;
    longint    bound;
    bit [47:0] dv;
    v = dst_ts[k];
    p = cur_val[k];
    was_ok = cur_ok[k];
    // After its own reset a receiver may show its reset value for a few cycles, but never a
    // decrease: successive samples of one domain never decrease (doc/timestamp.rst).
    if (d_rst_n[k] && rst_win[k] && t_rst_n && !gen_disturb && !gen_reset_seen[k]) begin
      if (rst_mono_ok[k] && v < rst_mono[k] && !(rst_mono[k] > TS_MAX - 48'd65536 && hist_t.exists(
          rst_mono[k]
        ))) begin
        fail($sformatf(
             "receiver %s decreased from %h to %h after its reset", dst_name(k), rst_mono[k], v));
      end
      rst_mono[k] = v;
      rst_mono_ok[k] = 1;
    end
    if (!d_rst_n[k] || !t_rst_n || gen_disturb || $time < disturb_until[k]) begin
      cur_ok[k] = 0;
      return;
    end
    rst_win[k] = 0;
    if (!hist_t.exists(v)) begin
      fail($sformatf("receiver %s shows %h, a value the generator never held", dst_name(k), v));
      return;
    end
    n_samples[k]++;
    // never older than the count 5 Td + Tt ago (also while the count holds)
    if (value_at(t_edge - lag_hi(k), f)) begin
      dv = v - f;
      if (dv[47]) begin
        fail($sformatf(
             "receiver %s shows %h, but the count held %h already %0d ps before (5Td+Tt)",
             dst_name(
               k
             ),
             v,
             f,
             lag_hi(
               k
             )
             ));
      end
    end
    if (was_ok && v != p) begin
      if (v < p && !(p > TS_MAX - 48'd65536 && v < 48'd65536)) begin
        fail($sformatf("receiver %s decreased from %h to %h", dst_name(k), p, v));
      end
      n_changes[k]++;
      dv = v - p;
      if (dv > 1) n_skips[k]++;
      cg_rx_i.sample(k, (dv > 1) ? 2 : 1);
      age = t_edge - hist_t[v];
      if (age < lag_lo(k)) begin
        fail($sformatf(
             "receiver %s shows %h %0d ps after the count took it, below 3Td+Tt=%0d",
             dst_name(
               k
             ),
             v,
             age,
             lag_lo(
               k
             )
             ));
      end
      if (age < age_min[k]) age_min[k] = age;
      if (age > age_max[k]) age_max[k] = age;
    end
    // The previous value was shown until this edge: how long after the count left it?
    if (was_ok && hist_t.exists(p + 48'd1) && hist_t[p+48'd1] > hist_t[p] && v != p) begin
      stale = t_edge - hist_t[p+48'd1];
      if (stale > lag_hi(k)) begin
        fail($sformatf(
             "receiver %s showed %h until %0d ps after the count left it (> %0d)",
             dst_name(
               k
             ),
             p,
             stale,
             lag_hi(
               k
             )
             ));
      end
      if (stale > stale_max[k]) stale_max[k] = stale;
    end
    cur_ok[k] = 1;
    cur_val[k] = v;
    // Skew against every other receiver that shows a checked value now
    for (int j = 0; j < NDST; j++) begin
      if (j == k || !cur_ok[j] || !d_rst_n[j] || $time < disturb_until[j]) continue;
      if (dst_ts[j] != cur_val[j]) continue;  // j updates in this very time step
      // modular difference, so the 48-bit wrap counts as one step
      dv = v - cur_val[j];
      if (dv[47]) dv = cur_val[j] - v;
      skew = longint'(dv);
      skew = skew * TT;
      bound = (lag_hi(k) > lag_hi(j)) ? lag_hi(k) : lag_hi(j);
      if (skew > bound) begin
        fail($sformatf(
             "skew %s (%h) vs %s (%h) is %0d ps, above 5Td+Tt of the slower = %0d",
             dst_name(
               k
             ),
             v,
             dst_name(
               j
             ),
             cur_val[j],
             skew,
             bound
             ));
      end
      if (skew > skew_max[k][j]) begin
        skew_max[k][j] = skew;
        skew_max[j][k] = skew;
      end
      n_skew++;
    end
  endtask

  for (genvar k = 0; k < NDST; k++) begin : g_chk
    always @(posedge dclk[k]) begin
      automatic longint t_edge = $time;
      #1;
      check_dst(k, t_edge);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Generator count check at every trace negedge
  // ---------------------------------------------------------------------------------------
  bit        model_en;        // TS_CTRL.EN as last written
  int        amb;             // cycles in which either step (0 or 1) is accepted
  bit        gen_prev_ok;
  bit [47:0] gen_prev;
  bit        stop_at_edge;    // stop_i as the last posedge saw it
  bit [47:0] gen_negq [4];    // count at the last four negedges, [0] newest
  bit        expect_load;
  bit [47:0] expect_load_val;
  longint    n_count_steps = 0;

  always @(posedge tclk) stop_at_edge <= stop;

  always @(negedge tclk) begin
    for (int i = 3; i > 0; i--) gen_negq[i] = gen_negq[i-1];
    gen_negq[0] = gen_ts;
    if (!t_rst_n) begin
      gen_prev_ok = 0;
    end else begin
      if (expect_load) begin
        if (gen_ts != expect_load_val) begin
          fail($sformatf("count %h in the ack cycle of a LOAD of %h", gen_ts, expect_load_val));
        end
        expect_load = 0;
      end else if (gen_prev_ok) begin
        bit [47:0] step;
        step = gen_ts - gen_prev;
        if (step > 1) begin
          fail($sformatf("count stepped from %h to %h", gen_prev, gen_ts));
        end else if (amb == 0) begin
          if (model_en && !stop_at_edge && step != 1) begin
            fail($sformatf("count held at %h while EN=1 and stop_i=0", gen_ts));
          end
          if ((!model_en || stop_at_edge) && step != 0) begin
            fail($sformatf(
                 "count advanced to %h while EN=%0b stop_i=%0b", gen_ts, model_en, stop_at_edge));
          end
        end
        if (step == 1 && gen_ts[23:0] == 24'd0) cover_event(EV_CARRY24);
        if (step == 1 && gen_ts[31:0] == 32'd0) cover_event(EV_CARRY32);
        if (step == 1 && gen_ts == 48'd0) cover_event(EV_WRAP48);
        n_count_steps++;
      end
      gen_prev_ok = 1;
      gen_prev = gen_ts;
    end
    if (amb > 0) amb--;
  end

  // The Gray register is the code of the previous count and changes at most one bit per
  // trace cycle, except in the cycle after a load or a reset (doc/timestamp.rst).
  bit        gray_prev_ok;
  bit [47:0] gray_prev;
  bit [47:0] cnt_prev;
  int        gray_amb;
  always @(negedge tclk) begin
    if (!t_rst_n) begin
      gray_prev_ok = 0;
      gray_amb = 2;
    end else begin
      if (gray_prev_ok) begin
        if (gen_gray != (cnt_prev ^ (cnt_prev >> 1))) begin
          fail($sformatf(
               "ts_gray_o %h is not the Gray code of the previous count %h", gen_gray, cnt_prev));
        end
        if (gray_amb == 0 && $countones(gen_gray ^ gray_prev) > 1) begin
          fail($sformatf(
               "ts_gray_o changed %0d bits (%h -> %h)",
               $countones(
                 gen_gray ^ gray_prev
               ),
               gray_prev,
               gen_gray
               ));
        end
      end
      if (gray_amb > 0) gray_amb--;
      gray_prev_ok = 1;
    end
    gray_prev = gen_gray;
    cnt_prev = gen_ts;
  end

  // A one-cycle ack that comes only while req is held
  // (req changes only at negedges, so the posedge sample is the value the device saw)
  bit ack_prev;
  bit req_at_edge;
  always @(posedge tclk) req_at_edge <= regs.req;
  always @(negedge tclk) begin
    if (t_rst_n) begin
      if (regs.ack && ack_prev) fail("ack high for two cycles");
      if (regs.ack && !req_at_edge) fail("ack without req");
    end
    ack_prev = regs.ack;
  end

  // ---------------------------------------------------------------------------------------
  // Register host (drives at trace negedges). The host holds req until ack and drops it in
  // the ack cycle or, as a registered host does, in the cycle after (idl_reg_if); either
  // way the device performs the access once and answers one cycle after req rises.
  // ---------------------------------------------------------------------------------------
  task automatic end_access();
    if ($urandom_range(0, 1) == 1) begin
      cover_event(EV_REQ_HELD);
      @(negedge tclk);
    end
    regs.req   = 1'b0;
    regs.we    = 1'b0;
    regs.wdata = $urandom;
    regs.addr  = 12'($urandom);
    regs.wstrb = 4'($urandom);
  endtask

  task automatic reg_access(input bit we, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] wstrb, output logic [31:0] rdata, output logic err);
    int n;
    @(negedge tclk);
    regs.req   = 1'b1;
    regs.we    = we;
    regs.addr  = addr;
    regs.wdata = wdata;
    regs.wstrb = wstrb;
    n = 0;
    do begin
      @(negedge tclk);
      n++;
      if (n > 64) fail($sformatf("no ack for access to offset %h", addr));
    end while (!regs.ack);
    if (n != 1) fail($sformatf("ack %0d cycles after req rose (offset %h), not one", n, addr));
    rdata = regs.rdata;
    err   = regs.err;
    end_access();
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] wdata, logic [3:0] wstrb = 4'hf);
    logic [31:0] rd;
    logic e;
    reg_access(1'b1, addr, wdata, wstrb, rd, e);
    if (e && addr <= A_LOAD_HI) fail($sformatf("err on a write to mapped offset %h", addr));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    logic e;
    reg_access(1'b0, addr, '0, '0, rdata, e);
    if (e) fail($sformatf("err on a read of mapped offset %h", addr));
  endtask

  // Write TS_CTRL; with load the count must equal the load value in the ack cycle.
  task automatic write_ctrl(bit en, bit load, logic [47:0] load_val = '0);
    int n;
    @(negedge tclk);
    regs.req   = 1'b1;
    regs.we    = 1'b1;
    regs.addr  = A_CTRL;
    regs.wdata = {30'($urandom) & 30'h0, load, en};
    regs.wstrb = 4'hf;
    n = 0;
    forever begin
      amb = 3;
      @(posedge tclk);
      #1;
      if (regs.ack) break;
      n++;
      if (n > 64) fail("no ack for TS_CTRL write");
    end
    if (n != 0) fail($sformatf("ack %0d cycles after req rose (TS_CTRL), not one", n + 1));
    // In the ack cycle (checked at the coming negedge)
    if (load) begin
      expect_load = 1;
      expect_load_val = load_val;
      gray_amb = 3;
      cover_event(en ? EV_LOAD_RUN : EV_LOAD_DIS);
    end
    if (!en) cover_event(EV_EN_OFF);
    model_en = en;
    amb = 3;
    @(negedge tclk);
    if (regs.err) fail("err on TS_CTRL write");
    end_access();
    if (load) restart_history($time);
  endtask

  // VALUE_LO then VALUE_HI: the pair must be a value the count held around the LO read; gap
  // cycles between the two reads (the capture must hold).
  task automatic read_value(output logic [47:0] val, input int gap = 0);
    logic [31:0] lo;
    logic [31:0] hi;
    bit [47:0] cand [4];
    bit        match;
    reg_read(A_VAL_LO, lo);
    cand = gen_negq;
    repeat (gap) @(negedge tclk);
    reg_read(A_VAL_HI, hi);
    if (hi[31:16] != 0) fail($sformatf("TS_VALUE_HI reserved bits set: %h", hi));
    val = {hi[15:0], lo};
    match = 0;
    foreach (cand[i]) if (cand[i] == val) match = 1;
    if (!match) begin
      fail($sformatf(
           "TS_VALUE pair %h is not the count around the LO read (%h %h %h %h)",
           val,
           cand[0],
           cand[1],
           cand[2],
           cand[3]
           ));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Resets (each domain's reset changes at that domain's negedge)
  // ---------------------------------------------------------------------------------------
  task automatic gen_reset(int cycles);
    @(negedge tclk);
    t_rst_n = 1'b0;
    gen_disturb = 1;
    repeat (cycles) @(negedge tclk);
    rx_kick = ~rx_kick;  // the delayed crossing copies the reset Gray code (it may not change)
    t_rst_n = 1'b1;
    model_en = 1'b1;      // TS_CTRL.EN resets to 1
    amb = 2;
    restart_history($time);
    @(negedge tclk);
    gen_disturb = 0;
  endtask

  // A receiver reset is requested by cycle count and performed at that domain's negedges.
  int dst_rst_cnt[NDST];
  for (genvar k = 0; k < NDST; k++) begin : g_drst
    always @(negedge dclk[k]) begin
      if (dst_rst_cnt[k] > 0) begin
        d_rst_n[k] = 1'b0;
        dst_rst_cnt[k]--;
      end else if (!d_rst_n[k]) begin
        d_rst_n[k] = 1'b1;
        disturb_until[k] = $time + (RX_EDGES + 1) * td_max[k];
        rst_win[k] = 1;
        rst_mono_ok[k] = 0;
        gen_reset_seen[k] = gen_disturb || !t_rst_n || $time < gen_event_until;
      end
    end
  end

  task automatic dst_reset(int k, int cycles);
    dst_rst_cnt[k] = cycles;
    wait (d_rst_n[k] == 1'b0);
    wait (d_rst_n[k] == 1'b1);
  endtask

  // Each test also demands the cover points it exists for.
  task automatic require(bit cond, string what);
    if (!cond) fail({"cover point not reached: ", what});
  endtask

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  `include "ts_test_regs.svh"
  `include "ts_test_cdc.svh"
  `include "ts_test_stop.svh"
  `include "ts_test_reset.svh"

  // ---------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------
  int seed;
  int n_tests;
  initial begin
    string t;
    if (!$value$plusargs("TEST=%s", t)) t = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    setup_clocks();
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    stop = 1'b0;
    t_rst_n = 1'b0;
    for (int k = 0; k < NDST; k++) begin
      d_rst_n[k] = 1'b0;
      dst_rst_cnt[k] = 1 + k;
    end
    model_en = 1'b1;
    amb = 4;
    expect_load = 0;
    gen_disturb = 1;
    clk_cfg_done = 1;
    repeat (10) @(negedge tclk);
    gen_reset(2);
    for (int k = 0; k < NDST; k++) wait (d_rst_n[k] == 1'b1);
    repeat (20) @(negedge tclk);

    n_tests = 0;
    if (t == "regs" || t == "all") begin
      test_name = "regs";
      test_regs();
      n_tests++;
    end
    if (t == "cdc" || t == "all") begin
      test_name = "cdc";
      test_cdc(t == "all" ? 6 : 24);
      n_tests++;
    end
    if (t == "stop" || t == "all") begin
      test_name = "stop";
      test_stop(t == "all" ? 40 : 200);
      n_tests++;
    end
    if (t == "reset" || t == "all") begin
      test_name = "reset";
      test_reset(t == "all" ? 20 : 60);
      n_tests++;
    end
    test_name = t;
    if (n_tests == 0) fail({"unknown +TEST=", t});
    repeat (100) @(negedge tclk);
    report();
    if (errors != 0) fail("errors");
    $display("TEST PASSED");
    $finish;
  end

  task automatic report();
    longint sab;
    for (int k = 0; k < NDST; k++) begin
      if (n_changes[k] < 100)
        fail($sformatf("receiver %s: only %0d changes checked", dst_name(k), n_changes[k]));
      $display("tb_ts: %-15s Td=%0d..%0d ps: %0d samples, %0d changes, %0d skips", dst_name(k),
               td_min[k], td_max[k], n_samples[k], n_changes[k], n_skips[k]);
      $display("tb_ts: %-15s age when first shown %0d..%0d ps (%.2f..%.2f Td after Tt)", dst_name(k
               ), age_min[k], age_max[k], real'(age_min[k] - TT) / td_nom[k],
               real'(age_max[k] - TT) / td_nom[k]);
      $display("tb_ts: %-15s shown at most %0d ps after the count left it (%.2f Td after Tt)",
               dst_name(k), stale_max[k], real'(stale_max[k] - TT) / td_nom[k]);
      $display("tb_ts: %-15s bound 3Td+Tt..5Td+Tt = %0d..%0d ps", dst_name(k), lag_lo(k), lag_hi(k
               ));
      $display("FIGURE ts_lag_cycles %0s %.2f %.2f", dst_name(k),
               real'(age_min[k] - TT) / td_nom[k], real'(stale_max[k] - TT) / td_nom[k]);
    end
    for (int k = 0; k < NDST; k++) begin
      for (int j = k + 1; j < NDST; j++) begin
        $display("tb_ts: skew %-15s vs %-15s max %.3f ns (bound %.3f ns)", dst_name(k), dst_name(j
                 ), real'(skew_max[k][j]) / 1000.0, real'((lag_hi(k) > lag_hi(j)) ? lag_hi(k
                 ) : lag_hi(j)) / 1000.0);
      end
    end
    if (n_skew < 1000) fail($sformatf("only %0d skew samples", n_skew));
    sab = skew_max[STATED_A][STATED_B];
    $display("FIGURE ts_skew_max %.3f", real'(sab) / 1000.0);
  endtask
endmodule
