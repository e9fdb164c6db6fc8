// idl_tport: parallel off-chip trace port, digital side (doc/tport.rst).
// Function: frame 10 in the trace domain (idl_tport_regs), the dual-clock FIFO that carries
//   the replicator's port output {marker, word} into the port clock, the crossings of the
//   enable, the trigger and the status, and the port-domain framing and serializer
//   (idl_tport_tx) that drives the data, control and clock-enable pins.
// Latency: a word written into the FIFO is offered in the port domain 3 port edges later;
//   EN reaches the port in 2 to 3 port edges; the trigger in 3 to 4; the status snapshot
//   is refreshed about every 4 trace plus 6 port cycles.
// Handshakes: in is valid/ready (ready is the FIFO's registered write ready); regs is an
//   idl_reg_if device. tp_en_o, flush_req_o and filter_o go to idl_repl in the trace domain;
//   busy_o and the port-root idle and wake levels go to idl_pwr.
// Clocks: clk_i trace (gated); tp_clk_i the port clock after the root gate; tp_gclk_i after
//   the idle gate (the same clock, stopped while the port is idle).
module idl_tport
  import idl_pkg::*;
  import idl_tport_pkg::*;
#(
  parameter int unsigned W        = 64,  // funnel word width, 32 or 64
  parameter int unsigned TP_MAX_W = 16,  // data pins, 4, 8 or 16
  localparam int unsigned NOUT = REPL_OUTS
) (
  // trace domain
  input  logic                              clk_i,           // trace clock (gated)
  input  logic                              rst_ni,          // trace reset, active low
  idl_reg_if.dev                            regs,            // frame 10
  idl_word_if.rx                            in,              // replicator's port output
  input  logic                              trig_i,          // trigger pulse
  output logic                              tp_en_o,         // port branch enable
  output logic                              flush_req_o,     // pulse: stop with flush
  output logic [NOUT-1:0][NUM_SRC_IDS-1:0]  filter_o,        // replicator filters
  output logic                              busy_o,          // drain wait for idl_pwr
  // port domain
  input  logic                              tp_clk_i,        // port clock after the root gate
  input  logic                              tp_gclk_i,       // port clock after the idle gate
  input  logic                              tp_rst_ni,       // port reset, active low
  output logic                              tp_idle_o,       // port root: idle for the gate
  output logic                              tp_wake_o,       // port root: EN seen
  output logic [TP_MAX_W-1:0]               tp_data_rise_o,  // pins, rise beat
  output logic [TP_MAX_W-1:0]               tp_data_fall_o,  // pins, fall beat
  output logic                              tp_ctl_rise_o,   // control pin, rise beat
  output logic                              tp_ctl_fall_o,   // control pin, fall beat
  output logic                              tp_clk_en_o      // forwarded clock runs
);

  localparam int unsigned FIFO_W = W + 1;
  localparam int unsigned CNT_W = $clog2(TP_FIFO_DEPTH) + 1;
  localparam int unsigned SNAP_W = TP_SNAP_FLAGS_W + TP_BYTES_W;
  localparam logic [2:0] BACK_RESET = 3'b100;  // {drained, run, on} of a port in reset

  // configuration (trace registers, quasi-static in the port domain)
  logic                       cfg_en;
  logic                       cfg_ctl;
  logic                       cfg_trig_stop;
  logic [TP_WIDTH_W-1:0]      cfg_width;
  logic                       cfg_pat_en;
  logic [TP_PAT_SEL_W-1:0]    cfg_pat_sel;
  logic                       cfg_pat_cont;
  logic [TP_PERIOD_W-1:0]     cfg_period;
  logic [REG_DATA_W-1:0]      cfg_post;
  logic [REG_DATA_W-1:0]      cfg_pat_count;
  logic                       cmd_trig;
  // crossings
  logic                       trig_src;       // trace: trigger into the pulse synchronizer
  logic                       trig_busy;
  logic                       trig_tp;        // port: trigger pulse
  logic                       en_tp;          // port root: synchronized EN
  logic [2:0]                 back_tp;        // port: {drained, run, on}
  logic [2:0]                 back_sync;      // trace: synchronized
  logic [2:0]                 back_s;         // trace: synchronized, reset value until tp_up
  logic                       tp_up;          // trace: the port domain is out of reset
  logic                       snap_busy;
  logic                       snap_rsp;       // unused response
  logic                       snap_rsp_data;
  logic                       snap_req_tr;    // trace: a snapshot arrived
  logic [SNAP_W-1:0]          snap_data_tr;
  logic [TP_SNAP_FLAGS_W-1:0] snap_flags_q;
  logic [TP_BYTES_W-1:0]      snap_bytes_q;
  // FIFO
  logic [FIFO_W-1:0]          rd_data;
  logic                       rd_valid;
  logic                       rd_ready;
  logic [CNT_W-1:0]           wr_count;
  logic [CNT_W-1:0]           rd_count;
  // port domain
  logic [TP_SNAP_FLAGS_W-1:0] st_flags;
  logic [TP_BYTES_W-1:0]      st_bytes;
  logic                       tx_run;
  logic                       tx_busy;
  logic [TP_MAX_W-1:0]        rise;
  logic [TP_MAX_W-1:0]        fall;
  logic                       ctl_r;
  logic                       ctl_f;
  logic                       clk_en;
  logic                       idle1_q;        // port root: idle in the last cycle
  logic                       idle2_q;        // and in the one before
  logic                       wake_q;

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_tport: W must be 32 or 64");
  end
  if (TP_MAX_W < 4 || TP_MAX_W > 16 || (TP_MAX_W & (TP_MAX_W - 1)) != 0) begin : g_param_check
    $error("idl_tport: TP_MAX_W must be 4, 8 or 16");
  end

  // ---- frame 10 ----------------------------------------------------------------------------
  idl_tport_regs #(
    .W       (W),
    .TP_MAX_W(TP_MAX_W)
  ) u_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .regs           (regs),
    .cfg_en_o       (cfg_en),
    .cfg_ctl_o      (cfg_ctl),
    .cfg_trig_stop_o(cfg_trig_stop),
    .cfg_width_o    (cfg_width),
    .cfg_pat_en_o   (cfg_pat_en),
    .cfg_pat_sel_o  (cfg_pat_sel),
    .cfg_pat_cont_o (cfg_pat_cont),
    .cfg_period_o   (cfg_period),
    .cfg_post_o     (cfg_post),
    .cfg_pat_count_o(cfg_pat_count),
    .filter_o       (filter_o),
    .cmd_stop_o     (flush_req_o),
    .cmd_trig_o     (cmd_trig),
    .tp_on_i        (back_s[0]),
    .tp_run_i       (back_s[1]),
    .snap_flags_i   (snap_flags_q),
    .snap_bytes_i   (snap_bytes_q)
  );

  // The port branch takes words only while EN is set here and the port domain reports that it
  // runs; without a running port clock the second term is not defined, the first holds it off.
  assign tp_en_o = cfg_en && back_s[1];
  assign busy_o  = cfg_en && !((wr_count == '0) && back_s[2]);

  // ---- FIFO into the port domain -----------------------------------------------------------
  idl_fifo_async #(
    .W    (FIFO_W),
    .DEPTH(TP_FIFO_DEPTH)
  ) u_fifo (
    .wr_clk_i  (clk_i),
    .wr_rst_ni (rst_ni),
    .wr_valid_i(in.valid[0]),
    .wr_ready_o(in.ready[0]),
    .wr_data_i ({in.marker[0], in.data[0]}),
    .wr_count_o(wr_count),
    .rd_clk_i  (tp_gclk_i),
    .rd_rst_ni (tp_rst_ni),
    .rd_valid_o(rd_valid),
    .rd_ready_i(rd_ready),
    .rd_data_o (rd_data),
    .rd_count_o(rd_count)
  );

  // ---- crossings -------------------------------------------------------------------------
  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b0)
  ) u_sync_en (
    .clk_i (tp_clk_i),
    .rst_ni(tp_rst_ni),
    .d_i   (cfg_en),
    .q_o   (en_tp)
  );

  // A trigger while the synchronizer is busy with the previous one is dropped (only the first
  // trigger of a capture is marked, doc/tport.rst).
  assign trig_src = (trig_i || cmd_trig) && !trig_busy;

  idl_sync_pulse u_sync_trig (
    .src_clk_i  (clk_i),
    .src_rst_ni (rst_ni),
    .src_pulse_i(trig_src),
    .src_busy_o (trig_busy),
    .dst_clk_i  (tp_clk_i),
    .dst_rst_ni (tp_rst_ni),
    .dst_pulse_o(trig_tp)
  );

  assign back_tp = {st_flags[TP_ST_DRAINED], tx_run, en_tp};

  idl_sync_2ff #(
    .W        (3),
    .RESET_VAL(BACK_RESET)
  ) u_sync_back (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (back_tp),
    .q_o   (back_sync)
  );

  // The port domain's registers reset only at port-clock edges: with tp_clk_i tied low they
  // keep power-up values, and the levels and the snapshot from them would cross as if set.
  // Its reset (the idl_rst_sync register, asserted without a clock) crosses here; until it
  // is seen released the trace side reads the reset values. The port registers are reset
  // at least one port edge before the release, so their synchronizers hold true values by
  // the time the release has crossed.
  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b0)
  ) u_sync_tprst (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (tp_rst_ni),
    .q_o   (tp_up)
  );

  assign back_s = tp_up ? back_sync : BACK_RESET;

  // Status snapshot: a new transfer starts as soon as the previous one completed; the trace
  // side keeps the last one. The payload is captured at the request, so flags and count are
  // from the same port cycle.
  idl_cdc_req_ack #(
    .REQ_W(SNAP_W),
    .RSP_W(1)
  ) u_snap (
    .src_clk_i     (tp_clk_i),
    .src_rst_ni    (tp_rst_ni),
    .src_req_i     (!snap_busy),
    .src_req_data_i({st_flags, st_bytes}),
    .src_busy_o    (snap_busy),
    .src_rsp_o     (snap_rsp),
    .src_rsp_data_o(snap_rsp_data),
    .dst_clk_i     (clk_i),
    .dst_rst_ni    (rst_ni),
    .dst_req_o     (snap_req_tr),
    .dst_req_data_o(snap_data_tr),
    .dst_rsp_i     (snap_req_tr),
    .dst_rsp_data_i(1'b0)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snap_flags_q <= '0;
      snap_bytes_q <= '0;
    end else if (snap_req_tr && tp_up) begin
      snap_flags_q <= snap_data_tr[SNAP_W-1-:TP_SNAP_FLAGS_W];
      snap_bytes_q <= snap_data_tr[TP_BYTES_W-1:0];
    end
  end

  // ---- port domain -------------------------------------------------------------------------
  idl_tport_tx #(
    .W       (W),
    .TP_MAX_W(TP_MAX_W)
  ) u_tx (
    .clk_i          (tp_gclk_i),
    .rst_ni         (tp_rst_ni),
    .en_i           (en_tp),
    .cfg_ctl_i      (cfg_ctl),
    .cfg_trig_stop_i(cfg_trig_stop),
    .cfg_width_i    (cfg_width),
    .cfg_pat_en_i   (cfg_pat_en),
    .cfg_pat_sel_i  (cfg_pat_sel),
    .cfg_pat_cont_i (cfg_pat_cont),
    .cfg_pat_count_i(cfg_pat_count),
    .cfg_period_i   (cfg_period),
    .cfg_post_i     (cfg_post),
    .trig_i         (trig_tp),
    .rd_valid_i     (rd_valid),
    .rd_marker_i    (rd_data[W]),
    .rd_data_i      (rd_data[W-1:0]),
    .rd_ready_o     (rd_ready),
    .data_rise_o    (rise),
    .data_fall_o    (fall),
    .ctl_rise_o     (ctl_r),
    .ctl_fall_o     (ctl_f),
    .clk_en_o       (clk_en),
    .st_flags_o     (st_flags),
    .st_bytes_o     (st_bytes),
    .run_o          (tx_run),
    .busy_o         (tx_busy)
  );

  // Idle gate inputs (port root registers): idle for two cycles with EN low and nothing held
  // or offered by the FIFO, so words that were written before EN fell have arrived first.
  always_ff @(posedge tp_clk_i) begin
    if (!tp_rst_ni) begin
      idle1_q <= 1'b0;
      idle2_q <= 1'b0;
      wake_q  <= 1'b0;
    end else begin
      idle1_q <= !en_tp && !tx_busy;
      idle2_q <= idle1_q;
      wake_q  <= en_tp;
    end
  end

  assign tp_idle_o = idle1_q && idle2_q && !en_tp && !tx_busy;
  assign tp_wake_o = wake_q || en_tp;

  // Pins: registers of the port domain, forced to 0 while the port reset is asserted (the
  // reset comes from the asynchronous-assert synchronizer, so they are known before tp_clk
  // runs).
  assign tp_data_rise_o = rise & {TP_MAX_W{tp_rst_ni}};
  assign tp_data_fall_o = fall & {TP_MAX_W{tp_rst_ni}};
  assign tp_ctl_rise_o  = ctl_r & tp_rst_ni;
  assign tp_ctl_fall_o  = ctl_f & tp_rst_ni;
  assign tp_clk_en_o    = clk_en & tp_rst_ni;

  // Unused: the FIFO read count, the snapshot response, the word fields the port ignores.
  logic unused;
  assign unused = ^{rd_count, snap_rsp, snap_rsp_data, in.nbytes[0], in.eop[0]};

endmodule
