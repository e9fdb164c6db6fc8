// idl_sink_mem: memory sink, an AXI4 64-bit write master into a ring in system memory
//   (system domain, doc/sink_mem.rst).
// Function: idl_sink_mem_pack reads the replicator's words from the FIFO and packs them into
//   64-bit beats and burst descriptors; idl_sink_mem_buf holds four bursts; idl_sink_mem_axi
//   issues INCR bursts of up to 16 beats inside 128-byte blocks, up to four outstanding;
//   idl_sink_mem_ring checks the ring, keeps the write pointer, fill and threshold and the
//   stop-on-full space; idl_sink_mem_regs is frame 4. Starts are checked here: the first of
//   ring code, uncleared bus or protocol error (4) and busy (5) refuses the start.
// Latency: as in the submodules; a word read from the FIFO is in the buffer one cycle later.
// Handshakes: in is valid/ready (in.ready from registers only); m_axi as AXI4; flush_req_o
//   and err_o / prot_err_o are one-cycle pulses (the cycle after the failing or stray
//   response); capture_o, thresh_o and idle_o are levels.
module idl_sink_mem
  import idl_pkg::*;
  import idl_sink_mem_pkg::*;
#(
  parameter int unsigned         W      = 64,  // funnel word width (FUNNEL_W), 32 or 64
  parameter logic [AXI_ID_W-1:0] AXI_ID = '0   // AWID of every burst
) (
  // clock and reset (system domain)
  input  logic       clk_i,        // system clock
  input  logic       rst_ni,       // synchronous reset, active low
  // words from the trace domain (FIFO read side), NUM_LINKS = 1
  idl_word_if.rx     in,           // data and marker; nbytes and eop unused
  // trigger
  input  logic       trig_i,       // trigger pulse
  // register frame 4
  idl_reg_if.dev     regs,         // AW = FRAME_OFS_W
  // AXI4 write master
  idl_axi_if.master  m_axi,        // reads idle
  // stop flush and capture state, to the replicator
  output logic       flush_req_o,  // pulse: flush every source with SYNC
  output logic       capture_o,    // level: capture running
  // status to frame 0
  output logic       thresh_o,     // level: fill at or above MSINK_THRESHOLD
  output logic       err_o,        // pulse: first bus error of a capture
  output logic       prot_err_o,   // pulse: a write-response protocol error was logged
  output logic       idle_o        // nothing in flight, no stop pending, no access open
);

  // configuration and commands
  logic                   cfg_en;
  logic [MODE_W-1:0]      cfg_mode;
  logic [REG_DATA_W-1:0]  cfg_post_count;
  logic [REG_DATA_W-1:0]  cfg_threshold;
  logic [OFS_W-1:0]       cfg_rptr;
  logic [AXI_ADDR_W-1:0]  cfg_base;
  logic [REG_DATA_W-1:0]  cfg_size;
  logic [AXI_CACHE_W-1:0] cfg_cache;
  logic [AXI_PROT_W-1:0]  cfg_prot;
  logic [AXI_QOS_W-1:0]   cfg_qos;
  logic                   cfg_bus_err;
  logic                   cfg_prot_err;
  logic                   cmd_start;
  logic                   cmd_stop;
  logic                   cmd_trig;
  logic                   cmd_rptr;
  logic                   regs_busy;
  // start
  logic [CODE_W-1:0]      ring_code;
  logic [CODE_W-1:0]      start_code;
  logic                   start_ok_q;   // capture starts in this cycle
  logic                   err_q;        // err_o, registered: no path from m_axi.bvalid
  logic                   prot_err_q;   // prot_err_o, registered
  logic                   busy;
  // packer
  logic                   buf_room;
  logic                   desc_room;
  logic                   beat_wr;
  logic [AXI_DATA_W-1:0]  beat_wdata;
  logic                   desc_push;
  burst_desc_t            desc_in;
  logic                   capture;
  logic                   ended;
  logic                   open;
  logic                   stop_pend;
  logic                   marker_out;
  logic                   triggered;
  logic [OFS_W-1:0]       trig_ptr;
  logic                   trig_wrapped;
  logic                   trig_on_wrap;
  // buffer
  logic                   desc_valid;
  burst_desc_t            desc_head;
  logic                   desc_pop;
  logic                   beat_valid;
  logic [AXI_DATA_W-1:0]  beat_rdata;
  logic                   beat_pop;
  logic                   buf_empty;
  // AXI master and ring
  logic [OFS_W-1:0]       mask;
  logic                   space_ok;
  logic                   issue;
  logic [OFS_W-1:0]       issue_end;
  logic                   commit;
  logic [OFS_W-1:0]       commit_end;
  logic                   commit_wraps;
  logic                   err_log;
  logic [AXI_RESP_W-1:0]  err_resp;
  logic [AXI_ADDR_W-1:0]  err_addr;
  logic                   halt;
  logic                   prot;         // the response is a protocol error
  logic                   prot_log;     // ... and is logged (MSINK_ERR[3] clear)
  logic                   prot_cause;
  logic [AXI_RESP_W-1:0]  prot_resp;
  logic [AXI_ID_W-1:0]    prot_bid;
  logic                   axi_busy;
  logic [OUTST_W-1:0]     outstanding;
  logic [NBYTES_W-1:0]    head_nbytes;
  logic [OFS_W-1:0]       wptr;
  logic                   wrapped;
  logic [REG_DATA_W-1:0]  fill;
  logic                   thresh;

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_sink_mem: W must be 32 or 64");
  end

  // ---- start check ---------------------------------------------------------------------
  // Busy: data not yet written with its response (before a bus error), bursts in flight,
  // or a flush marker still to come. The start takes effect in the cycle after the write.
  assign busy = (!halt && (open || !buf_empty)) || axi_busy || marker_out;

  always_comb begin
    start_code = ring_code;
    if (ring_code == CODE_OK) begin
      if (cfg_bus_err || cfg_prot_err) begin
        start_code = CODE_ERR;
      end else if (busy || capture) begin
        start_code = CODE_BUSY;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_ok_q <= 1'b0;
      err_q      <= 1'b0;
      prot_err_q <= 1'b0;
    end else begin
      start_ok_q <= cmd_start && (start_code == CODE_OK);
      err_q      <= err_log;
      prot_err_q <= prot_log;
    end
  end

  // The first protocol error since MSINK_ERR[3] was cleared is logged and reported.
  assign prot_log = prot && !cfg_prot_err;

  // ---- frame 4 -------------------------------------------------------------------------
  idl_sink_mem_regs u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .regs             (regs),
    .cfg_en_o         (cfg_en),
    .cfg_mode_o       (cfg_mode),
    .cfg_post_count_o (cfg_post_count),
    .cfg_threshold_o  (cfg_threshold),
    .cfg_rptr_o       (cfg_rptr),
    .cfg_base_o       (cfg_base),
    .cfg_size_o       (cfg_size),
    .cfg_cache_o      (cfg_cache),
    .cfg_prot_o       (cfg_prot),
    .cfg_qos_o        (cfg_qos),
    .cfg_bus_err_o    (cfg_bus_err),
    .cfg_prot_err_o   (cfg_prot_err),
    .cmd_start_o      (cmd_start),
    .cmd_stop_o       (cmd_stop),
    .cmd_trig_o       (cmd_trig),
    .cmd_rptr_o       (cmd_rptr),
    .start_ok_i       (start_ok_q),
    .start_code_i     (start_code),
    .err_log_i        (err_log),
    .err_resp_i       (err_resp),
    .err_addr_i       (err_addr),
    .prot_log_i       (prot_log),
    .prot_cause_i     (prot_cause),
    .prot_resp_i      (prot_resp),
    .prot_bid_i       (prot_bid),
    .st_capturing_i   (capture),
    .st_wrapped_i     (wrapped),
    .st_triggered_i   (triggered),
    .st_stopped_i     (ended && !busy),
    .st_thresh_i      (thresh),
    .st_trig_on_wrap_i(trig_on_wrap),
    .st_busy_i        (busy),
    .st_stop_pend_i   (stop_pend),
    .st_wptr_i        (wptr),
    .st_trig_ptr_i    (trig_ptr),
    .st_trig_wrapped_i(trig_wrapped),
    .st_fill_i        (fill),
    .busy_o           (regs_busy)
  );

  // ---- capture and packing -------------------------------------------------------------
  idl_sink_mem_pack #(
    .W(W)
  ) u_pack (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .in_valid_i      (in.valid[0]),
    .in_ready_o      (in.ready[0]),
    .in_data_i       (in.data[0]),
    .in_marker_i     (in.marker[0]),
    .cfg_en_i        (cfg_en),
    .cfg_mode_i      (cfg_mode),
    .cfg_post_count_i(cfg_post_count),
    .mask_i          (mask),
    .start_i         (start_ok_q),
    .stop_i          (cmd_stop),
    .trig_i          (trig_i || cmd_trig),
    .halt_i          (halt),
    .buf_room_i      (buf_room),
    .desc_room_i     (desc_room),
    .beat_wr_o       (beat_wr),
    .beat_data_o     (beat_wdata),
    .desc_push_o     (desc_push),
    .desc_o          (desc_in),
    .flush_req_o     (flush_req_o),
    .capture_o       (capture),
    .ended_o         (ended),
    .open_o          (open),
    .stop_pend_o     (stop_pend),
    .marker_out_o    (marker_out),
    .triggered_o     (triggered),
    .trig_ptr_o      (trig_ptr),
    .trig_wrapped_o  (trig_wrapped),
    .trig_on_wrap_o  (trig_on_wrap)
  );

  // ---- burst buffer --------------------------------------------------------------------
  idl_sink_mem_buf u_buf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (start_ok_q),
    .buf_room_o  (buf_room),
    .beat_wr_i   (beat_wr),
    .beat_data_i (beat_wdata),
    .desc_room_o (desc_room),
    .desc_push_i (desc_push),
    .desc_i      (desc_in),
    .desc_valid_o(desc_valid),
    .desc_o      (desc_head),
    .desc_pop_i  (desc_pop),
    .beat_valid_o(beat_valid),
    .beat_data_o (beat_rdata),
    .beat_pop_i  (beat_pop),
    .empty_o     (buf_empty)
  );

  // ---- AXI write master ----------------------------------------------------------------
  idl_sink_mem_axi #(
    .AXI_ID(AXI_ID)
  ) u_axi (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_base_i    (cfg_base),
    .cfg_cache_i   (cfg_cache),
    .cfg_prot_i    (cfg_prot),
    .cfg_qos_i     (cfg_qos),
    .start_i       (start_ok_q),
    .desc_valid_i  (desc_valid),
    .desc_i        (desc_head),
    .desc_pop_o    (desc_pop),
    .beat_valid_i  (beat_valid),
    .beat_data_i   (beat_rdata),
    .beat_pop_o    (beat_pop),
    .space_ok_i    (space_ok),
    .issue_o       (issue),
    .issue_end_o   (issue_end),
    .commit_o      (commit),
    .commit_end_o  (commit_end),
    .commit_wraps_o(commit_wraps),
    .err_log_o     (err_log),
    .err_resp_o    (err_resp),
    .err_addr_o    (err_addr),
    .halt_o        (halt),
    .prot_o        (prot),
    .prot_cause_o  (prot_cause),
    .prot_resp_o   (prot_resp),
    .prot_bid_o    (prot_bid),
    .m_axi         (m_axi),
    .busy_o        (axi_busy),
    .outstanding_o (outstanding)
  );

  // ---- ring ----------------------------------------------------------------------------
  // Bytes of the head burst: 8 per beat, 4 fewer when its last beat is a half.
  assign head_nbytes = NBYTES_W'({desc_head.nbeats, BEAT_LSB'(0)}) -
                       NBYTES_W'({desc_head.half, 2'b00});

  idl_sink_mem_ring u_ring (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_base_i     (cfg_base),
    .cfg_size_i     (cfg_size),
    .cfg_mode_i     (cfg_mode),
    .cfg_rptr_i     (cfg_rptr),
    .cfg_rptr_wr_i  (cmd_rptr),
    .cfg_threshold_i(cfg_threshold),
    .cfg_code_o     (ring_code),
    .mask_o         (mask),
    .start_i        (start_ok_q),
    .issue_i        (issue),
    .issue_end_ofs_i(issue_end),
    .commit_i       (commit),
    .commit_end_i   (commit_end),
    .commit_wraps_i (commit_wraps),
    .head_nbytes_i  (head_nbytes),
    .space_ok_o     (space_ok),
    .wptr_o         (wptr),
    .wrapped_o      (wrapped),
    .fill_o         (fill),
    .thresh_o       (thresh)
  );

  // ---- outputs -------------------------------------------------------------------------
  assign capture_o = capture;
  assign thresh_o  = thresh;
  assign err_o      = err_q;
  assign prot_err_o = prot_err_q;
  assign idle_o    = !busy && !stop_pend && !capture && !regs_busy;

  // nbytes and eop are not used: the funnel delivers full words; the outstanding count is
  // for the bound checker.
  logic unused_in;
  assign unused_in = ^{in.nbytes, in.eop, outstanding};

endmodule
