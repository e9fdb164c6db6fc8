// tb_ts: unit test of the timestamp generator idl_ts_gen (trace clock) and five idl_ts_sync
// receivers in asynchronous destination clocks, from doc/architecture.rst (Timestamp),
// doc/timestamp.rst (lag and skew bound) and doc/registers.rst (frame 1).
// Destinations: 450 MHz, 400 MHz with phase drift, 137 MHz (slower), 971 MHz (faster) and
//   200 MHz with edges on the trace-clock grid. Trace clock 400 MHz.
// Checks on every destination edge (outside a window after a load or a reset): the value is
//   one the generator held, never decreasing except across the 48-bit wrap; its age when
//   first shown is at least 2 Td + Tt and it is replaced no later than 4 Td + Tt after the
//   generator left it; two destinations differ by at most 4 Td(slower) + Tt; no decrease
//   after a receiver's own reset. Generator: advances by one per cycle while TS_CTRL.EN is
//   set and stop_i low, holds otherwise; ts_gray_o is the code of the previous count and
//   changes one bit per cycle except after a load or reset.
// Register tests: reset values, LOAD_LO/HI read back with byte strobes, LOAD at the ack edge,
//   VALUE_LO read capturing [47:32] into VALUE_HI, read-only writes ignored, unmapped offset
//   answers err, one-cycle ack; stop_i; resets of either side under running clocks.
// Tests (+TEST=): regs, cdc, stop, reset, all. Seed: +seed=N. Figures: FIGURE ts_skew_max
//   (450 MHz and 400 MHz domains, ns), lag range per destination in destination cycles.
module tb_ts #(
  parameter int unsigned NUM_CORES       = 4,      // configuration of idl_dts (unused here)
  parameter int unsigned RETIRE_WIDTH    = 2,
  parameter int unsigned NUM_TAPS        = 4,
  parameter int unsigned MAX_OUTSTANDING = 16,
  parameter int unsigned DICT_ENTRIES    = 16,
  parameter int unsigned FUNNEL_W        = 64,
  parameter int unsigned SINK_BYTES      = 32768,
  parameter int unsigned HIST_BINS       = 16
);
  timeunit 1ps; timeprecision 1ps;
  import idl_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Clocks (half periods in ps)
  // ---------------------------------------------------------------------------------------
  localparam int NDST = 5;
  localparam int TT_HALF = 1250;  // trace clock 400 MHz
  localparam int TT = 2 * TT_HALF;
  localparam int DST_HALF[NDST] = '{1111, 1252, 3655, 515, 2500};
  localparam int DST_PHASE[NDST] = '{377, 911, 1733, 101, 1250};  // start offset vs. trace
  localparam int STATED_A = 0;  // 450 MHz domain
  localparam int STATED_B = 1;  // 400 MHz domain (drifting)

  // Frame 1 offsets (doc/registers.rst)
  localparam logic [11:0] A_CTRL = 12'h000;
  localparam logic [11:0] A_VAL_LO = 12'h004;
  localparam logic [11:0] A_VAL_HI = 12'h008;
  localparam logic [11:0] A_LOAD_LO = 12'h00C;
  localparam logic [11:0] A_LOAD_HI = 12'h010;
  localparam logic [47:0] TS_MAX = '1;
  localparam longint WATCHDOG_PS = 64'd4_000_000_000;  // 4 ms of simulated time

  function automatic string dst_name(int k);
    case (k)
      0: return "450MHz";
      1: return "400MHz-drift";
      2: return "137MHz-slow";
      3: return "971MHz-fast";
      default: return "200MHz-aligned";
    endcase
  endfunction

  logic tclk;
  logic dclk [NDST];
  logic t_rst_n;
  logic d_rst_n [NDST];
  logic stop;
  logic [TS_W-1:0] gen_ts;
  logic [TS_W-1:0] gen_gray;
  logic [TS_W-1:0] dst_ts [NDST];

  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();

  initial begin
    tclk = 1'b0;
    forever #(TT_HALF) tclk = ~tclk;
  end

  for (genvar k = 0; k < NDST; k++) begin : g_dclk
    initial begin
      dclk[k] = 1'b0;
      #(DST_PHASE[k]);
      forever #(DST_HALF[k]) dclk[k] = ~dclk[k];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------------------
  idl_ts_gen u_gen (
    .clk_i    (tclk),
    .rst_ni   (t_rst_n),
    .regs     (regs),
    .stop_i   (stop),
    .ts_o     (gen_ts),
    .ts_gray_o(gen_gray)
  );

  for (genvar k = 0; k < NDST; k++) begin : g_dst
    idl_ts_sync u_sync (
      .clk_i    (dclk[k]),
      .rst_ni   (d_rst_n[k]),
      .ts_gray_i(gen_gray),
      .ts_o     (dst_ts[k])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------------------
  int errors = 0;
  task automatic fail(string why);
    $display("TEST FAILED: %s (at %0t ps)", why, $time);
    errors++;
    $fatal(1, "tb_ts: %s", why);
  endtask

  initial begin
    #(WATCHDOG_PS);
    $display("TEST FAILED: watchdog, simulation did not finish");
    $fatal(1, "tb_ts: watchdog");
  end

  // ---------------------------------------------------------------------------------------
  // Generator history: the time (ps) at which the count took each value
  // ---------------------------------------------------------------------------------------
  longint hist_t[bit [TS_W-1:0]];
  bit     gen_disturb;          // generator in reset: receivers are not checked
  longint disturb_until [NDST]; // receivers not checked before this time (load or reset)
  longint gen_event_until = 0;  // end of the window after the last load or generator reset

  always @(gen_ts) hist_t[gen_ts] = $time;

  // After a load or a reset the Gray code jumps: a receiver may show a mix for a few cycles
  // (doc/timestamp.rst, Stop and load). The history is restarted from the current value.
  task automatic restart_history(longint t_event);
    longint t0;
    t0 = hist_t.exists(gen_ts) ? hist_t[gen_ts] : $time;
    hist_t.delete();
    hist_t[gen_ts] = t0;
    for (int k = 0; k < NDST; k++) begin
      disturb_until[k] = t_event + 3 * TT + 6 * 2 * DST_HALF[k];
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
  longint    skew_max [NDST][NDST];   // ps
  longint    n_skew = 0;
  bit        rst_win [NDST];        // receiver k is in the window after its own reset
  bit        rst_mono_ok [NDST];
  bit [47:0] rst_mono [NDST];       // last value shown in that window
  bit        gen_reset_seen [NDST]; // the generator was reset or loaded in that window

  function automatic longint lag_hi(int k);
    return 4 * 2 * DST_HALF[k] + TT;
  endfunction
  function automatic longint lag_lo(int k);
    return 2 * 2 * DST_HALF[k] + TT;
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
      disturb_until[k] = 0;
      for (int j = 0; j < NDST; j++) skew_max[k][j] = 0;
    end
  end

  task automatic check_dst(int k, longint t_edge);
    bit [47:0] v;
    bit [47:0] p;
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
    if (was_ok && v != p) begin
      if (v < p && !(p > TS_MAX - 48'd65536 && v < 48'd65536)) begin
        fail($sformatf("receiver %s decreased from %h to %h", dst_name(k), p, v));
      end
      n_changes[k]++;
      age = t_edge - hist_t[v];
      if (age < lag_lo(k)) begin
        fail($sformatf(
             "receiver %s shows %h %0d ps after the count took it, below 2Td+Tt=%0d",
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
      bound = (DST_HALF[k] > DST_HALF[j]) ? lag_hi(k) : lag_hi(j);
      if (skew > bound) begin
        fail($sformatf(
             "skew %s (%h) vs %s (%h) is %0d ps, above 4Td+Tt of the slower = %0d",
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
  // Register host (drives at trace negedges)
  // ---------------------------------------------------------------------------------------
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
    rdata = regs.rdata;
    err   = regs.err;
    regs.req   = 1'b0;
    regs.we    = 1'b0;
    regs.wdata = $urandom;
    regs.addr  = 12'($urandom);
    regs.wstrb = 4'($urandom);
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
    logic [31:0] rd;
    logic e;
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
    // In the ack cycle (checked at the coming negedge)
    if (load) begin
      expect_load = 1;
      expect_load_val = load_val;
      gray_amb = 3;
    end
    model_en = en;
    amb = 3;
    @(negedge tclk);
    if (regs.err) fail("err on TS_CTRL write");
    regs.req = 1'b0;
    regs.we  = 1'b0;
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
        disturb_until[k] = $time + 4 * 2 * DST_HALF[k];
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

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  task automatic test_regs();
    logic [31:0] rd;
    logic        e;
    logic [47:0] v;
    logic [47:0] v2;
    $display("tb_ts: test regs");
    // Reset values
    reg_read(A_CTRL, rd);
    if (rd != 32'h1) fail($sformatf("TS_CTRL reads %h after reset, expected 1 (EN)", rd));
    // LOAD_LO / LOAD_HI read back, byte strobes, HI [15:0] only
    reg_write(A_LOAD_LO, 32'hA5A5_5A5A);
    reg_read(A_LOAD_LO, rd);
    if (rd != 32'hA5A5_5A5A) fail($sformatf("TS_LOAD_LO reads %h", rd));
    reg_write(A_LOAD_LO, 32'h1122_3344, 4'b0100);
    reg_read(A_LOAD_LO, rd);
    if (rd != 32'hA522_5A5A) fail($sformatf("TS_LOAD_LO strobe 0100: reads %h", rd));
    reg_write(A_LOAD_HI, 32'hFFFF_BEEF);
    reg_read(A_LOAD_HI, rd);
    if (rd != 32'h0000_BEEF) fail($sformatf("TS_LOAD_HI reads %h, expected 0000BEEF", rd));
    reg_write(A_LOAD_HI, 32'h0000_1200, 4'b0010);
    reg_read(A_LOAD_HI, rd);
    if (rd != 32'h0000_12EF) fail($sformatf("TS_LOAD_HI strobe 0010: reads %h", rd));
    // Unmapped offsets answer err
    for (int i = 0; i < 4; i++) begin
      logic [11:0] a;
      a = (i == 0) ? 12'h014 : (i == 1) ? 12'h018 : (i == 2) ? 12'h100 : 12'hFFC;
      reg_access(1'b0, a, '0, '0, rd, e);
      if (!e) fail($sformatf("read of unmapped offset %h answered without err", a));
      reg_access(1'b1, a, 32'hFFFF_FFFF, 4'hf, rd, e);
      if (!e) fail($sformatf("write of unmapped offset %h answered without err", a));
    end
    reg_read(A_LOAD_LO, rd);
    if (rd != 32'hA522_5A5A) fail("unmapped write changed TS_LOAD_LO");
    // Running: two reads increase
    read_value(v);
    read_value(v2);
    if (v2 <= v) fail($sformatf("TS_VALUE did not advance: %h then %h", v, v2));
    // LOAD with EN=1 near the 32-bit carry; LO read captures HI
    reg_write(A_LOAD_LO, 32'hFFFF_FFC0);
    reg_write(A_LOAD_HI, 32'h0000_1234);
    write_ctrl(1'b1, 1'b1, 48'h1234_FFFF_FFC0);
    reg_read(A_CTRL, rd);
    if (rd != 32'h1) fail($sformatf("TS_CTRL reads %h after LOAD, expected 1 (LOAD reads 0)", rd));
    read_value(v, 0);
    if (v[47:32] != 16'h1234) fail($sformatf("value %h after load", v));
    // Read LO just before the carry, HI after it: HI must hold the captured 0x1234
    while (gen_ts < 48'h1234_FFFF_FFF0) @(negedge tclk);
    read_value(v, 40);
    if (v[47:32] != 16'h1234) fail($sformatf("HI not captured at the LO read: %h", v));
    if (gen_ts[47:32] != 16'h1235) fail("count did not carry into bit 32");
    read_value(v, 0);
    if (v[47:32] != 16'h1235) fail($sformatf("value %h after the carry", v));
    // Writes to read-only registers are ignored
    reg_access(1'b1, A_VAL_HI, 32'hFFFF_FFFF, 4'hf, rd, e);
    reg_access(1'b1, A_VAL_LO, 32'h0, 4'hf, rd, e);
    read_value(v2, 3);
    if (v2 < v || v2 > v + 48'd200) fail($sformatf("RO write disturbed the count: %h", v2));
    // EN = 0 holds, EN = 1 resumes
    write_ctrl(1'b0, 1'b0);
    read_value(v, 0);
    repeat (50) @(negedge tclk);
    read_value(v2, 5);
    if (v2 != v) fail($sformatf("count moved with EN=0: %h then %h", v, v2));
    // LOAD with EN=0: loads and holds (carry of the 24-bit low half)
    reg_write(A_LOAD_LO, 32'h00FF_FFF8);
    reg_write(A_LOAD_HI, 32'h0000_0000);
    write_ctrl(1'b0, 1'b1, 48'h0000_00FF_FFF8);
    repeat (20) @(negedge tclk);
    read_value(v, 0);
    if (v != 48'h0000_00FF_FFF8) fail($sformatf("LOAD with EN=0 reads %h", v));
    write_ctrl(1'b1, 1'b0);
    repeat (40) @(negedge tclk);  // counts through the 24-bit half boundary (count checker)
    read_value(v, 0);
    if (v < 48'h0000_0100_0000) fail($sformatf("no carry into bit 24: %h", v));
    // Wrap of the 48-bit count
    reg_write(A_LOAD_LO, 32'hFFFF_FFE0);
    reg_write(A_LOAD_HI, 32'h0000_FFFF);
    write_ctrl(1'b1, 1'b1, 48'hFFFF_FFFF_FFE0);
    repeat (80) @(negedge tclk);
    if (gen_ts > 48'd100) fail($sformatf("count did not wrap: %h", gen_ts));
    repeat (200) @(negedge tclk);
  endtask

  task automatic test_cdc(int loads);
    logic [47:0] lv;
    $display("tb_ts: test cdc");
    for (int i = 0; i < loads; i++) begin
      repeat ($urandom_range(5000, 20000)) @(negedge tclk);
      // random load value, sometimes just below a 24-, 32- or 48-bit carry
      case ($urandom_range(
        0, 3
      ))
        0: lv = {16'($urandom), 32'($urandom)};
        1: lv = {24'($urandom), 24'hFFFF00};
        2: lv = {16'($urandom), 32'hFFFF_FF00};
        default: lv = 48'hFFFF_FFFF_F000;
      endcase
      reg_write(A_LOAD_LO, lv[31:0]);
      reg_write(A_LOAD_HI, {16'h0, lv[47:32]});
      write_ctrl(1'b1, 1'b1, lv);
    end
    repeat (20000) @(negedge tclk);
  endtask

  task automatic test_stop(int pulses);
    $display("tb_ts: test stop");
    for (int i = 0; i < pulses; i++) begin
      bit [47:0] held;
      int len;
      repeat ($urandom_range(20, 400)) @(negedge tclk);
      stop = 1'b1;
      amb = 2;
      len = $urandom_range(1, 300);
      repeat (len) @(negedge tclk);
      held = gen_ts;
      // receivers converge to the held value within 4 Td + Tt of the slowest
      if (len > 40) begin
        for (int k = 0; k < NDST; k++) begin
          if (dst_ts[k] != held)
            fail($sformatf(
                 "receiver %s shows %h, generator stopped at %h", dst_name(k), dst_ts[k], held));
        end
      end
      stop = 1'b0;
      amb = 2;
    end
  endtask

  task automatic test_reset(int rounds);
    logic [31:0] rd;
    logic [47:0] v;
    $display("tb_ts: test reset");
    for (int i = 0; i < rounds; i++) begin
      repeat ($urandom_range(50, 3000)) @(negedge tclk);
      case ($urandom_range(
        0, 2
      ))
        0: begin
          // load, then reset the generator while everything runs
          reg_write(A_LOAD_LO, $urandom);
          reg_write(A_LOAD_HI, $urandom);
          write_ctrl(1'b0, 1'b0);
          gen_reset($urandom_range(1, 20));
          @(negedge tclk);
          if (gen_ts > 48'd4) fail($sformatf("count %h just after reset, expected from 0", gen_ts));
          reg_read(A_CTRL, rd);
          if (rd != 32'h1) fail($sformatf("TS_CTRL reads %h after reset", rd));
          read_value(v, 0);
          if (v > 48'd100) fail($sformatf("count %h soon after reset", v));
        end
        1: begin
          int k;
          k = $urandom_range(0, NDST - 1);
          dst_reset(k, $urandom_range(1, 10));
        end
        default: begin
          fork
            gen_reset($urandom_range(1, 30));
            dst_reset(0, $urandom_range(1, 10));
            dst_reset(2, $urandom_range(1, 10));
            dst_reset(3, $urandom_range(1, 40));
          join
        end
      endcase
    end
    repeat (2000) @(negedge tclk);
  endtask

  // ---------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------
  string test;
  int    seed;
  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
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
    repeat (10) @(negedge tclk);
    gen_reset(2);
    for (int k = 0; k < NDST; k++) wait (d_rst_n[k] == 1'b1);
    repeat (20) @(negedge tclk);

    if (test == "regs" || test == "all") test_regs();
    if (test == "cdc" || test == "all") test_cdc(test == "all" ? 6 : 24);
    if (test == "stop" || test == "all") test_stop(test == "all" ? 40 : 200);
    if (test == "reset" || test == "all") test_reset(test == "all" ? 20 : 60);
    if (!(test inside {"regs", "cdc", "stop", "reset", "all"})) fail({"unknown +TEST=", test});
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
      $display("tb_ts: %-15s Td=%0d ps: %0d samples, %0d changes", dst_name(k), 2 * DST_HALF[k],
               n_samples[k], n_changes[k]);
      $display("tb_ts: %-15s age when first shown %0d..%0d ps (%.2f..%.2f Td after Tt)", dst_name(k
               ), age_min[k], age_max[k], real'(age_min[k] - TT) / (2 * DST_HALF[k]),
               real'(age_max[k] - TT) / (2 * DST_HALF[k]));
      $display("tb_ts: %-15s shown at most %0d ps after the count left it (%.2f Td after Tt)",
               dst_name(k), stale_max[k], real'(stale_max[k] - TT) / (2 * DST_HALF[k]));
      $display("tb_ts: %-15s bound 2Td+Tt..4Td+Tt = %0d..%0d ps", dst_name(k), lag_lo(k), lag_hi(k
               ));
      $display("FIGURE ts_lag_cycles %0s %.2f %.2f", dst_name(k),
               real'(age_min[k] - TT) / (2 * DST_HALF[k]),
               real'(stale_max[k] - TT) / (2 * DST_HALF[k]));
    end
    for (int k = 0; k < NDST; k++) begin
      for (int j = k + 1; j < NDST; j++) begin
        $display("tb_ts: skew %-15s vs %-15s max %.3f ns (bound %.3f ns)", dst_name(k), dst_name(j
                 ), real'(skew_max[k][j]) / 1000.0, real'((DST_HALF[k] > DST_HALF[j]) ? lag_hi(k
                 ) : lag_hi(j)) / 1000.0);
      end
    end
    if (n_skew < 1000) fail($sformatf("only %0d skew samples", n_skew));
    sab = skew_max[STATED_A][STATED_B];
    $display("FIGURE ts_skew_max %.3f", real'(sab) / 1000.0);
  endtask
endmodule
