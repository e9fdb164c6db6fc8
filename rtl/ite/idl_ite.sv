// idl_ite: instruction trace encoder of one core (core clock), unit top.
// Function: the compare stage (idl_ite_fcmp, ungated) registers the retirement slots and
//   compares them with the trace filter; stage 1 (idl_ite_filter, ungated) decides what is
//   traced, pairs discontinuities and traps with their targets and writes entries into the
//   record buffer (idl_ite_recbuf); stages 2 and 3 (idl_addr_comp) match the target
//   dictionary and slice
//   addresses; stage 4 (idl_ite_enc) packs records into messages. Register slice
//   idl_ite_regs. Stage 1 and the register slice run on clk_i; the buffer and stages 2 to 4
//   run on a gated clock that stops, with nothing buffered, when the encoder is disabled
//   (after the flush with SYNC that clearing EN requests) or enabled and idle for
//   ITE_CLKGATE cycles.
// Latency: a slot is sampled at the edge that ends its retirement cycle; its record is in the
//   stage-4 register five edges later and in a message one edge after that (doc/ite.rst).
//   Throughput: RETIRE_WIDTH slots per cycle in, one record per cycle through the compressor.
// Handshakes: retire has no ready (the core is never stalled; events are dropped and an
//   OVERFLOW message follows when the buffer is full); msg is valid/ready; flush.req is a
//   pulse answered by a flush.done pulse after the flush message was accepted; regs is the
//   idl_reg_if device side.
module idl_ite #(
  parameter int unsigned RETIRE_WIDTH = 2,  // retirement slots per cycle (1 or 2)
  parameter int unsigned DICT_ENTRIES = 16  // target dictionary entries (power of two)
) (
  // clock, reset, DFT
  input  logic                      clk_i,      // ungated core clock
  input  logic                      rst_ni,     // synchronous reset, active low
  input  logic                      scan_en_i,  // DFT: forces the clock gate open
  input  logic                      cg_force_i, // power policy: keep the gate open
  // retirement ingress
  idl_retire_if.enc                 retire,     // RETIRE_WIDTH slots per cycle
  // timestamp and trigger sequencer state (both in the core domain)
  input  logic [idl_pkg::TS_W-1:0]  ts_i,       // synchronized timestamp, binary
  input  logic [idl_ite_pkg::SEQ_STATE_W-1:0] seq_i,  // sequencer state (seq_q)
  // messages to the packetizer
  idl_msg_if.src                    msg,        // one message per transfer
  // flush
  idl_flush_if.source               flush,      // req pulse, sync level, done pulse
  // registers (frame offsets)
  idl_reg_if.dev                    regs,       // frame 16 + i
  // non-invasive debug gate (idl_prohib, doc/auth.rst)
  input  logic                      trace_allow_i, // 0: act as disabled, whatever ITE_CTRL.EN
  input  logic                      trace_dis_i,   // pulse: first cycle with trace_allow_i 0
  // power
  output logic                      idle_o      // nothing buffered, pipeline empty
);
  import idl_pkg::*;
  import idl_ite_pkg::*;

  localparam int unsigned NW = RETIRE_WIDTH + 1;  // buffer writes per cycle
  localparam int unsigned DEPTH = 8 * RETIRE_WIDTH;  // record buffer entries
  localparam int unsigned CNT_W = $clog2(DEPTH) + 1;
  localparam int unsigned DROP_W = $clog2(2 * RETIRE_WIDTH + 1);
  // register flushes in flight: at most one per entry in the buffer, stages 2 and 3, the
  // stage-4 register, the message register and the completion pulse
  localparam int unsigned FLQ_W = $clog2(DEPTH + 6);
  localparam int unsigned OFF_W = $clog2(RETIRE_WIDTH + 1);

  if ((RETIRE_WIDTH < 1) || (RETIRE_WIDTH > 2)) begin : g_rw_chk
    $error("idl_ite: RETIRE_WIDTH must be 1 or 2");
  end
  if ((DICT_ENTRIES < 2) || (DICT_ENTRIES > 64) || ((1 << $clog2(
      DICT_ENTRIES
    )) != DICT_ENTRIES)) begin : g_de_chk
    $error("idl_ite: DICT_ENTRIES must be a power of two from 2 to 64");
  end

  // ---------------------------------------------------------------------------------------
  // Register slice (ungated)
  // ---------------------------------------------------------------------------------------
  logic               cfg_en;
  logic [CFG16_W-1:0] cfg_sync_period;
  logic [CFG16_W-1:0] cfg_idle_close;
  logic [CFG16_W-1:0] cfg_cg_cycles;
  logic               cfg_cg_en;
  logic               reg_flush_req;
  logic               reg_flush_sync;
  logic               reg_flush_dis;   // pulse: EN cleared, flush with SYNC
  logic               cfg_en_reg;      // ITE_CTRL.EN
  logic               reg_flush_dis_w; // pulse: EN cleared by a write
  logic               reg_flush_done;
  logic               reg_flush_wait;
  logic               reg_flush_wr;
  logic               gated;
  logic               ovf_start;
  logic               ovf_msg;
  logic [DROP_W-1:0]  drop_num;
  ite_filt_cfg_t      cfg_filt;
  logic               s1_on;
  logic               s1_ss;
  logic [OFF_W-1:0]   off_num;
  trace_off_e         off_reason;

  idl_ite_regs #(
    .DROP_W(DROP_W),
    .FLQ_W (FLQ_W),
    .OFF_W (OFF_W)
  ) u_regs (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .reg_req_i    (regs.req),
    .reg_we_i     (regs.we),
    .reg_addr_i   (regs.addr),
    .reg_wdata_i  (regs.wdata),
    .reg_wstrb_i  (regs.wstrb),
    .reg_ack_o    (regs.ack),
    .reg_rdata_o  (regs.rdata),
    .reg_err_o    (regs.err),
    .en_o         (cfg_en_reg),
    .sync_period_o(cfg_sync_period),
    .idle_close_o (cfg_idle_close),
    .cg_cycles_o  (cfg_cg_cycles),
    .cg_en_o      (cfg_cg_en),
    .flush_req_o  (reg_flush_req),
    .flush_sync_o (reg_flush_sync),
    .flush_dis_o  (reg_flush_dis_w),
    .filt_o       (cfg_filt),
    .flush_wait_i (reg_flush_wait),
    .flush_wr_i   (reg_flush_wr),
    .flush_done_i (reg_flush_done),
    .gated_i      (gated),
    .ovf_start_i  (ovf_start),
    .ovf_msg_i    (ovf_msg),
    .drop_num_i   (drop_num),
    .on_i         (s1_on),
    .ss_i         (s1_ss),
    .seq_i        (seq_i),
    .off_num_i    (off_num),
    .off_reason_i (off_reason)
  );

  // Non-invasive debug disabled: the encoder acts as disabled by its register, and the fall
  // requests the disable's flush with SYNC in the cycle the enable reads 0, as a write does.
  assign cfg_en        = cfg_en_reg && trace_allow_i;
  assign reg_flush_dis = reg_flush_dis_w || (trace_dis_i && cfg_en_reg);

  // ---------------------------------------------------------------------------------------
  // Ingress and compare stage, stage 1 (ungated)
  // ---------------------------------------------------------------------------------------
  logic [NW:0]                          buf_free_ge;  // bit k: k or more entries free
  logic [CNT_W-1:0]                     buf_count;
  logic [$clog2(NW+1)-1:0]              wr_num;
  ite_entry_t [NW-1:0]                  wr_entry;
  logic                                 s1_active;
  logic                                 s1_dis_wait;
  logic                                 s1_ovf;
  logic                                 fc_busy;
  logic                                 fl_if_req;    // flush requests, delayed
  logic                                 fl_if_sync;
  logic                                 fl_reg_req;
  logic                                 fl_reg_sync;
  logic                                 fl_dis_req;
  logic [RETIRE_WIDTH-1:0]              cv_valid;     // condition register
  logic                                 cv_en;
  logic [RETIRE_WIDTH-1:0][PC_W-1:0]    cv_pc;
  itype_e [RETIRE_WIDTH-1:0]            cv_itype;
  priv_e [RETIRE_WIDTH-1:0]             cv_priv;
  logic [RETIRE_WIDTH-1:0][CAUSE_W-1:0] cv_cause;
  logic [RETIRE_WIDTH-1:0]              cv_cond;
  trace_off_e [RETIRE_WIDTH-1:0]        cv_reason;
  logic [RETIRE_WIDTH-1:0]              cv_start;
  logic [RETIRE_WIDTH-1:0]              cv_stop;
  logic [TS_W-1:0]                      cv_ts;
  logic [TS_W-1:0]                      now_ts;

  idl_ite_fcmp #(
    .RETIRE_WIDTH(RETIRE_WIDTH)
  ) u_fcmp (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rt_valid_i      (retire.valid),
    .rt_pc_i         (retire.pc),
    .rt_itype_i      (retire.itype),
    .rt_priv_i       (retire.priv),
    .rt_cause_i      (retire.cause),
    .ts_i            (ts_i),
    .en_i            (cfg_en),
    .cfg_i           (cfg_filt),
    .seq_i           (seq_i),
    .dis_wait_i      (s1_dis_wait),
    .ovf_i           (s1_ovf),
    .flush_if_req_i  (flush.req),
    .flush_if_sync_i (flush.sync),
    .flush_reg_req_i (reg_flush_req),
    .flush_reg_sync_i(reg_flush_sync),
    .flush_dis_req_i (reg_flush_dis),
    .fl_if_req_o     (fl_if_req),
    .fl_if_sync_o    (fl_if_sync),
    .fl_reg_req_o    (fl_reg_req),
    .fl_reg_sync_o   (fl_reg_sync),
    .fl_dis_req_o    (fl_dis_req),
    .cv_valid_o      (cv_valid),
    .cv_en_o         (cv_en),
    .cv_pc_o         (cv_pc),
    .cv_itype_o      (cv_itype),
    .cv_priv_o       (cv_priv),
    .cv_cause_o      (cv_cause),
    .cv_cond_o       (cv_cond),
    .cv_reason_o     (cv_reason),
    .cv_start_o      (cv_start),
    .cv_stop_o       (cv_stop),
    .cv_ts_o         (cv_ts),
    .now_ts_o        (now_ts),
    .busy_o          (fc_busy)
  );

  idl_ite_filter #(
    .RETIRE_WIDTH(RETIRE_WIDTH),
    .NW          (NW)
  ) u_filter (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cv_valid_i      (cv_valid),
    .cv_en_i         (cv_en),
    .cv_pc_i         (cv_pc),
    .cv_itype_i      (cv_itype),
    .cv_priv_i       (cv_priv),
    .cv_cause_i      (cv_cause),
    .cv_cond_i       (cv_cond),
    .cv_reason_i     (cv_reason),
    .cv_start_i      (cv_start),
    .cv_stop_i       (cv_stop),
    .cv_ts_i         (cv_ts),
    .now_ts_i        (now_ts),
    .sync_period_i   (cfg_sync_period),
    .start_en_i      (cfg_filt.start_en),
    .flush_if_req_i  (fl_if_req),
    .flush_if_sync_i (fl_if_sync),
    .flush_reg_req_i (fl_reg_req),
    .flush_reg_sync_i(fl_reg_sync),
    .flush_dis_req_i (fl_dis_req),
    .free_ge_i       (buf_free_ge),
    .wr_num_o        (wr_num),
    .wr_entry_o      (wr_entry),
    .active_o        (s1_active),
    .ovf_start_o     (ovf_start),
    .ovf_msg_o       (ovf_msg),
    .drop_num_o      (drop_num),
    .fl_reg_wait_o   (reg_flush_wait),
    .fl_reg_wr_o     (reg_flush_wr),
    .dis_wait_o      (s1_dis_wait),
    .ovf_o           (s1_ovf),
    .on_o            (s1_on),
    .ss_o            (s1_ss),
    .off_num_o       (off_num),
    .off_reason_o    (off_reason)
  );

  // ---------------------------------------------------------------------------------------
  // Clock gate of the buffer and stages 2 to 4
  // ---------------------------------------------------------------------------------------
  logic               gclk;         // gated clock
  logic               clk_en;       // gate enable
  logic               pipe_busy;    // buffer, compressor or message stage hold something
  logic               comp_busy;
  logic               enc_busy;
  logic               quiet;        // nothing buffered and nothing arriving
  logic [CFG16_W-1:0] idle_cnt_q;   // consecutive quiet cycles, saturating

  assign pipe_busy = (buf_count != '0) || comp_busy || enc_busy;
  // A flush request writes its entry in the cycle it arrives, so it opens the gate itself;
  // so does the flush of a disable, which arrives when EN already reads 0. The gate then
  // stays open while the request waits (s1_active) and its entry and messages are in the
  // pipeline, up to the completion pulse (enc_busy).
  // The compare stage's slots and delayed flush requests (fc_busy) count like those of
  // stage 1: they are flops, so the gate opens in time for the entry they write.
  assign quiet     = !pipe_busy && !s1_active && !fc_busy && !flush.req && !reg_flush_req &&
                     !reg_flush_dis;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      idle_cnt_q <= '0;
    end else if (!quiet) begin
      idle_cnt_q <= '0;
    end else if (idle_cnt_q != '1) begin
      idle_cnt_q <= idle_cnt_q + 1'b1;
    end
  end

  // Reset needs the clock (synchronous reset of the gated registers).
  assign clk_en = !rst_ni || cg_force_i || !cfg_cg_en || !quiet ||
                  (cfg_en && (idle_cnt_q < cfg_cg_cycles));
  assign gated  = !clk_en;
  assign idle_o = quiet;

  idl_clk_gate u_clk_gate (
    .clk_i    (clk_i),
    .en_i     (clk_en),
    .scan_en_i(scan_en_i),
    .clk_o    (gclk)
  );

  // ---------------------------------------------------------------------------------------
  // Record buffer and stages 2 to 4 (gated)
  // ---------------------------------------------------------------------------------------
  logic                    rec_valid;
  ite_rec_t                rec;
  logic                    rec_take;
  logic                    enc_valid;
  ite_enc_t                enc_rec;
  logic                    enc_take;

  idl_ite_recbuf #(
    .NW   (NW),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
  ) u_recbuf (
    .clk_i      (gclk),
    .rst_ni     (rst_ni),
    .wr_num_i   (wr_num),
    .wr_entry_i (wr_entry),
    .free_ge_o  (buf_free_ge),
    .count_o    (buf_count),
    .rec_valid_o(rec_valid),
    .rec_o      (rec),
    .rec_take_i (rec_take)
  );

  idl_addr_comp #(
    .DICT_ENTRIES(DICT_ENTRIES)
  ) u_addr_comp (
    .clk_i       (gclk),
    .rst_ni      (rst_ni),
    .rec_valid_i (rec_valid),
    .rec_i       (rec),
    .rec_take_o  (rec_take),
    .out_valid_o (enc_valid),
    .out_o       (enc_rec),
    .out_take_i  (enc_take),
    .busy_o      (comp_busy)
  );

  idl_ite_enc u_enc (
    .clk_i           (gclk),
    .rst_ni          (rst_ni),
    .idle_close_i    (cfg_idle_close),
    .in_valid_i      (enc_valid),
    .in_i            (enc_rec),
    .in_take_o       (enc_take),
    .msg_valid_o     (msg.valid),
    .msg_ready_i     (msg.ready),
    .msg_mtype_o     (msg.mtype),
    .msg_nbytes_o    (msg.nbytes),
    .msg_payload_o   (msg.payload),
    .msg_ts_o        (msg.ts),
    .msg_flush_o     (msg.flush),
    .flush_done_o    (flush.done),
    .flush_reg_done_o(reg_flush_done),
    .busy_o          (enc_busy)
  );

endmodule
