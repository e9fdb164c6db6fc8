// idl_pwr: power and clock controller (doc/pwr.rst): root clock gates of every domain, idle
//   gates of the two sinks, Q-Channel handshakes per core domain and for the subsystem.
// Function: trace always-on part (trace_clk_i): QREQn synchronizers, one idl_pwr_qch per
//   channel, the funnel flush requests, isolation and gate requests, event counters, wake
//   references, the debugger's power-up acknowledge. System always-on part (sys_clk_i): hub
//   interface registers, the exact APB and AXI idle at the system stop, the system root gate.
//   Core always-on part (core_clk_i[i]):
//   isolation of the core's retirement and run-control inputs and the core root gate.
//   Frame 7 (idl_pwr_regs) runs on the gated system clock.
// Latency: core quiesce accepted at the edge that takes the funnel's flush done (with the
//   grant and the isolation returned); gate and isolation requests reach a core domain in 2 to
//   3 of its edges (idl_sync_2ff) and return in 2 to 3 trace edges.
// Handshakes: Q-Channel device side on every channel (QACCEPTn, QDENY registers of
//   trace_clk_i; QACTIVE combinational from wake sources and registered busy hints); the hub's
//   request/grant/deny four-phase levels (system domain); flush_req_o one-cycle pulses,
//   flush_done_i pulses (trace domain).
// Crossings: every level through idl_sync_2ff, the counters through idl_sync_gray;
//   PWR_TIMEOUT and PWR_SRC_IDLE are quasi-static (written while every channel is in Q_RUN).
// Ordering: after a deny the isolation ends once a SYNC flush pulse sent after the start has
//   crossed into the core domain (src_flush_busy_i fell); QDENY falls once the core returns it.
module idl_pwr
  import idl_pkg::*;
  import idl_pwr_pkg::*;
#(
  parameter int unsigned  NUM_CORES    = 4,                         // cores, 1 to 4
  parameter int unsigned  RETIRE_WIDTH = 2,                         // slots per core
  parameter int unsigned  NUM_TAPS     = 4,                         // AXI taps, 1 to 4
  localparam int unsigned NC           = NUM_CORES,
  localparam int unsigned RW           = RETIRE_WIDTH,
  localparam int unsigned NT           = NUM_TAPS,
  localparam int unsigned NS           = NUM_CORES + NUM_TAPS + 1   // funnel inputs
) (
  // input clocks and resets (synchronized per domain), DFT
  input  logic [NC-1:0]         core_clk_i,        // core clocks
  input  logic [NC-1:0]         core_rst_ni,       // core domain resets
  input  logic                  sys_clk_i,         // system clock
  input  logic                  sys_rst_ni,        // system domain reset
  input  logic                  trace_clk_i,       // trace clock
  input  logic                  trace_rst_ni,      // trace domain reset
  input  logic                  scan_en_i,         // DFT: every gate open
  // gated clocks
  output logic [NC-1:0]         core_gclk_o,       // core i root-gated clock
  output logic                  sys_gclk_o,        // system root-gated clock
  output logic                  trace_gclk_o,      // trace root-gated clock
  output logic                  sink_gclk_o,       // on-chip sink clock (from trace_gclk_o)
  output logic                  msink_gclk_o,      // memory sink clock (from sys_gclk_o)
  // trace port clock: root gate (subsystem stop) and idle gate (doc/tport.rst, Power)
  input  logic                  tp_clk_i,          // port clock
  input  logic                  tp_rst_ni,         // port domain reset
  output logic                  tp_rgclk_o,        // port root-gated clock
  output logic                  tp_gclk_o,         // port clock after its idle gate
  input  logic                  tport_idle_i,      // port idle (port root register)
  input  logic                  tport_wake_i,      // port enable seen (port root register)
  // Q-Channel pins
  input  logic [NC-1:0]         core_qreq_ni,      // core quiesce requests (async)
  output logic [NC-1:0]         core_qaccept_no,   // core accepts (trace registers)
  output logic [NC-1:0]         core_qdeny_o,      // core denies (trace registers)
  output logic [NC-1:0]         core_qactive_o,    // core active (combinational)
  input  logic                  sys_qreq_ni,       // subsystem quiesce request (async)
  output logic                  sys_qaccept_no,    // subsystem accept
  output logic                  sys_qdeny_o,       // subsystem deny
  output logic                  sys_qactive_o,     // subsystem active (combinational)
  // cross-trigger hub (system domain)
  output logic [NC-1:0]         q_req_o,           // quiesce of core i wanted
  output logic [NC-1:0]         q_active_o,        // core i quiesced
  input  logic [NC-1:0]         q_grant_i,         // hub grant
  input  logic [NC-1:0]         q_deny_i,          // hub deny
  input  logic [NC-1:0]         wake_i,            // halt held for quiesced core i
  input  logic                  ctm_busy_i,        // a run-control handshake is open
  // funnel flush and timestamp (trace domain)
  output logic [NS-1:0]         flush_req_o,       // pulse: flush input k with SYNC
  input  logic [NS-1:0]         flush_done_i,      // pulse: that flush left the funnel
  input  logic [NS-1:0]         src_flush_i,       // pulse: the funnel flushes source k, SYNC
  input  logic [NS-1:0]         src_flush_busy_i,  // that pulse still crossing to source k
  output logic                  ts_stop_o,         // idl_ts_gen stop_i
  // core inputs and their isolated copies (core i domain)
  input  logic [NC-1:0][RW-1:0] rt_valid_i,        // retirement slot valid
  output logic [NC-1:0][RW-1:0] rt_valid_o,        // isolated
  input  logic [NC-1:0]         rc_halted_i,       // core halted (wake source)
  // idle status of the units
  input  logic [NC-1:0]         core_idle_i,       // encoder and packetizer idle (core i)
  input  logic [NT-1:0]         tap_idle_i,        // tap trace path idle (system)
  input  logic                  sys_src_idle_i,    // system source idle (system)
  input  logic                  msink_idle_i,      // memory sink idle (system, gated)
  input  logic                  funnel_empty_i,    // funnel empty (trace)
  input  logic                  sink_idle_i,       // on-chip sink idle (trace, gated)
  input  logic                  msink_fifo_empty_i,  // memory-sink FIFO write count 0 (trace)
  input  logic                  tport_busy_i,      // trace port enabled and not drained (trace)
  // wake of the sinks' idle gates (registers of their parent domains)
  input  logic                  sink_wake_i,       // word valid, frame request or trigger
  input  logic                  msink_wake_i,      // word valid, frame request or trigger
  // debug access and APB
  input  logic                  jtag_active_i,     // TCK register: operation or power-up
  input  logic                  dap_pwrup_i,       // TCK register: power-up request
  output logic                  dap_pwrup_ack_o,   // power-up acknowledge (trace register)
  input  logic                  dap_access_i,      // debug access on the bus (system)
  input  logic                  apb_psel_i,        // APB select (system, pin)
  input  logic                  apb_penable_i,     // APB enable (system, pin)
  output logic                  apb_penable_o,     // to the APB slave (see System stop)
  // memory-sink AXI write master, observed (system)
  input  logic                  m_awvalid_i,       // AWVALID
  input  logic                  m_awready_i,       // AWREADY
  input  logic                  m_wvalid_i,        // WVALID
  input  logic                  m_bvalid_i,        // BVALID
  input  logic                  m_bready_i,        // BREADY
  input  logic [AXI_ID_W-1:0]   m_bid_i,           // BID
  // policy for the encoders' own gates: keep them open (PWR_CTRL.SRC_CG_EN clear)
  output logic [NC-1:0]         core_cg_force_o,   // instruction encoder i (core i domain)
  output logic                  sys_cg_force_o,    // bus encoders (system domain)
  // register frame 7 (system domain, gated clock)
  idl_reg_if.dev                regs               // AW = FRAME_OFS_W
);

  localparam int unsigned NCH = NC + 1;  // channels: cores, then the subsystem
  localparam int unsigned CH_SYS = NC;

  if (NC < 1 || NC > MAX_CORES) begin : g_check_cores
    $error("idl_pwr: NUM_CORES must be 1 to 4");
  end
  if (NT < 1 || NT > MAX_TAPS) begin : g_check_taps
    $error("idl_pwr: NUM_TAPS must be 1 to 4");
  end
  if (RW < 1 || RW > 2) begin : g_check_retire
    $error("idl_pwr: RETIRE_WIDTH must be 1 or 2");
  end

  // ---- configuration (frame 7, gated system clock) ---------------------------------------
  logic [CTRL_W-1:0] cfg_ctrl;
  logic [WAKE_W-1:0] cfg_wake_en;
  logic [TMO_W-1:0]  cfg_timeout;
  logic [IDLE_W-1:0] cfg_src_idle;

  // =========================================================================================
  // Trace always-on part (trace_clk_i)
  // =========================================================================================
  // ---- synchronizers into the trace domain -----------------------------------------------
  // Levels from the system domain: grants, denies, hub busy, debug access, the system domain
  // out of reset, idles, the system stop acknowledge and the two channel enables (reset
  // values as the registers; out of reset 0).
  localparam int unsigned S2T_W = 2 * NC + NT + 7;
  localparam logic [S2T_W-1:0] S2T_RESET = S2T_W'({CTRL_RESET[CTRL_SYS_Q_EN],
                                                   CTRL_RESET[CTRL_CORE_Q_EN]}) << (S2T_W - 2);

  logic [NCH-1:0]   qreq_s;         // QREQn synchronized: cores, then the subsystem
  logic [NC-1:0]    grant_s;
  logic [NC-1:0]    hub_deny_s;
  logic             ctm_busy_s;
  logic             pwrup_s;
  logic             dap_access_s;
  logic [NT-1:0]    tap_idle_s;
  logic             sys_src_idle_s;
  logic             sys_ack_s;      // system root gate closed with APB and AXI idle
  logic             core_q_en_s;
  logic             sys_q_en_s;
  logic             jtag_active_s;
  logic             sys_up_s;       // system domain out of reset
  logic             sys_ack;        // system always-on register (below)
  logic             sys_up;         // system always-on register (below)

  idl_sync_2ff #(
    .W        (NCH),
    .RESET_VAL({NCH{1'b1}})
  ) u_sync_qreq (
    .clk_i (trace_clk_i),
    .rst_ni(trace_rst_ni),
    .d_i   ({sys_qreq_ni, core_qreq_ni}),
    .q_o   (qreq_s)
  );

  idl_sync_2ff #(
    .W        (S2T_W),
    .RESET_VAL(S2T_RESET)
  ) u_sync_s2t (
    .clk_i (trace_clk_i),
    .rst_ni(trace_rst_ni),
    .d_i   ({cfg_ctrl[CTRL_SYS_Q_EN], cfg_ctrl[CTRL_CORE_Q_EN], sys_ack, sys_src_idle_i,
             tap_idle_i, dap_access_i, sys_up, ctm_busy_i, q_deny_i, q_grant_i}),
    .q_o   ({sys_q_en_s, core_q_en_s, sys_ack_s, sys_src_idle_s, tap_idle_s, dap_access_s,
             sys_up_s, ctm_busy_s, hub_deny_s, grant_s})
  );

  // TCK registers: debug-access activity and the power-up request.
  idl_sync_2ff #(
    .W        (2),
    .RESET_VAL(2'b00)
  ) u_sync_jtag (
    .clk_i (trace_clk_i),
    .rst_ni(trace_rst_ni),
    .d_i   ({dap_pwrup_i, jtag_active_i}),
    .q_o   ({pwrup_s, jtag_active_s})
  );

  // From each core domain: idle, the three requests as returned, halted (isolated).
  logic [NC-1:0] core_idle_s;
  logic [NC-1:0] iso_core_ack;   // core domain applies iso_core
  logic [NC-1:0] iso_sys_ack;    // core domain applies iso_sys
  logic [NC-1:0] gate_ack;       // core domain closes its root gate
  logic [NC-1:0] halted_s;
  logic [NC-1:0] iso_core_c;     // in core i domain: iso_core synchronized
  logic [NC-1:0] iso_sys_c;      // in core i domain: iso_sys synchronized
  logic [NC-1:0] gate_off_c;     // in core i domain: gate request synchronized
  logic [NC-1:0] halted_iso;     // in core i domain: rc_halted_i, 0 while core i is quiesced

  for (genvar i = 0; i < NC; i++) begin : g_sync_c2t
    idl_sync_2ff #(
      .W        (5),
      .RESET_VAL(5'b0)
    ) u_sync (
      .clk_i (trace_clk_i),
      .rst_ni(trace_rst_ni),
      .d_i   ({halted_iso[i], gate_off_c[i], iso_sys_c[i], iso_core_c[i], core_idle_i[i]}),
      .q_o   ({halted_s[i], gate_ack[i], iso_sys_ack[i], iso_core_ack[i], core_idle_s[i]})
    );
  end

  // ---- channel state machines --------------------------------------------------------------
  pwr_qstate_e [NCH-1:0] ch_state;
  logic [NCH-1:0]        ch_started;
  logic [NCH-1:0]        ch_start;
  logic [NCH-1:0]        ch_accept;
  logic [NCH-1:0]        ch_deny;
  logic [NCH-1:0]        ch_tmo;
  logic [NCH-1:0]        ch_leave;
  logic [NCH-1:0]        ch_quiesce;     // iso_core (cores), iso_sys (subsystem)
  logic [NCH-1:0]        ch_quiesce_d;
  logic [NCH-1:0]        ch_stopped;
  logic [NCH-1:0]        ch_stopped_d;
  logic [NCH-1:0]        ch_tmo_last;
  logic [NCH-1:0]        ch_qaccept_n;
  logic [NCH-1:0]        ch_qdeny;
  logic [NCH-1:0]        ch_serve;
  logic [NCH-1:0]        ch_hold;
  logic [NCH-1:0]        ch_start_ok;
  logic [NCH-1:0]        ch_deny_in;
  logic [NCH-1:0]        ch_accept_in;
  logic [NCH-1:0]        ch_exit_done;
  logic [NCH-1:0]        ch_deny_done;   // isolation of a denied preparation removed

  for (genvar c = 0; c < NCH; c++) begin : g_ch
    idl_pwr_qch u_qch (
      .clk_i      (trace_clk_i),
      .rst_ni     (trace_rst_ni),
      .qreq_ni    (qreq_s[c]),
      .serve_i    (ch_serve[c]),
      .hold_i     (ch_hold[c]),
      .start_ok_i (ch_start_ok[c]),
      .deny_i     (ch_deny_in[c]),
      .accept_i   (ch_accept_in[c]),
      .exit_done_i(ch_exit_done[c]),
      .deny_done_i(ch_deny_done[c]),
      .timeout_i  (cfg_timeout),
      .state_o    (ch_state[c]),
      .started_o  (ch_started[c]),
      .start_o    (ch_start[c]),
      .accept_o   (ch_accept[c]),
      .deny_o     (ch_deny[c]),
      .tmo_o      (ch_tmo[c]),
      .leave_o    (ch_leave[c]),
      .quiesce_o  (ch_quiesce[c]),
      .quiesce_d_o(ch_quiesce_d[c]),
      .stopped_o  (ch_stopped[c]),
      .stopped_d_o(ch_stopped_d[c]),
      .tmo_last_o (ch_tmo_last[c]),
      .qaccept_no (ch_qaccept_n[c]),
      .qdeny_o    (ch_qdeny[c])
    );
  end

  // ---- flush bookkeeping per funnel input ----------------------------------------------------
  // A core (or the subsystem) wants input k flushed from its start cycle until it leaves
  // Q_REQUEST. A request is made once per preparation, and only while no earlier flush of that
  // input is pending (a flush left behind by a denied request completes on its own first).
  // A completion counts only if the funnel pulsed the source with SYNC after the start, or came
  // in the cycle after the request (a disabled input completes at once, with nothing to
  // flush): the funnel lets a request join a flush with SYNC already in progress, whose entry
  // in the encoder can be older than the isolation. Such a flush is requested again.
  // From the start edge a flush entry behind the isolation is owed (owe_q); it is paid when a
  // SYNC pulse sent after the start has crossed into the source domain (its busy fell), which
  // is long before that flush completes. Only then may the isolation end after a deny.
  logic [NC-1:0] core_run;    // core channel not quiesced (QACCEPTn high)
  logic          sys_prep;    // subsystem started in Q_REQUEST, or starting
  logic [NS-1:0] flush_want;
  logic [NS-1:0] flush_need;  // input k must be flushed for the subsystem
  logic [NS-1:0] issued_q;    // request made for the current preparation
  logic [NS-1:0] pend_q;      // a request is in the funnel
  logic [NS-1:0] done_q;      // the current preparation's flush completed
  logic [NS-1:0] flushed;     // completed, or completing in this cycle
  logic [NS-1:0] flush_start; // a channel that wants input k starts in this cycle
  logic [NS-1:0] issued;      // issued_q of the current preparation
  logic [NS-1:0] pend_d;
  logic [NS-1:0] owe_q;       // a flush entry behind the isolation is still owed
  logic [NS-1:0] owe_set;     // a preparation that isolates input k starts in this cycle
  logic [NS-1:0] delivered;   // a SYNC pulse sent after the start reached the source domain
  logic [NS-1:0] owe_d;
  logic [NS-1:0] pulsed_q;    // the funnel pulsed the source with SYNC since the start
  logic [NS-1:0] req_last_q;  // the request was made in the previous cycle
  logic [NS-1:0] good_done;   // completion of a flush that the source received

  assign core_run = ch_qaccept_n[NC-1:0];
  assign sys_prep = ch_start[CH_SYS] || (ch_started[CH_SYS] && ch_state[CH_SYS] == Q_REQUEST);

  always_comb begin
    for (int unsigned k = 0; k < NS; k++) begin
      flush_need[k] = 1'b1;
      flush_want[k] = sys_prep;
    end
    for (int unsigned i = 0; i < NC; i++) begin
      flush_need[i] = core_run[i];
      flush_want[i] = (sys_prep && core_run[i]) || ch_start[i] ||
                      (ch_started[i] && ch_state[i] == Q_REQUEST);
    end
  end

  // A start clears what an earlier preparation of another channel left in the same cycle.
  always_comb begin
    for (int unsigned k = 0; k < NS; k++) begin
      flush_start[k] = ch_start[CH_SYS];
    end
    for (int unsigned i = 0; i < NC; i++) begin
      flush_start[i] = ch_start[CH_SYS] || ch_start[i];
    end
  end

  assign owe_set     = flush_start & flush_want;
  assign issued      = issued_q & ~flush_start;
  assign flush_req_o = ~pend_q & ((flush_want & ~issued) | owe_q);
  assign good_done   = flush_done_i & (pulsed_q | req_last_q);
  assign delivered   = pulsed_q & ~src_flush_busy_i;
  assign flushed     = (done_q & ~flush_start) | (good_done & issued);
  assign pend_d      = (pend_q & ~flush_done_i) | flush_req_o;
  assign owe_d       = (owe_q | owe_set) & ~(good_done | delivered);

  always_ff @(posedge trace_clk_i) begin
    if (!trace_rst_ni) begin
      issued_q   <= '0;
      pend_q     <= '0;
      done_q     <= '0;
      owe_q      <= '0;
      pulsed_q   <= '0;
      req_last_q <= '0;
    end else begin
      issued_q   <= flush_want & (issued | flush_req_o);
      pend_q     <= pend_d;
      done_q     <= flush_want & flushed;
      owe_q      <= owe_d;
      pulsed_q   <= ~flush_done_i & ~flush_req_o & ~owe_set &
                    (pulsed_q | (src_flush_i & pend_q));
      req_last_q <= flush_req_o;
    end
  end

  // ---- subsystem conditions ------------------------------------------------------------------
  logic [NC-1:0] core_quiet;     // core idle, or quiesced (its own flush was done)
  logic          idle_all;       // every idle condition of the subsystem, flushes aside
  logic          sys_flushed;
  logic          sys_iso_done;   // every running core applies iso_sys
  logic          sys_gates_done; // every running core closed its root gate
  logic          sys_exit_clean; // every running core dropped iso_sys and its gate
  logic          sys_stop_q;     // stop decided: trace gate closed, system and cores asked
  logic          sys_stop_d;
  logic          sys_decide;

  assign core_quiet     = core_idle_s | ~core_run;
  assign idle_all       = (&core_quiet) && (&tap_idle_s) && sys_src_idle_s && funnel_empty_i &&
                          sink_idle_i && msink_fifo_empty_i && !tport_busy_i && !ctm_busy_s &&
                          !dap_access_s && !jtag_active_s && !pwrup_s;
  assign sys_flushed    = &(flushed | ~flush_need);
  assign sys_iso_done   = &(iso_sys_ack | ~core_run);
  assign sys_gates_done = &(gate_ack | ~core_run);
  assign sys_exit_clean = &(~(iso_sys_ack | gate_ack) | ~core_run);

  assign sys_decide = ch_started[CH_SYS] && (ch_state[CH_SYS] == Q_REQUEST) && !sys_stop_q &&
                      idle_all && sys_flushed && sys_iso_done && !ch_leave[CH_SYS];
  assign sys_stop_d = ch_quiesce_d[CH_SYS] && (sys_stop_q || sys_decide);

  // ---- channel inputs ------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < NC; i++) begin
      ch_serve[i]     = core_q_en_s;
      ch_hold[i]      = ch_quiesce[CH_SYS] || (ch_state[CH_SYS] == Q_EXIT);
      ch_start_ok[i]  = !grant_s[i] && !hub_deny_s[i];
      ch_deny_in[i]   = ch_started[i] && hub_deny_s[i];
      ch_accept_in[i] = flushed[i] && grant_s[i] && iso_core_ack[i];
      ch_exit_done[i] = !iso_core_ack[i] && (sys_stop_q || !gate_ack[i]);
    end
    ch_serve[CH_SYS]     = sys_q_en_s;
    ch_hold[CH_SYS]      = 1'b0;
    for (int unsigned i = 0; i < NC; i++) begin
      if (ch_state[i] == Q_REQUEST || ch_state[i] == Q_EXIT ||
          (ch_state[i] == Q_RUN && !qreq_s[i])) begin
        ch_hold[CH_SYS] = 1'b1;
      end
    end
    ch_start_ok[CH_SYS]  = 1'b1;
    ch_deny_in[CH_SYS]   = pwrup_s;
    ch_accept_in[CH_SYS] = sys_stop_q && sys_ack_s && sys_gates_done;
    ch_exit_done[CH_SYS] = !sys_ack_s && sys_exit_clean;
  end

  // ---- isolation, gate and stop requests -----------------------------------------------------
  // Each request is a register of its own, so no decode glitch reaches a synchronizer.
  // The isolation of a preparation that ends with a deny stays until a flush with SYNC sent
  // after its start has crossed into the source domain (owe_d clear) and the core domain has
  // returned the isolation: the encoder must see no slot between the isolation and its flush
  // entry (doc/pwr.rst, Isolation). QDENY falls only once the core domain has returned the
  // removal, so every slot retired after QDENY falls is traced.
  logic [NC-1:0] gate_off_q;  // core i root gate request: core quiesced or subsystem stop
  logic [NC-1:0] iso_core_q;  // core i isolation request
  logic          iso_sys_q;   // isolation request of every core, for the subsystem
  always_ff @(posedge trace_clk_i) begin
    if (!trace_rst_ni) begin
      gate_off_q <= '0;
      sys_stop_q <= 1'b0;
      iso_core_q <= '0;
      iso_sys_q  <= 1'b0;
    end else begin
      gate_off_q <= ch_stopped_d[NC-1:0] | {NC{sys_stop_d}};
      sys_stop_q <= sys_stop_d;
      iso_core_q <= ch_quiesce_d[NC-1:0] | (iso_core_q & (owe_d[NC-1:0] | ~iso_core_ack));
      iso_sys_q  <= ch_quiesce_d[CH_SYS] ||
                    (iso_sys_q && (((owe_d[NC-1:0] & core_run) != '0) || !sys_iso_done));
    end
  end

  // Q_DENIED is left (QDENY falls) only with the isolation removed in every core it covers.
  always_comb begin
    for (int unsigned i = 0; i < NC; i++) begin
      ch_deny_done[i] = !iso_core_q[i] && !iso_core_ack[i];
    end
    ch_deny_done[CH_SYS] = !iso_sys_q && ((iso_sys_ack & core_run) == '0);
  end

  assign ts_stop_o = sys_stop_q;

  // ---- debugger's power-up acknowledge -------------------------------------------------------
  // High while the request is held and the subsystem is awake: channel out of Q_STOPPED and
  // Q_EXIT, no stop decided, the system gate's acknowledge returned low, the system domain out
  // of reset. The stop decision needs pwrup_s low, so once this rises nothing can stop until
  // pwrup_s falls; a deny in Q_REQUEST reopens the gates before it can rise.
  logic pwrup_ack_q;

  always_ff @(posedge trace_clk_i) begin
    if (!trace_rst_ni) begin
      pwrup_ack_q <= 1'b0;
    end else begin
      pwrup_ack_q <= pwrup_s && ch_qaccept_n[CH_SYS] && !sys_stop_q && !sys_ack_s && sys_up_s;
    end
  end

  assign dap_pwrup_ack_o = pwrup_ack_q;

  // Trace root gate: closed from the stop decision to the exit.
  idl_clk_gate u_cg_trace (
    .clk_i    (trace_clk_i),
    .en_i     (!trace_rst_ni || !sys_stop_q),
    .scan_en_i(scan_en_i),
    .clk_o    (trace_gclk_o)
  );

  // ---- busy hints and wake references ------------------------------------------------------
  logic          sys_busy_q;
  logic [NC-1:0] core_busy_q;
  logic [NC-1:0] halted_ref_q;  // halted as last seen while the subsystem was not stopped
  logic [NC-1:0] qreq_ref_q;    // core QREQn likewise
  logic          sys_asleep;    // subsystem in Q_STOPPED or Q_EXIT

  assign sys_asleep = !ch_qaccept_n[CH_SYS];

  always_ff @(posedge trace_clk_i) begin
    if (!trace_rst_ni) begin
      sys_busy_q   <= 1'b0;
      core_busy_q  <= '0;
      halted_ref_q <= '0;
      qreq_ref_q   <= '1;
    end else begin
      sys_busy_q  <= !idle_all && !sys_asleep;
      core_busy_q <= ~core_idle_s & core_run;
      if (ch_state[CH_SYS] != Q_STOPPED) begin
        halted_ref_q <= halted_s;
        qreq_ref_q   <= qreq_s[NC-1:0];
      end
    end
  end

  // QACTIVE: no clock needed (doc/pwr.rst, Wake and QACTIVE). The power-up request is not
  // masked: its acknowledge needs the subsystem awake.
  assign sys_qactive_o = sys_busy_q || dap_pwrup_i ||
                         (cfg_wake_en[WAKE_TAP] && jtag_active_i) ||
                         (cfg_wake_en[WAKE_HALTED] && |(halted_iso ^ halted_ref_q)) ||
                         (cfg_wake_en[WAKE_QREQ] && |(core_qreq_ni ^ qreq_ref_q)) ||
                         (cfg_wake_en[WAKE_APB] && apb_psel_i);
  assign core_qactive_o = wake_i | core_busy_q;

  assign core_qaccept_no = ch_qaccept_n[NC-1:0];
  assign core_qdeny_o    = ch_qdeny[NC-1:0];
  assign sys_qaccept_no  = ch_qaccept_n[CH_SYS];
  assign sys_qdeny_o     = ch_qdeny[CH_SYS];

  // ---- accept and deny counters (trace always-on, modulo 256) ------------------------------
  logic [NCH-1:0][EVCNT_W-1:0] acc_cnt_q;
  logic [NCH-1:0][EVCNT_W-1:0] deny_cnt_q;

  always_ff @(posedge trace_clk_i) begin
    if (!trace_rst_ni) begin
      acc_cnt_q  <= '0;
      deny_cnt_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NCH; c++) begin
        if (ch_accept[c]) begin
          acc_cnt_q[c] <= acc_cnt_q[c] + 1'b1;
        end
        if (ch_deny[c]) begin
          deny_cnt_q[c] <= deny_cnt_q[c] + 1'b1;
        end
      end
    end
  end

  // =========================================================================================
  // System always-on part (sys_clk_i)
  // =========================================================================================
  logic [NC-1:0]      q_req_s;      // core quiesce wanted, in the system domain
  logic [NC-1:0]      q_stopped_s;  // core in Q_STOPPED, in the system domain
  logic               stop_s;       // subsystem stop request
  logic [OUTST_W-1:0] outst_q;      // AXI writes issued and not answered
  logic               axi_busy;
  logic               sys_ack_q;
  logic               sys_en;

  idl_sync_2ff #(
    .W        (2 * NC + 1),
    .RESET_VAL('0)
  ) u_sync_t2s (
    .clk_i (sys_clk_i),
    .rst_ni(sys_rst_ni),
    .d_i   ({sys_stop_q, ch_stopped[NC-1:0], ch_quiesce[NC-1:0]}),
    .q_o   ({stop_s, q_stopped_s, q_req_s})
  );

  assign q_req_o    = q_req_s;
  assign q_active_o = q_stopped_s & q_req_s;  // never high after the request fell

  // Only a response the memory sink takes as its own retires a burst: its BID (MSINK_AXI_ID,
  // idl_pkg) with a burst outstanding (a stray response is the slave's protocol error,
  // reported by the sink).
  logic b_own;

  assign b_own = m_bvalid_i && m_bready_i && (m_bid_i == MSINK_AXI_ID) && (outst_q != '0);

  always_ff @(posedge sys_clk_i) begin
    if (!sys_rst_ni) begin
      outst_q <= '0;
      sys_up  <= 1'b0;
    end else begin
      outst_q <= outst_q + OUTST_W'(m_awvalid_i && m_awready_i) - OUTST_W'(b_own);
      sys_up  <= 1'b1;
    end
  end

  assign axi_busy = m_awvalid_i || m_wvalid_i || (outst_q != '0);

  // The gate closes only at an edge before which no APB select and no AXI write was seen;
  // after the acknowledge a new select waits (the slave is frozen with no access open).
  always_ff @(posedge sys_clk_i) begin
    if (!sys_rst_ni) begin
      sys_ack_q <= 1'b0;
    end else begin
      sys_ack_q <= stop_s && (sys_ack_q || !(axi_busy || apb_psel_i));
    end
  end

  assign sys_ack = sys_ack_q;

  // An APB transfer whose setup phase came while the system clock was stopped is in its
  // access phase when the clock returns: the slave would never see the setup. PENABLE is
  // passed only once the current select has been taken at an edge that reached the gated
  // clock, so the first gated edge after the wake presents a setup phase; in run the select
  // is always one cycle ahead of PENABLE (APB4), so nothing changes.
  logic apb_sel_seen_q;  // the slave has seen this select (PSEL high since then)

  always_ff @(posedge sys_clk_i) begin
    if (!sys_rst_ni) begin
      apb_sel_seen_q <= 1'b0;
    end else begin
      apb_sel_seen_q <= apb_psel_i && (apb_sel_seen_q || sys_en);
    end
  end

  assign apb_penable_o = apb_penable_i && apb_sel_seen_q;
  assign sys_en  = !sys_rst_ni || !stop_s || axi_busy || (apb_psel_i && !sys_ack_q);

  idl_clk_gate u_cg_sys (
    .clk_i    (sys_clk_i),
    .en_i     (sys_en),
    .scan_en_i(scan_en_i),
    .clk_o    (sys_gclk_o)
  );

  // =========================================================================================
  // Core always-on parts (core_clk_i[i])
  // =========================================================================================
  for (genvar i = 0; i < NC; i++) begin : g_core
    logic cg_en_c;  // PWR_CTRL.SRC_CG_EN in core domain i

    idl_sync_2ff #(
      .W        (4),
      .RESET_VAL({CTRL_RESET[CTRL_SRC_CG_EN], 3'b0})
    ) u_sync_t2c (
      .clk_i (core_clk_i[i]),
      .rst_ni(core_rst_ni[i]),
      .d_i   ({cfg_ctrl[CTRL_SRC_CG_EN], gate_off_q[i], iso_sys_q, iso_core_q[i]}),
      .q_o   ({cg_en_c, gate_off_c[i], iso_sys_c[i], iso_core_c[i]})
    );

    assign core_cg_force_o[i] = !cg_en_c;

    // The run control needs no isolation: it runs on core_gclk_o[i], which is closed while
    // the core is quiesced, so it samples nothing from the core then.
    assign rt_valid_o[i] = rt_valid_i[i] & ~{RW{iso_core_c[i] | iso_sys_c[i]}};
    assign halted_iso[i] = rc_halted_i[i] & ~iso_core_c[i];

    idl_clk_gate u_cg_core (
      .clk_i    (core_clk_i[i]),
      .en_i     (!core_rst_ni[i] || !gate_off_c[i]),
      .scan_en_i(scan_en_i),
      .clk_o    (core_gclk_o[i])
    );
  end

  // =========================================================================================
  // Idle gates of the sinks
  // =========================================================================================
  logic sink_gated;
  logic msink_gated;

  idl_pwr_cg u_cg_sink (
    .clk_i        (trace_gclk_o),
    .rst_ni       (trace_rst_ni),
    .scan_en_i    (scan_en_i),
    .cg_en_i      (cfg_ctrl[CTRL_SRC_CG_EN]),
    .idle_cycles_i(cfg_src_idle),
    .idle_i       (sink_idle_i),
    .wake_i       (sink_wake_i),
    .clk_o        (sink_gclk_o),
    .gated_o      (sink_gated)
  );

  idl_pwr_cg u_cg_msink (
    .clk_i        (sys_gclk_o),
    .rst_ni       (sys_rst_ni),
    .scan_en_i    (scan_en_i),
    .cg_en_i      (cfg_ctrl[CTRL_SRC_CG_EN]),
    .idle_cycles_i(cfg_src_idle),
    .idle_i       (msink_idle_i),
    .wake_i       (msink_wake_i),
    .clk_o        (msink_gclk_o),
    .gated_o      (msink_gated)
  );

  assign sys_cg_force_o = !cfg_ctrl[CTRL_SRC_CG_EN];

  // =========================================================================================
  // Trace port clock (tp_clk_i): root gate closed while the subsystem is stopped, the stop
  // taken through a synchronizer on the ungated clock (closes and opens two or three tp_clk_i
  // edges after the trace root gate); idle gate of the port behind it.
  // =========================================================================================
  logic tp_stop_s;
  logic tport_gated;

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b0)
  ) u_sync_tp_stop (
    .clk_i (tp_clk_i),
    .rst_ni(tp_rst_ni),
    .d_i   (sys_stop_q),
    .q_o   (tp_stop_s)
  );

  idl_clk_gate u_cg_tp (
    .clk_i    (tp_clk_i),
    .en_i     (!tp_rst_ni || !tp_stop_s),
    .scan_en_i(scan_en_i),
    .clk_o    (tp_rgclk_o)
  );

  idl_pwr_cg u_cg_tport (
    .clk_i        (tp_rgclk_o),
    .rst_ni       (tp_rst_ni),
    .scan_en_i    (scan_en_i),
    .cg_en_i      (cfg_ctrl[CTRL_SRC_CG_EN]),
    .idle_cycles_i(cfg_src_idle),
    .idle_i       (tport_idle_i),
    .wake_i       (tport_wake_i),
    .clk_o        (tp_gclk_o),
    .gated_o      (tport_gated)
  );

  // The port's idle-gate state is not reported in PWR_STATUS (frame 7 is unchanged).
  logic unused_tport_gated;
  assign unused_tport_gated = tport_gated;

  // =========================================================================================
  // Frame 7 and its status (gated system clock)
  // =========================================================================================
  // Status levels of the trace always-on part, each a register, synchronized bit by bit.
  localparam int unsigned T2R_W = 4 * NC + 3 + 1 + NCH;

  logic [T2R_W-1:0]                   t2r_s;
  logic [NC-1:0]                      st_core_acc;
  logic [NC-1:0]                      st_core_deny;
  logic [NC-1:0]                      st_core_tmo;
  logic [NC-1:0]                      st_core_gate;
  logic                               st_sys_acc;
  logic                               st_sys_deny;
  logic                               st_sys_tmo;
  logic                               st_sink_cg;
  logic [NCH-1:0]                     st_qreq;
  logic [REG_DATA_W-1:0]              status;
  logic [REG_DATA_W-1:0]              qreq_word;
  logic [NCH-1:0][EVCNT_W-1:0]        acc_cnt_s;
  logic [NCH-1:0][EVCNT_W-1:0]        deny_cnt_s;
  logic [MAX_CORES-1:0][2*EVCNT_W-1:0] core_cnt;

  idl_sync_2ff #(
    .W        (T2R_W),
    .RESET_VAL({{NCH{1'b1}}, {(T2R_W - NCH) {1'b0}}})
  ) u_sync_t2r (
    .clk_i (sys_gclk_o),
    .rst_ni(sys_rst_ni),
    .d_i   ({qreq_s, sink_gated, ch_tmo_last[CH_SYS], ch_qdeny[CH_SYS], ~ch_qaccept_n[CH_SYS],
             gate_off_q, ch_tmo_last[NC-1:0], ch_qdeny[NC-1:0], ~ch_qaccept_n[NC-1:0]}),
    .q_o   (t2r_s)
  );

  assign {st_qreq, st_sink_cg, st_sys_tmo, st_sys_deny, st_sys_acc, st_core_gate, st_core_tmo,
          st_core_deny, st_core_acc} = t2r_s;

  always_comb begin
    status                     = '0;
    status[ST_CORE_ACC+:NC]    = st_core_acc;
    status[ST_CORE_DENY+:NC]   = st_core_deny;
    status[ST_SYS_ACC]         = st_sys_acc;
    status[ST_SYS_DENY]        = st_sys_deny;
    status[ST_CORE_TMO+:NC]    = st_core_tmo;
    status[ST_SYS_TMO]         = st_sys_tmo;
    status[ST_SINK_CG]         = st_sink_cg;
    status[ST_MSINK_CG]        = msink_gated;
    status[ST_CORE_GATE+:NC]   = st_core_gate;
    qreq_word                  = '0;
    qreq_word[QREQ_CORE+:MAX_CORES] = '1;
    qreq_word[QREQ_CORE+:NC]   = st_qreq[NC-1:0];
    qreq_word[QREQ_SYS]        = st_qreq[CH_SYS];
  end

  for (genvar c = 0; c < NCH; c++) begin : g_cnt_sync
    idl_sync_gray #(
      .W(EVCNT_W)
    ) u_sync_acc (
      .src_clk_i (trace_clk_i),
      .src_rst_ni(trace_rst_ni),
      .src_bin_i (acc_cnt_q[c]),
      .dst_clk_i (sys_gclk_o),
      .dst_rst_ni(sys_rst_ni),
      .dst_bin_o (acc_cnt_s[c])
    );

    idl_sync_gray #(
      .W(EVCNT_W)
    ) u_sync_deny (
      .src_clk_i (trace_clk_i),
      .src_rst_ni(trace_rst_ni),
      .src_bin_i (deny_cnt_q[c]),
      .dst_clk_i (sys_gclk_o),
      .dst_rst_ni(sys_rst_ni),
      .dst_bin_o (deny_cnt_s[c])
    );
  end

  always_comb begin
    core_cnt = '0;
    for (int unsigned i = 0; i < NC; i++) begin
      core_cnt[i] = {deny_cnt_s[i], acc_cnt_s[i]};
    end
  end

  idl_pwr_regs u_regs (
    .clk_i     (sys_gclk_o),
    .rst_ni    (sys_rst_ni),
    .regs      (regs),
    .ctrl_o    (cfg_ctrl),
    .wake_en_o (cfg_wake_en),
    .timeout_o (cfg_timeout),
    .src_idle_o(cfg_src_idle),
    .status_i  (status),
    .qreq_i    (qreq_word),
    .core_cnt_i(core_cnt),
    .sys_cnt_i ({deny_cnt_s[CH_SYS], acc_cnt_s[CH_SYS]})
  );

  // The time-out pulse is kept in tmo_last; the subsystem's Q_STOPPED flag has no consumer.
  logic unused;
  assign unused = ^{ch_tmo, ch_stopped[CH_SYS], ch_stopped_d[CH_SYS]};

endmodule
