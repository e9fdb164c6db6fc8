// idl_bte: bus trace encoder of one AXI tap (system clock), unit top.
// Function: idl_bte_front delays the capture register's tap cycles by TRK_LAT stages to meet
//   the tracker's events and decodes each cycle in the current resolution mode (FC, FT, BC,
//   BT, MT); idl_bte_coder runs the AW and AR control dictionaries and the four differential
//   coders; idl_bte_pack builds the records and their two groups; idl_bte_buf writes them into
//   the entry buffer or drops the cycle (overflow); idl_bte_msg aggregates them into messages.
//   Register slice idl_bte_regs. The capture, the tracker, the register slice and the mode,
//   flush and TIME control run on clk_i; the pipeline behind the capture runs on a gated
//   clock that stops when nothing is active or buffered (doc/bte.rst, Clock gating).
// Latency: a handshake on the tap is decoded TRK_LAT + 1 cycles later and reaches the buffer
//   six edges after that (doc/bte.rst, Latency and throughput). Throughput: one tap cycle
//   per clock, every channel handshaking, never stalled.
// Handshakes: cap and evt have no ready (observed, never stalled; excess is dropped and an
//   OVERFLOW message follows); msg is valid/ready; flush.req is a pulse answered by a
//   flush.done pulse after the flush message was accepted; regs is the idl_reg_if device side.
module idl_bte #(
  parameter int unsigned MAX_OUTSTANDING = 16,  // tracker entries per direction (1 to 16)
  parameter int unsigned DICT_ENTRIES    = 16   // control dictionary entries (2 to 16)
) (
  // clock, reset, DFT
  input  logic                      clk_i,      // ungated system clock
  input  logic                      rst_ni,     // synchronous reset, active low
  input  logic                      scan_en_i,  // DFT: forces the clock gate open
  input  logic                      cg_force_i, // power policy: keep the gate open
  // capture register and tracker
  idl_axi_if.tap                    cap,        // registered tap channels
  input  logic                      cap_en_i,   // capture enabled, aligned with cap
  output logic                      cap_en_o,   // the encoder needs the capture
  output logic [idl_pkg::SETTLE_W-1:0] settle_o,  // BTE_SETTLE.CYCLES, to the tracker
  output logic                      preen_en_o, // BTE_SETTLE.PREEN, to the tracker
  idl_axi_evt_if.sink               evt,        // tracker events, TRK_LAT after cap
  // timestamp
  input  logic [idl_pkg::TS_W-1:0]  ts_i,       // system-domain timestamp, binary
  // messages to the packetizer
  idl_msg_if.src                    msg,        // one message per transfer
  // flush
  idl_flush_if.source               flush,      // req pulse, sync level, done pulse
  // registers (frame offsets)
  idl_reg_if.dev                    regs,       // frame 20 + j
  // non-invasive debug gate (idl_prohib, doc/auth.rst)
  input  logic                      trace_allow_i, // 0: act as BMODE_OFF, whatever BTE_CTRL
  // power
  output logic                      idle_o      // nothing active, buffered or pending
);
  import idl_pkg::*;
  import idl_bte_pkg::*;

  if ((MAX_OUTSTANDING < 1) || (MAX_OUTSTANDING > 16)) begin : g_mo_chk
    $error("idl_bte: MAX_OUTSTANDING must be 1 to 16");
  end
  if ((DICT_ENTRIES < 2) || (DICT_ENTRIES > 16) || ((1 << $clog2(
      DICT_ENTRIES
    )) != DICT_ENTRIES)) begin : g_de_chk
    $error("idl_bte: DICT_ENTRIES must be a power of two from 2 to 16");
  end
  if (TRK_LAT < 2) begin : g_lat_chk
    $error("idl_bte: the delay stages need TRK_LAT of at least 2");
  end

  // ---------------------------------------------------------------------------------------
  // Register slice (ungated)
  // ---------------------------------------------------------------------------------------
  logic [2:0]          cfg_mode;
  logic [2:0]          req_mode;   // mode requested of the front end
  logic                cfg_mode_wr;
  logic                cfg_dcap;
  logic [CFG16_W-1:0]  cfg_bound;
  logic [NUM_CH-1:0]   cfg_chan_en;
  logic                cfg_idf_en;
  logic [AXI_ID_W-1:0] cfg_idf_val;
  logic [AXI_ID_W-1:0] cfg_idf_mask;
  logic [CFG16_W-1:0]  cfg_cg_cycles;
  logic                cfg_cg_en;
  logic [CFG16_W-1:0]  cfg_idle_close;
  logic                reg_flush_req;
  logic                reg_flush_sync;
  logic [2:0]          cur_mode;
  logic                pending;
  logic                gated;
  logic                fl_reg_pend;
  logic                fl_reg_take;
  logic                fl_merge;
  logic                fl_reg_done;
  logic                ovf_start;
  logic                ovf_msg;
  logic [NREC_W-1:0]   rec_num;
  logic [NREC_W-1:0]   drop_num;
  logic [1:0]          untracked;
  logic [1:0]          orphans;
  logic [1:0]          preens;
  logic                early_b;
  logic                forced;
  logic                flt_eff;
  logic [FILT_RANGES-1:0] flt_aw_en;
  logic [FILT_RANGES-1:0] flt_ar_en;
  logic [FILT_RANGES-1:0] flt_excl;
  logic [FILT_RANGES-1:0][AXI_ADDR_W-1:0] flt_lo;
  logic [FILT_RANGES-1:0][AXI_ADDR_W-1:0] flt_hi;
  logic [2:0]          flt_pval;
  logic [2:0]          flt_pcare;
  logic [1:0]          flt_removed;
  logic                flt_lost;

  idl_bte_regs u_regs (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .reg_req_i   (regs.req),
    .reg_we_i    (regs.we),
    .reg_addr_i  (regs.addr),
    .reg_wdata_i (regs.wdata),
    .reg_wstrb_i (regs.wstrb),
    .reg_ack_o   (regs.ack),
    .reg_rdata_o (regs.rdata),
    .reg_err_o   (regs.err),
    .mode_o      (cfg_mode),
    .mode_wr_o   (cfg_mode_wr),
    .dcap_o      (cfg_dcap),
    .bound_o     (cfg_bound),
    .chan_en_o   (cfg_chan_en),
    .idf_en_o    (cfg_idf_en),
    .idf_val_o   (cfg_idf_val),
    .idf_mask_o  (cfg_idf_mask),
    .cg_cycles_o (cfg_cg_cycles),
    .cg_en_o     (cfg_cg_en),
    .idle_close_o(cfg_idle_close),
    .settle_o    (settle_o),
    .preen_en_o  (preen_en_o),
    .flush_req_o (reg_flush_req),
    .flush_sync_o(reg_flush_sync),
    .flt_eff_o   (flt_eff),
    .flt_aw_en_o (flt_aw_en),
    .flt_ar_en_o (flt_ar_en),
    .flt_excl_o  (flt_excl),
    .flt_lo_o    (flt_lo),
    .flt_hi_o    (flt_hi),
    .flt_pval_o  (flt_pval),
    .flt_pcare_o (flt_pcare),
    .cur_mode_i  (cur_mode),
    .pending_i   (pending),
    .gated_i     (gated),
    .fl_pend_i   (fl_reg_pend),
    .fl_take_i   (fl_reg_take),
    .fl_merge_i  (fl_merge),
    .fl_done_i   (fl_reg_done),
    .ovf_start_i (ovf_start),
    .ovf_msg_i   (ovf_msg),
    .rec_num_i   (rec_num),
    .drop_num_i  (drop_num),
    .untracked_i (untracked),
    .orphans_i   (orphans),
    .preens_i    (preens),
    .early_b_i   (early_b),
    .flt_removed_i(flt_removed),
    .flt_lost_i  (flt_lost),
    .forced_i    (forced)
  );

  // ---------------------------------------------------------------------------------------
  // Clock gate of the pipeline behind the capture
  // ---------------------------------------------------------------------------------------
  logic               gclk;
  logic               clk_en;
  logic               quiet;
  logic               front_busy;
  logic               coder_busy;
  logic               pack_busy;
  logic               buf_empty;
  logic               ovf_open;
  logic               msg_busy;
  logic [CFG16_W-1:0] idle_cnt_q;  // consecutive quiet cycles, saturating

  // front_busy covers capture activity, the delay stages, C1 and every pending action
  // (flush, restart, mode switch). A flush request pulse is registered as pending on clk_i
  // and taken in the next cycle, so the gate need not open in the pulse's own cycle: the
  // register decode of a BTE_FLUSH write stays off the gate's enable latch.
  assign quiet = !front_busy && !coder_busy && !pack_busy && buf_empty && !ovf_open && !msg_busy;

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
                  ((cur_mode != BMODE_OFF) && (idle_cnt_q < cfg_cg_cycles));
  assign gated  = !clk_en;
  assign idle_o = quiet && !flush.req && !reg_flush_req;

  idl_clk_gate u_clk_gate (
    .clk_i    (clk_i),
    .en_i     (clk_en),
    .scan_en_i(scan_en_i),
    .clk_o    (gclk)
  );

  // ---------------------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------------------
  bte_cyc_t          c1;
  logic              c1_act;
  bte_cyc_t          c3;
  logic              c3_act;
  bte_dres_t         aw_res;
  bte_dres_t         ar_res;
  bte_diff_t         aw_d;
  bte_diff_t         ar_d;
  bte_diff_t         w_d;
  bte_diff_t         r_d;
  logic              rst_req;
  logic              rst_ack;
  logic              g_act;
  logic              g_ctrl_v;
  bte_ctrl_t         g_ctrl;
  logic              g_a_v;
  logic              g_b_v;
  bte_grp_t          g_a;
  bte_grp_t          g_b;
  logic [NREC_W-1:0] g_nrec;
  logic [TS_W-1:0]   g_ts;
  logic              head_v;
  bte_entry_t        head;
  logic              pop;
  logic              fl_if_done;

  // Non-invasive debug disabled: the front end sees BMODE_OFF (a disable, then an enable with
  // the register's mode when the gate allows tracing again).
  assign req_mode = trace_allow_i ? cfg_mode : BMODE_OFF;

  idl_bte_front #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_front (
    .clk_i        (clk_i),
    .gclk_i       (gclk),
    .rst_ni       (rst_ni),
    .gate_en_i    (clk_en),
    .cap          (cap),
    .cap_en_i     (cap_en_i),
    .evt          (evt),
    .ts_i         (ts_i),
    .req_mode_i   (req_mode),
    .mode_wr_i    (cfg_mode_wr),
    .dcap_i       (cfg_dcap),
    .chan_en_i    (cfg_chan_en),
    .idf_en_i     (cfg_idf_en),
    .idf_val_i    (cfg_idf_val),
    .idf_mask_i   (cfg_idf_mask),
    .bound_i      (cfg_bound),
    .flt_eff_i    (flt_eff),
    .flt_aw_en_i  (flt_aw_en),
    .flt_ar_en_i  (flt_ar_en),
    .flt_excl_i   (flt_excl),
    .flt_lo_i     (flt_lo),
    .flt_hi_i     (flt_hi),
    .flt_pval_i   (flt_pval),
    .flt_pcare_i  (flt_pcare),
    .fl_if_req_i  (flush.req),
    .fl_if_sync_i (flush.sync),
    .fl_reg_req_i (reg_flush_req),
    .fl_reg_sync_i(reg_flush_sync),
    .rst_req_i    (rst_req),
    .rst_ack_o    (rst_ack),
    .c1_o         (c1),
    .c1_act_o     (c1_act),
    .cur_mode_o   (cur_mode),
    .pending_o    (pending),
    .forced_o     (forced),
    .untracked_o  (untracked),
    .orphans_o    (orphans),
    .preens_o     (preens),
    .early_b_o    (early_b),
    .flt_removed_o(flt_removed),
    .flt_lost_o   (flt_lost),
    .cap_en_o     (cap_en_o),
    .fl_reg_pend_o(fl_reg_pend),
    .fl_reg_take_o(fl_reg_take),
    .busy_o       (front_busy)
  );

  idl_bte_coder #(
    .DICT_ENTRIES(DICT_ENTRIES)
  ) u_coder (
    .clk_i   (gclk),
    .rst_ni  (rst_ni),
    .c1_i    (c1),
    .c1_act_i(c1_act),
    .c3_o    (c3),
    .c3_act_o(c3_act),
    .aw_res_o(aw_res),
    .ar_res_o(ar_res),
    .aw_d_o  (aw_d),
    .ar_d_o  (ar_d),
    .w_d_o   (w_d),
    .r_d_o   (r_d),
    .busy_o  (coder_busy)
  );

  idl_bte_pack u_pack (
    .clk_i     (gclk),
    .rst_ni    (rst_ni),
    .c3_i      (c3),
    .c3_act_i  (c3_act),
    .aw_res_i  (aw_res),
    .ar_res_i  (ar_res),
    .aw_d_i    (aw_d),
    .ar_d_i    (ar_d),
    .w_d_i     (w_d),
    .r_d_i     (r_d),
    .g_act_o   (g_act),
    .g_ctrl_v_o(g_ctrl_v),
    .g_ctrl_o  (g_ctrl),
    .g_a_v_o   (g_a_v),
    .g_b_v_o   (g_b_v),
    .g_a_o     (g_a),
    .g_b_o     (g_b),
    .g_nrec_o  (g_nrec),
    .g_ts_o    (g_ts),
    .busy_o    (pack_busy)
  );

  idl_bte_buf u_buf (
    .clk_i      (gclk),
    .rst_ni     (rst_ni),
    .g_act_i    (g_act),
    .g_ctrl_v_i (g_ctrl_v),
    .g_ctrl_i   (g_ctrl),
    .g_a_v_i    (g_a_v),
    .g_b_v_i    (g_b_v),
    .g_a_i      (g_a),
    .g_b_i      (g_b),
    .g_nrec_i   (g_nrec),
    .g_ts_i     (g_ts),
    .rst_req_o  (rst_req),
    .rst_ack_i  (rst_ack),
    .head_v_o   (head_v),
    .head_o     (head),
    .pop_i      (pop),
    .empty_o    (buf_empty),
    .ovf_open_o (ovf_open),
    .ovf_start_o(ovf_start),
    .ovf_msg_o  (ovf_msg),
    .fl_merge_o (fl_merge),
    .rec_num_o  (rec_num),
    .drop_num_o (drop_num)
  );

  idl_bte_msg u_msg (
    .clk_i        (gclk),
    .rst_ni       (rst_ni),
    .head_v_i     (head_v),
    .head_i       (head),
    .pop_o        (pop),
    .idle_close_i (cfg_idle_close),
    .msg          (msg),
    .fl_if_done_o (fl_if_done),
    .fl_reg_done_o(fl_reg_done),
    .busy_o       (msg_busy)
  );

  assign flush.done = fl_if_done;

endmodule
