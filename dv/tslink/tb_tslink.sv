// tb_tslink: two-die bench of the cross-die timestamp link (doc/ts_link.rst). Die A (leader)
// and die B (follower) are idl_dts instances (tsl_die) of the configuration the runner gives,
// each with its own clocks: core 450 MHz, system 400 MHz, trace 400 MHz on die A and
// 400 MHz x (1 + PPM x 1e-6) on die B (+PPM=<n>, default 200, negative for a slower
// follower), trace port 200 MHz. Each die has an APB requester (apb_bfm), a retirement
// driver on core 0 (retire_bfm, a random program stream repeated while the test runs) and a
// subsystem Q-Channel controller (qch_ctrl_model). The link: die A's outputs, or with
// +LEADER=model a behavioural transmitter (tsl_leader_model, die A's clocks then stopped),
// through tsl_link_model (+LAT_PS strobe delay, +SKEW_PS extra data delay, +JIT_PS jitter per
// change; bit inversion of a chosen frame) into die B. +LATENCY=<n> is the TSL_LATENCY written
// (default LAT_PS / 2500 rounded down), +PERIOD the TSL_PERIOD (default 1024) of the leader,
// +FPERIOD that of the follower (default +PERIOD), +META=<pct> the chance per wire change of
// the bench's extra synchronizer cycle (tsl_link_model; default 0).
// Checks: tsl_frame_mon on the leader's outputs (bit timing, frame format, COUNT, period),
// tsl_ts_mon on each die (count and receivers monotonic, no mixed sample, message timestamps
// monotonic), the accuracy sampler below (follower minus leader count at every falling
// leader trace edge while acc_on, limit 2 + uncompensated skew + the drift between two
// corrections rounded (doc/ts_link.rst, Accuracy), FIGURE line), and the tests'
// register checks against the scoreboard's offsets (tsl_rx_probe). The counts are read by
// hierarchical probes of the generator's count in each die's trace-domain wrapper.
// +TEST=<name> (lock, back, crc, lost, wake, bench, wrap, lwake, period, ppm, tight, loose,
// meta), +SEED=<n>. Prints TEST PASSED last. Functional coverage: tsl_coverage (cov).
module tb_tslink #(
  parameter int unsigned NUM_CORES       = 1,
  parameter int unsigned RETIRE_WIDTH    = 1,
  parameter int unsigned NUM_TAPS        = 1,
  parameter int unsigned MAX_OUTSTANDING = 4,
  parameter int unsigned DICT_ENTRIES    = 4,
  parameter int unsigned FUNNEL_W        = 32,
  parameter int unsigned SINK_BYTES      = 4096,
  parameter int unsigned HIST_BINS       = 4,
  parameter int unsigned TP_MAX_W        = 4,
  parameter int unsigned DTRACE          = 0,
  parameter int unsigned TS_LINK         = 1,
  parameter int unsigned AUTH            = 1
);
  timeunit 1ps; timeprecision 1ps;
  import tsl_pkg::*;
  localparam int unsigned RW = RETIRE_WIDTH;
  localparam int unsigned NDIE = 2;
  localparam int unsigned DA = 0;  // leader die
  localparam int unsigned DB = 1;  // follower die
  localparam real TA_PS = 2500.0;  // leader trace period

  // ---------------------------------------------------------------------------------------
  // Knobs (plusargs)
  // ---------------------------------------------------------------------------------------
  string       test_name;
  bit          model_leader;   // behavioural leader instead of die A
  real         ppm;
  real         tb_ps;          // follower trace period
  int unsigned lat_ps;
  int          skew_ps;
  int unsigned jit_ps;
  int unsigned latency;        // TSL_LATENCY
  int unsigned period;         // TSL_PERIOD of the leader
  int unsigned fperiod;        // TSL_PERIOD of the follower
  int unsigned meta_pct;       // extra synchronizer cycle per wire change, percent
  int          ppm_i;          // +PPM as given
  int unsigned seed;
  logic        rst_n;
  logic        run_a;          // die A's clocks run

  initial begin
    string ldr;
    int    v;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "lock";
    if (!$value$plusargs("LEADER=%s", ldr)) ldr = "die";
    model_leader = (ldr == "model");
    if (!$value$plusargs("PPM=%d", v)) v = 200;
    ppm_i = v;
    ppm = real'(v);
    tb_ps = TA_PS / (1.0 + ppm * 1.0e-6);
    if (!$value$plusargs("LAT_PS=%d", lat_ps)) lat_ps = 9300;
    if (!$value$plusargs("SKEW_PS=%d", skew_ps)) skew_ps = 300;
    if (!$value$plusargs("JIT_PS=%d", jit_ps)) jit_ps = 900;
    if (!$value$plusargs("LATENCY=%d", latency)) latency = lat_ps / 2500;
    if (!$value$plusargs("PERIOD=%d", period)) period = 1024;
    if (!$value$plusargs("FPERIOD=%d", fperiod)) fperiod = period;
    if (!$value$plusargs("META=%d", meta_pct)) meta_pct = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (jit_ps + ((skew_ps < 0) ? -skew_ps : skew_ps) >= 2500) begin
      $display("TEST FAILED: link skew %0d ps + jitter %0d ps is not under one trace period",
               skew_ps, jit_ps);
      $fatal(1);
    end
    run_a = !model_leader;
  end

  // ---------------------------------------------------------------------------------------
  // Clocks and reset
  // ---------------------------------------------------------------------------------------
  logic [NDIE-1:0] core_clk;
  logic [NDIE-1:0] sys_clk;
  logic [NDIE-1:0] trace_clk;
  logic [NDIE-1:0] tp_clk;
  logic            ltrace_clk;  // the leader's trace clock (die A's, or the model's)
  logic            on;          // clocks of die B run
  logic            ltrace_m;    // the model leader's trace clock

  tsl_clk_gen u_core_a (
    .run_i(run_a),
    .clk_o(core_clk[DA])
  );
  tsl_clk_gen u_sys_a (
    .run_i(run_a),
    .clk_o(sys_clk[DA])
  );
  tsl_clk_gen u_trace_a (
    .run_i(run_a),
    .clk_o(trace_clk[DA])
  );
  tsl_clk_gen u_tp_a (
    .run_i(run_a),
    .clk_o(tp_clk[DA])
  );
  tsl_clk_gen u_core_b (
    .run_i(on),
    .clk_o(core_clk[DB])
  );
  tsl_clk_gen u_sys_b (
    .run_i(on),
    .clk_o(sys_clk[DB])
  );
  tsl_clk_gen u_trace_b (
    .run_i(on),
    .clk_o(trace_clk[DB])
  );
  tsl_clk_gen u_tp_b (
    .run_i(on),
    .clk_o(tp_clk[DB])
  );
  tsl_clk_gen u_trace_m (
    .run_i(model_leader),
    .clk_o(ltrace_m)
  );

  initial begin
    u_core_a.half_ps = 1111.0;
    u_core_a.phase_ps = 217;
    u_sys_a.half_ps = 1250.0;
    u_sys_a.phase_ps = 100;
    u_trace_a.half_ps = TA_PS / 2.0;
    u_trace_a.phase_ps = 613;
    u_tp_a.half_ps = 2500.0;
    u_tp_a.phase_ps = 421;
    u_core_b.half_ps = 1113.0;
    u_core_b.phase_ps = 977;
    u_sys_b.half_ps = 1251.0;
    u_sys_b.phase_ps = 1333;
    u_trace_b.phase_ps = 1707;
    u_tp_b.half_ps = 2500.0;
    u_tp_b.phase_ps = 59;
    u_trace_m.half_ps = TA_PS / 2.0;
    u_trace_m.phase_ps = 613;
    #0;
    u_trace_b.half_ps = tb_ps / 2.0;
  end
  assign ltrace_clk = model_leader ? ltrace_m : trace_clk[DA];

  initial on = 1'b1;
  initial $timeformat(-12, 0, "", 0);  // %t in ps

  initial begin
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
  end

  // Watchdog: simulated time limit (+WATCHDOG_US, default 3000 us).
  initial begin
    int unsigned us;
    if (!$value$plusargs("WATCHDOG_US=%d", us)) us = 3000;
    #(longint'(us) * 1000000);
    $display("TEST FAILED: watchdog: %0d us", us);
    $fatal(1);
  end

  // ---------------------------------------------------------------------------------------
  // Dies
  // ---------------------------------------------------------------------------------------
  logic [NDIE-1:0] sys_qreq_n;
  logic [NDIE-1:0] sys_qaccept_n;
  logic [NDIE-1:0] sys_qdeny;
  logic [NDIE-1:0] sys_qactive;
  logic [NDIE-1:0] strobe_o;
  logic [NDIE-1:0] data_o;
  logic [NDIE-1:0] strobe_i;
  logic [NDIE-1:0] data_i;
  logic [NDIE-1:0] irq_error;

  apb_if apb_a (
    .pclk(sys_clk[DA]),
    .presetn(rst_n)
  );
  apb_if apb_b (
    .pclk(sys_clk[DB]),
    .presetn(rst_n)
  );
  idl_retire_if #(.RETIRE_WIDTH(RW)) rif_a ();
  idl_retire_if #(.RETIRE_WIDTH(RW)) rif_b ();
  clk_if cif_a (.clk(core_clk[DA]));
  clk_if cif_b (.clk(core_clk[DB]));
  qch_if qif_a (
    .clk(sys_clk[DA]),
    .rst_n(rst_n)
  );
  qch_if qif_b (
    .clk(sys_clk[DB]),
    .rst_n(rst_n)
  );
  assign sys_qreq_n[DA] = qif_a.qreq_n;
  assign sys_qreq_n[DB] = qif_b.qreq_n;
  assign qif_a.qaccept_n = sys_qaccept_n[DA];
  assign qif_a.qdeny = sys_qdeny[DA];
  assign qif_a.qactive = sys_qactive[DA];
  assign qif_b.qaccept_n = sys_qaccept_n[DB];
  assign qif_b.qdeny = sys_qdeny[DB];
  assign qif_b.qactive = sys_qactive[DB];

  tsl_die #(
    .NUM_CORES      (NUM_CORES),
    .RETIRE_WIDTH   (RETIRE_WIDTH),
    .NUM_TAPS       (NUM_TAPS),
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (DICT_ENTRIES),
    .FUNNEL_W       (FUNNEL_W),
    .SINK_BYTES     (SINK_BYTES),
    .HIST_BINS      (HIST_BINS),
    .TP_MAX_W       (TP_MAX_W),
    .DTRACE         (DTRACE),
    .TS_LINK        (TS_LINK),
    .AUTH           (AUTH)
  ) die_a (
    .core_clk_i      (core_clk[DA]),
    .sys_clk_i       (sys_clk[DA]),
    .trace_clk_i     (trace_clk[DA]),
    .tp_clk_i        (tp_clk[DA]),
    .rst_ni          (rst_n),
    .apb             (apb_a),
    .rif             (rif_a),
    .sys_qreq_ni     (sys_qreq_n[DA]),
    .sys_qaccept_no  (sys_qaccept_n[DA]),
    .sys_qdeny_o     (sys_qdeny[DA]),
    .sys_qactive_o   (sys_qactive[DA]),
    .ts_link_strobe_o(strobe_o[DA]),
    .ts_link_data_o  (data_o[DA]),
    .ts_link_strobe_i(strobe_i[DA]),
    .ts_link_data_i  (data_i[DA]),
    .irq_error_o     (irq_error[DA])
  );

  tsl_die #(
    .NUM_CORES      (NUM_CORES),
    .RETIRE_WIDTH   (RETIRE_WIDTH),
    .NUM_TAPS       (NUM_TAPS),
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (DICT_ENTRIES),
    .FUNNEL_W       (FUNNEL_W),
    .SINK_BYTES     (SINK_BYTES),
    .HIST_BINS      (HIST_BINS),
    .TP_MAX_W       (TP_MAX_W),
    .DTRACE         (DTRACE),
    .TS_LINK        (TS_LINK),
    .AUTH           (AUTH)
  ) die_b (
    .core_clk_i      (core_clk[DB]),
    .sys_clk_i       (sys_clk[DB]),
    .trace_clk_i     (trace_clk[DB]),
    .tp_clk_i        (tp_clk[DB]),
    .rst_ni          (rst_n),
    .apb             (apb_b),
    .rif             (rif_b),
    .sys_qreq_ni     (sys_qreq_n[DB]),
    .sys_qaccept_no  (sys_qaccept_n[DB]),
    .sys_qdeny_o     (sys_qdeny[DB]),
    .sys_qactive_o   (sys_qactive[DB]),
    .ts_link_strobe_o(strobe_o[DB]),
    .ts_link_data_o  (data_o[DB]),
    .ts_link_strobe_i(strobe_i[DB]),
    .ts_link_data_i  (data_i[DB]),
    .irq_error_o     (irq_error[DB])
  );

  // Count registers of the generators (probes into the trace-domain wrappers).
  wire [47:0] count_a = die_a.dut.u_trace_dom.ts;
  wire [47:0] count_b = die_b.dut.u_trace_dom.ts;

  // ---------------------------------------------------------------------------------------
  // Link: leader (die A or the model) -> wires -> die B
  // ---------------------------------------------------------------------------------------
  logic        m_en;
  logic        m_load;
  logic [47:0] m_load_val;
  logic [23:0] m_period;
  logic        m_strobe;
  logic        m_data;
  logic [47:0] m_count;
  logic        l_strobe;
  logic        l_data;
  wire  [47:0] lcount = model_leader ? m_count : count_a;

  initial begin
    m_en = 1'b0;
    m_load = 1'b0;
    m_load_val = '0;
    m_period = 24'd1024;
  end

  tsl_leader_model u_lmodel (
    .clk_i   (ltrace_m),
    .en_i    (m_en),
    .load_i  (m_load),
    .load_val_i(m_load_val),
    .period_i(m_period),
    .strobe_o(m_strobe),
    .data_o  (m_data),
    .count_o (m_count)
  );

  assign l_strobe = model_leader ? m_strobe : strobe_o[DA];
  assign l_data   = model_leader ? m_data : data_o[DA];
  assign strobe_i[DA] = 1'b0;
  assign data_i[DA]   = 1'b0;

  tsl_link_model u_link (
    .lclk_i  (ltrace_clk),
    .strobe_i(l_strobe),
    .data_i  (l_data),
    .strobe_o(strobe_i[DB]),
    .data_o  (data_i[DB])
  );

  // The leader die's subsystem stop (the generator's stop_i, a probe); never for the model.
  wire lstop = model_leader ? 1'b0 : die_a.dut.ts_stop;

  tsl_frame_mon u_fmon (
    .clk_i   (ltrace_clk),
    .strobe_i(l_strobe),
    .data_i  (l_data),
    .count_i (lcount),
    .stop_i  (lstop)
  );

  tsl_rx_probe u_rx (
    .strobe_i(strobe_i[DB]),
    .data_i  (data_i[DB]),
    .fcount_i(count_b)
  );

  // Between frames and while the follower die does not lead, its outputs stay 0.
  always @(negedge trace_clk[DB]) begin
    if (rst_n === 1'b1 && (strobe_o[DB] !== 1'b0 || data_o[DB] !== 1'b0)) begin
      $display("TEST FAILED: %0t follower die drives its link outputs", $time);
      $fatal(1);
    end
  end

  initial begin
    u_link.lat_ps = lat_ps;
    u_link.skew_ps = skew_ps;
    u_link.jit_ps = jit_ps;
    u_link.rng = 32'h6b43_a9b5 ^ (seed * 32'h9e37_79b9);
    u_link.meta_pct = meta_pct;
    u_rx.tf_ps = 0.0;
    #0;
    u_rx.tf_ps = tb_ps;
    u_link.meta_ps = int'(tb_ps + 0.5);
    u_fmon.name = model_leader ? "model leader" : "leader die";
  end

  // ---------------------------------------------------------------------------------------
  // Timestamp monitors of both dies
  // ---------------------------------------------------------------------------------------
  tsl_ts_mon u_mon_a (
    .rst_ni     (rst_n),
    .trace_clk_i(trace_clk[DA]),
    .count_i    (count_a),
    .core_clk_i (core_clk[DA]),
    .core_ts_i  (die_a.dut.g_core[0].u_core_dom.u_core_trace.ts),
    .msg_valid_i(die_a.dut.g_core[0].u_core_dom.u_core_trace.msg.valid),
    .msg_ready_i(die_a.dut.g_core[0].u_core_dom.u_core_trace.msg.ready),
    .msg_ts_i   (die_a.dut.g_core[0].u_core_dom.u_core_trace.msg.ts),
    .msg_type_i (8'(die_a.dut.g_core[0].u_core_dom.u_core_trace.msg.mtype)),
    .sys_clk_i  (sys_clk[DA]),
    .sys_ts_i   (die_a.dut.u_sys_dom.u_ctrl_dom.sys_ts_o)
  );

  tsl_ts_mon u_mon_b (
    .rst_ni     (rst_n),
    .trace_clk_i(trace_clk[DB]),
    .count_i    (count_b),
    .core_clk_i (core_clk[DB]),
    .core_ts_i  (die_b.dut.g_core[0].u_core_dom.u_core_trace.ts),
    .msg_valid_i(die_b.dut.g_core[0].u_core_dom.u_core_trace.msg.valid),
    .msg_ready_i(die_b.dut.g_core[0].u_core_dom.u_core_trace.msg.ready),
    .msg_ts_i   (die_b.dut.g_core[0].u_core_dom.u_core_trace.msg.ts),
    .msg_type_i (8'(die_b.dut.g_core[0].u_core_dom.u_core_trace.msg.mtype)),
    .sys_clk_i  (sys_clk[DB]),
    .sys_ts_i   (die_b.dut.u_sys_dom.u_ctrl_dom.sys_ts_o)
  );

  initial begin
    u_mon_a.name = "leader die";
    u_mon_b.name = "follower die";
  end

  // ---------------------------------------------------------------------------------------
  // Accuracy: follower minus leader count at every falling leader trace edge while acc_on
  // ---------------------------------------------------------------------------------------
  bit     acc_on = 0;
  real    acc_limit;       // 2 + uncompensated skew + rounded drift, trace cycles
  real    drift;           // |ppm| x max(TSL_PERIOD, 1024) / 10^6, trace cycles
  real    unc_skew;        // uncompensated part of the strobe wire's delay, trace cycles
  longint acc_max = 0;     // largest |difference|
  longint acc_min_d = 0;   // most negative difference
  longint acc_max_d = 0;   // most positive difference
  longint acc_n = 0;

  initial begin
    real lo;
    real hi;
    #0;
    // The strobe wire's delay is lat_ps .. lat_ps + jit_ps; TSL_LATENCY covers latency cycles.
    hi = (real'(lat_ps + jit_ps) - real'(latency) * TA_PS) / TA_PS;
    lo = (real'(latency) * TA_PS - real'(lat_ps)) / TA_PS;
    unc_skew = (hi > lo) ? hi : lo;
    if (unc_skew < 0.0) unc_skew = 0.0;
    // The page (Accuracy): 2 + skew while the drift between two corrections stays well under
    // one cycle (0.2 at 200 ppm and TSL_PERIOD 1,024), 3 + skew at PPM_MAX and the smallest
    // period (1.02 cycles): the drift rounded to whole cycles is added.
    drift = ((ppm < 0.0) ? -ppm : ppm) * real'((period < PERIOD_MIN) ? PERIOD_MIN : period) /
        1.0e6;
    acc_limit = 2.0 + unc_skew + real'(longint'(drift));
  end

  always @(negedge ltrace_clk) begin
    if (acc_on) begin
      longint d;
      longint a;
      d = sdiff48(count_b, lcount);
      a = (d < 0) ? -d : d;
      acc_n++;
      if (a > acc_max) acc_max = a;
      if (d < acc_min_d) acc_min_d = d;
      if (d > acc_max_d) acc_max_d = d;
      if (real'(a) > acc_limit) begin
        $display("TEST FAILED: %0t follower %0d, leader %0d: difference %0d beyond %.2f cycles",
                 $time, count_b, lcount, d, acc_limit);
        $display("FIGURE tsl_accuracy_%s %0d trace cycles (limit %.2f) MISSED", test_name, a,
                 acc_limit);
        $fatal(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Agents and the test
  // ---------------------------------------------------------------------------------------
  apb_bfm apbm[NDIE];
  retire_bfm #(RW) rt[NDIE];
  qch_ctrl_model qm[NDIE];
  bit rt_stop[NDIE];   // the program loop of a die ends after its current stream
  bit rt_idle[NDIE];   // that die's retirement is quiet
  tsl_coverage cov;

  `include "tsl_env.svh"
  `include "tsl_test_lock.svh"
  `include "tsl_test_back.svh"
  `include "tsl_test_crc.svh"
  `include "tsl_test_lost.svh"
  `include "tsl_test_wake.svh"
  `include "tsl_test_bench.svh"
  `include "tsl_test_wrap.svh"
  `include "tsl_test_lwake.svh"
  `include "tsl_test_period.svh"
  `include "tsl_test_ppm.svh"
  `include "tsl_test_tight.svh"
  `include "tsl_test_loose.svh"
  `include "tsl_test_meta.svh"

  initial begin
    #2;
    cov = new();
    apbm[DA] = new(apb_a, seed * 3 + 1);
    apbm[DB] = new(apb_b, seed * 3 + 2);
    apbm[DA].init();
    apbm[DB].init();
    rt[DA] = new(rif_a, cif_a, seed * 5 + 1);
    rt[DB] = new(rif_b, cif_b, seed * 5 + 2);
    rt[DA].idle();
    rt[DB].idle();
    qm[DA] = new(qif_a, "leader subsystem", seed * 7 + 1);
    qm[DB] = new(qif_b, "follower subsystem", seed * 7 + 2);
    qm[DA].init();
    qm[DB].init();
    $urandom(seed);
    rst_n <= 1'b0;
    #200ns;
    rst_n <= 1'b1;
    #100ns;
    // The leader's outputs are known from reset on: the link's observers start counting.
    u_link.armed = 1;
    u_rx.armed = 1;
    u_fmon.armed = 1;
    $display("tb_tslink: test %s, seed %0d, leader %s, %0d cores, follower %.0f ppm", test_name,
             seed, model_leader ? "model" : "die", NUM_CORES, ppm);
    $display("tb_tslink: link %0d ps (+%0d ps jitter, data %0d ps), TSL_LATENCY %0d, \
TSL_PERIOD %0d (follower %0d), extra synchronizer cycle %0d %%", lat_ps,
             jit_ps, skew_ps, latency, period, fperiod, meta_pct);
    case (test_name)
      "lock": test_lock();
      "back": test_back();
      "crc": test_crc();
      "lost": test_lost();
      "wake": test_wake();
      "bench": test_bench();
      "wrap": test_wrap();
      "lwake": test_lwake();
      "period": test_period();
      "ppm": test_ppm();
      "tight": test_tight();
      "loose": test_loose();
      "meta": test_meta();
      default: begin
        $display("TEST FAILED: unknown test '%s'", test_name);
        $fatal(1);
      end
    endcase
    report_end();
    $display("TEST PASSED");
    $finish;
  end
endmodule
