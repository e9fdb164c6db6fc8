// idl_pwr: power and clock controller (doc/pwr.rst): root clock gates of every domain, idle
//   gates of the two sinks and the trace port, Q-Channel handshakes per core domain and for
//   the subsystem. Structural: it instantiates and wires the parts, one clock each.
// Function: idl_pwr_trace (trace_clk_i: the channel machines, flush bookkeeping, requests,
//   counters, hints, trace root gate), idl_pwr_sys (sys_clk_i: the exact APB and AXI idle at
//   the system stop, hub interface registers, system root gate), one idl_pwr_core per core
//   (core_clk_i[i]: isolation and core root gate), idl_pwr_tp (tp_clk_i: port root gate),
//   idl_pwr_cg idle gates (sink, memory sink, port), idl_pwr_regs (frame 7 on sys_gclk_o),
//   idl_pwr_wake (QACTIVE, no clock).
// Latency: core quiesce accepted at the edge that takes the funnel's flush done (with the
//   grant and the isolation returned); gate and isolation requests reach a core domain in 2 to
//   3 of its edges and return in 2 to 3 trace edges.
// Handshakes: Q-Channel device side on every channel (QACCEPTn, QDENY registers of
//   trace_clk_i; QACTIVE combinational); the hub's request/grant/deny four-phase levels
//   (system domain); flush_req_o one-cycle pulses, flush_done_i pulses (trace domain).
// Crossings: each at the port of the receiving part, through idl_sync_2ff there; the
//   counters through idl_sync_gray here. PWR_TIMEOUT and PWR_SRC_IDLE are quasi-static
//   (written while every channel is in Q_RUN), PWR_WAKE_EN feeds only the clockless QACTIVE.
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
  input  logic [NS-1:0]          funnel_tail_i,     // input k needs a flush (trace)
  input  logic [NS-1:0]          funnel_usable_i,   // a flush of k returns a marker (trace)
  output logic [NC-1:0]          core_q_off_o,      // core i quiesced, to the funnel (trace)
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

  if (NC < 1 || NC > MAX_CORES) begin : g_check_cores
    $error("idl_pwr: NUM_CORES must be 1 to 4");
  end
  if (NT < 1 || NT > MAX_TAPS) begin : g_check_taps
    $error("idl_pwr: NUM_TAPS must be 1 to 4");
  end
  if (RW < 1 || RW > 2) begin : g_check_retire
    $error("idl_pwr: RETIRE_WIDTH must be 1 or 2");
  end

  // ---- nets between the parts ------------------------------------------------------------
  // frame 7 (sys_gclk_o)
  logic [CTRL_W-1:0]           cfg_ctrl;
  logic [WAKE_W-1:0]           cfg_wake_en;
  logic [TMO_W-1:0]            cfg_timeout;
  logic [IDLE_W-1:0]           cfg_src_idle;
  // trace always-on registers
  logic                        sys_stop;        // subsystem stop decided
  logic [NC-1:0]               core_quiesce;    // core channel quiescing
  logic [NC-1:0]               core_stopped;    // core channel in Q_STOPPED
  logic [NC-1:0]               iso_core;        // core i isolation request
  logic                        iso_sys;         // isolation request of every core
  logic [NC-1:0]               gate_off;        // core i root gate request
  logic [NCH-1:0]              qreq_s;          // QREQn as synchronized
  logic [NCH-1:0]              tmo_last;        // last deny was a time-out
  logic [NCH-1:0][EVCNT_W-1:0] acc_cnt;         // accept counters
  logic [NCH-1:0][EVCNT_W-1:0] deny_cnt;        // deny counters
  logic                        sys_busy;        // subsystem busy hint
  logic [NC-1:0]               core_busy;       // core busy hints
  logic [NC-1:0]               halted_ref;      // wake references
  logic [NC-1:0]               qreq_ref;
  // system always-on registers
  logic                        sys_ack;         // system stop acknowledged
  logic                        sys_up;          // system domain out of reset
  // core always-on slices
  logic [NC-1:0]               iso_core_c;      // iso_core applied in core domain i
  logic [NC-1:0]               iso_sys_c;       // iso_sys applied in core domain i
  logic [NC-1:0]               gate_off_c;      // gate request applied in core domain i
  logic [NC-1:0]               halted_iso;      // rc_halted_i, 0 while core i is isolated
  logic [NC-1:0]               halted_reg;      // halted_iso, registered in core domain i
  // idle gates and the counters' receivers (sys_gclk_o)
  logic                        sink_gated;
  logic                        msink_gated;
  logic                        tport_gated;
  logic [NCH-1:0][EVCNT_W-1:0] acc_cnt_s;
  logic [NCH-1:0][EVCNT_W-1:0] deny_cnt_s;

  // ---- trace always-on part (trace_clk_i) ------------------------------------------------
  idl_pwr_trace #(
    .NUM_CORES(NC),
    .NUM_TAPS (NT)
  ) u_trace (
    .trace_clk_i       (trace_clk_i),
    .trace_rst_ni      (trace_rst_ni),
    .scan_en_i         (scan_en_i),
    .trace_gclk_o      (trace_gclk_o),
    .core_qreq_ni      (core_qreq_ni),
    .sys_qreq_ni       (sys_qreq_ni),
    .core_qaccept_no   (core_qaccept_no),
    .core_qdeny_o      (core_qdeny_o),
    .sys_qaccept_no    (sys_qaccept_no),
    .sys_qdeny_o       (sys_qdeny_o),
    .q_grant_i         (q_grant_i),
    .q_deny_i          (q_deny_i),
    .ctm_busy_i        (ctm_busy_i),
    .core_q_en_i       (cfg_ctrl[CTRL_CORE_Q_EN]),
    .sys_q_en_i        (cfg_ctrl[CTRL_SYS_Q_EN]),
    .sys_ack_i         (sys_ack),
    .sys_up_i          (sys_up),
    .tap_idle_i        (tap_idle_i),
    .sys_src_idle_i    (sys_src_idle_i),
    .dap_access_i      (dap_access_i),
    .dap_pwrup_i       (dap_pwrup_i),
    .jtag_active_i     (jtag_active_i),
    .core_idle_i       (core_idle_i),
    .core_iso_core_i   (iso_core_c),
    .core_iso_sys_i    (iso_sys_c),
    .core_gate_off_i   (gate_off_c),
    .core_halted_i     (halted_reg),
    .sys_stop_o        (sys_stop),
    .core_quiesce_o    (core_quiesce),
    .core_stopped_o    (core_stopped),
    .iso_core_o        (iso_core),
    .iso_sys_o         (iso_sys),
    .gate_off_o        (gate_off),
    .flush_req_o       (flush_req_o),
    .flush_done_i      (flush_done_i),
    .src_flush_i       (src_flush_i),
    .src_flush_busy_i  (src_flush_busy_i),
    .ts_stop_o         (ts_stop_o),
    .funnel_empty_i    (funnel_empty_i),
    .funnel_tail_i     (funnel_tail_i),
    .funnel_usable_i   (funnel_usable_i),
    .core_q_off_o      (core_q_off_o),
    .sink_idle_i       (sink_idle_i),
    .msink_fifo_empty_i(msink_fifo_empty_i),
    .tport_busy_i      (tport_busy_i),
    .dap_pwrup_ack_o   (dap_pwrup_ack_o),
    .timeout_i         (cfg_timeout),
    .qreq_s_o          (qreq_s),
    .tmo_last_o        (tmo_last),
    .acc_cnt_o         (acc_cnt),
    .deny_cnt_o        (deny_cnt),
    .sys_busy_o        (sys_busy),
    .core_busy_o       (core_busy),
    .halted_ref_o      (halted_ref),
    .qreq_ref_o        (qreq_ref)
  );

  // ---- system always-on part (sys_clk_i) -------------------------------------------------
  idl_pwr_sys #(
    .NUM_CORES(NC)
  ) u_sys (
    .sys_clk_i     (sys_clk_i),
    .sys_rst_ni    (sys_rst_ni),
    .scan_en_i     (scan_en_i),
    .sys_gclk_o    (sys_gclk_o),
    .sys_stop_i    (sys_stop),
    .core_quiesce_i(core_quiesce),
    .core_stopped_i(core_stopped),
    .core_qaccept_ni(core_qaccept_no),
    .sys_ack_o     (sys_ack),
    .sys_up_o      (sys_up),
    .q_req_o       (q_req_o),
    .q_active_o    (q_active_o),
    .apb_psel_i    (apb_psel_i),
    .apb_penable_i (apb_penable_i),
    .apb_penable_o (apb_penable_o),
    .m_awvalid_i   (m_awvalid_i),
    .m_awready_i   (m_awready_i),
    .m_wvalid_i    (m_wvalid_i),
    .m_bvalid_i    (m_bvalid_i),
    .m_bready_i    (m_bready_i),
    .m_bid_i       (m_bid_i)
  );

  // ---- core always-on slices (core_clk_i[i]) ---------------------------------------------
  for (genvar i = 0; i < NC; i++) begin : g_core
    idl_pwr_core #(
      .RETIRE_WIDTH(RW)
    ) u_core (
      .core_clk_i  (core_clk_i[i]),
      .core_rst_ni (core_rst_ni[i]),
      .scan_en_i   (scan_en_i),
      .core_gclk_o (core_gclk_o[i]),
      .iso_core_i  (iso_core[i]),
      .iso_sys_i   (iso_sys),
      .gate_off_i  (gate_off[i]),
      .cg_en_i     (cfg_ctrl[CTRL_SRC_CG_EN]),
      .iso_core_o  (iso_core_c[i]),
      .iso_sys_o   (iso_sys_c[i]),
      .gate_off_o  (gate_off_c[i]),
      .rt_valid_i  (rt_valid_i[i]),
      .rt_valid_o  (rt_valid_o[i]),
      .rc_halted_i (rc_halted_i[i]),
      .halted_iso_o(halted_iso[i]),
      .halted_reg_o(halted_reg[i]),
      .cg_force_o  (core_cg_force_o[i])
    );
  end

  // ---- trace port root gate (tp_clk_i) and the idle gates --------------------------------
  idl_pwr_tp u_tp (
    .tp_clk_i  (tp_clk_i),
    .tp_rst_ni (tp_rst_ni),
    .scan_en_i (scan_en_i),
    .sys_stop_i(sys_stop),
    .tp_rgclk_o(tp_rgclk_o)
  );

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

  // ---- QACTIVE (no clock) ----------------------------------------------------------------
  idl_pwr_wake #(
    .NUM_CORES(NC)
  ) u_wake (
    .sys_busy_i    (sys_busy),
    .core_busy_i   (core_busy),
    .halted_ref_i  (halted_ref),
    .qreq_ref_i    (qreq_ref),
    .dap_pwrup_i   (dap_pwrup_i),
    .jtag_active_i (jtag_active_i),
    .halted_iso_i  (halted_iso),
    .core_qreq_ni  (core_qreq_ni),
    .apb_psel_i    (apb_psel_i),
    .wake_i        (wake_i),
    .wake_en_i     (cfg_wake_en),
    .sys_qactive_o (sys_qactive_o),
    .core_qactive_o(core_qactive_o)
  );

  // ---- event counters into the gated system clock, frame 7 -------------------------------
  for (genvar c = 0; c < NCH; c++) begin : g_cnt_sync
    idl_sync_gray #(
      .W(EVCNT_W)
    ) u_sync_acc (
      .src_clk_i (trace_clk_i),
      .src_rst_ni(trace_rst_ni),
      .src_bin_i (acc_cnt[c]),
      .dst_clk_i (sys_gclk_o),
      .dst_rst_ni(sys_rst_ni),
      .dst_bin_o (acc_cnt_s[c])
    );

    idl_sync_gray #(
      .W(EVCNT_W)
    ) u_sync_deny (
      .src_clk_i (trace_clk_i),
      .src_rst_ni(trace_rst_ni),
      .src_bin_i (deny_cnt[c]),
      .dst_clk_i (sys_gclk_o),
      .dst_rst_ni(sys_rst_ni),
      .dst_bin_o (deny_cnt_s[c])
    );
  end

  idl_pwr_regs #(
    .NUM_CORES(NC)
  ) u_regs (
    .clk_i         (sys_gclk_o),
    .rst_ni        (sys_rst_ni),
    .regs          (regs),
    .ctrl_o        (cfg_ctrl),
    .wake_en_o     (cfg_wake_en),
    .timeout_o     (cfg_timeout),
    .src_idle_o    (cfg_src_idle),
    .sys_cg_force_o(sys_cg_force_o),
    .qaccept_ni    ({sys_qaccept_no, core_qaccept_no}),
    .qdeny_i       ({sys_qdeny_o, core_qdeny_o}),
    .tmo_last_i    (tmo_last),
    .gate_off_i    (gate_off),
    .qreq_s_i      (qreq_s),
    .sink_gated_i  (sink_gated),
    .msink_gated_i (msink_gated),
    .acc_cnt_i     (acc_cnt_s),
    .deny_cnt_i    (deny_cnt_s)
  );

endmodule
