// idl_axi_tracker: outstanding tracker of one AXI4 tap (system domain, doc/axi_tracker.rst).
// Function: matches the handshakes of the tap capture register's copy into transactions:
//   MAX_OUTSTANDING reads and MAX_OUTSTANDING writes, by ID (parallel compare, age order),
//   out of order across IDs and in order within one; write data before its address; byte
//   counts of narrow, unaligned, INCR, WRAP and FIXED bursts; latency; untracked starts when
//   a table is full; orphan responses, early write responses and, with the classification
//   enabled, pre-enable responses. Emits the events and levels of idl_axi_evt_if, and for the
//   bus encoder's address filter the entry of each tracked start, the owner entry of every
//   R beat and B with VALID high, and the write-data order's counts.
// Latency: every event and level is TRK_LAT = 3 cycles after its handshake at cap; err_o
//   pulses with each orphan event and each early write response.
// Handshakes: none; evt has no ready. en_i low clears the tables; it must be the capture
//   register's en_o, so that the tables clear exactly while cap shows no handshake.
module idl_axi_tracker
  import idl_pkg::*;
  import idl_axi_tracker_pkg::*;
#(
  parameter int unsigned MAX_OUTSTANDING = 16,  // reads and writes outstanding, 1..16
  parameter int unsigned W_EARLY         = 4    // data bursts held ahead of their AW, 1..16
) (
  // clock and reset
  input  logic clk_i,   // system clock
  input  logic rst_ni,  // synchronous reset
  // control
  input  logic en_i,    // tracking enabled (capture register's en_o)
  input  logic preen_en_i,  // classify pre-enable responses (BTE_SETTLE.PREEN)
  input  logic [SETTLE_W-1:0] settle_i,  // settle window in cycles (BTE_SETTLE.CYCLES)
  // capture register's copy of the tap
  idl_axi_if.tap cap,   // registered AXI4 channels
  // transaction events
  idl_axi_evt_if.tracker evt,  // to the bus encoder and the performance monitor
  // status
  output logic err_o    // pulse: an orphan or an early write response (protocol error)
);

  if ((MAX_OUTSTANDING < 1) || (MAX_OUTSTANDING > 16)) begin : g_param_check_n
    $error("idl_axi_tracker: MAX_OUTSTANDING must be 1 to 16");
  end
  if ((W_EARLY < 1) || (W_EARLY > 16)) begin : g_param_check_early
    $error("idl_axi_tracker: W_EARLY must be 1 to 16");
  end
  if ((1 << TXN_OCC_W) <= MAX_OUTSTANDING) begin : g_param_check_occ
    $error("idl_axi_tracker: TXN_OCC_W too narrow for MAX_OUTSTANDING");
  end
  if ((1 << SEQ_W) <= MAX_OUTSTANDING) begin : g_param_check_seq
    $error("idl_axi_tracker: SEQ_W too narrow for MAX_OUTSTANDING");
  end
  // The filter outputs' widths are those of idl_axi_evt_if (a mismatch is a lint width error).
  if ((TRK_ENT_MAX < MAX_OUTSTANDING) || (AWWAIT_W > TRK_CNT_W)) begin : g_param_check_evt
    $error("idl_axi_tracker: idl_axi_tracker_pkg filter widths too narrow");
  end

  // ---------------------------------------------------------------------------------------
  // Handshakes at the capture output (ignored while tracking is disabled)
  // ---------------------------------------------------------------------------------------
  logic     clr;    // tracking disabled
  logic     ar_hs;
  logic     r_hs;
  logic     aw_hs;
  logic     w_hs;
  logic     b_hs;
  logic     r_vld;  // RVALID: the beat's owner is looked up in wait cycles too
  logic     b_vld;
  axi_txn_t ar_txn;
  axi_txn_t aw_txn;

  assign clr   = !en_i;
  assign ar_hs = en_i && cap.arvalid && cap.arready;
  assign r_hs  = en_i && cap.rvalid && cap.rready;
  assign aw_hs = en_i && cap.awvalid && cap.awready;
  assign w_hs  = en_i && cap.wvalid && cap.wready;
  assign b_hs  = en_i && cap.bvalid && cap.bready;
  assign r_vld = en_i && cap.rvalid;
  assign b_vld = en_i && cap.bvalid;

  assign ar_txn = '{
    id: cap.arid,
    addr: cap.araddr,
    len: cap.arlen,
    size: cap.arsize,
    burst: cap.arburst,
    lock: cap.arlock,
    cache: cap.arcache,
    prot: cap.arprot,
    qos: cap.arqos
  };
  assign aw_txn = '{
    id: cap.awid,
    addr: cap.awaddr,
    len: cap.awlen,
    size: cap.awsize,
    burst: cap.awburst,
    lock: cap.awlock,
    cache: cap.awcache,
    prot: cap.awprot,
    qos: cap.awqos
  };

  // ---------------------------------------------------------------------------------------
  // Time base of the update stage: free-running cycle counter
  // ---------------------------------------------------------------------------------------
  logic [TXN_LAT_W-1:0] time_q;
  logic                 time_max;

  assign time_max = (time_q == '1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Settle window: cycles with tracking enabled since the enable, saturating
  // ---------------------------------------------------------------------------------------
  logic [SETTLE_W-1:0] settle_q;
  logic                in_win;     // this cycle at the capture output is inside the window
  logic                rd_pre_id;  // stage 1: the R beat's ID has had no AR since the enable
  logic                rd_pre_win;
  logic                wr_pre_id;  // stage 1: the B's ID has had no AW since the enable
  logic                wr_pre_win;

  assign in_win = (settle_q < settle_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr) begin
      settle_q <= '0;
    end else if (settle_q != '1) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  idl_axi_tracker_pre u_rd_pre (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clr_i     (clr),
    .preen_en_i(preen_en_i),
    .in_win_i  (in_win),
    .addr_hs_i (ar_hs),
    .addr_id_i (cap.arid),
    .rsp_id_i  (cap.rid),
    .pre_id_o  (rd_pre_id),
    .pre_win_o (rd_pre_win)
  );

  idl_axi_tracker_pre u_wr_pre (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clr_i     (clr),
    .preen_en_i(preen_en_i),
    .in_win_i  (in_win),
    .addr_hs_i (aw_hs),
    .addr_id_i (cap.awid),
    .rsp_id_i  (cap.bid),
    .pre_id_o  (wr_pre_id),
    .pre_win_o (wr_pre_win)
  );

  // ---------------------------------------------------------------------------------------
  // Read and write tables
  // ---------------------------------------------------------------------------------------
  idl_axi_tracker_rd #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_rd (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clr_i          (clr),
    .ar_hs_i        (ar_hs),
    .ar_txn_i       (ar_txn),
    .r_hs_i         (r_hs),
    .r_valid_i      (r_vld),
    .r_id_i         (cap.rid),
    .r_resp_i       (cap.rresp),
    .r_last_i       (cap.rlast),
    .pre_id_i       (rd_pre_id),
    .pre_win_i      (rd_pre_win),
    .time_i         (time_q),
    .time_max_i     (time_max),
    .start_valid_o  (evt.rd_start_valid),
    .start_txn_o    (evt.rd_start_txn),
    .start_tracked_o(evt.rd_start_tracked),
    .done_valid_o   (evt.rd_done_valid),
    .done_txn_o     (evt.rd_done_txn),
    .done_bytes_o   (evt.rd_done_bytes),
    .done_resp_o    (evt.rd_done_resp),
    .done_lat_o     (evt.rd_done_lat),
    .orphan_o       (evt.rd_orphan),
    .preen_o        (evt.rd_preen),
    .occ_o          (evt.rd_occ),
    .burst_open_o   (evt.rd_burst_open),
    .start_idx_o    (evt.rd_start_idx),
    .own_o          (evt.rd_own)
  );

  idl_axi_tracker_wr #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .W_EARLY        (W_EARLY)
  ) u_wr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clr_i          (clr),
    .aw_hs_i        (aw_hs),
    .aw_txn_i       (aw_txn),
    .w_hs_i         (w_hs),
    .w_strb_i       (cap.wstrb),
    .w_last_i       (cap.wlast),
    .b_hs_i         (b_hs),
    .b_valid_i      (b_vld),
    .b_id_i         (cap.bid),
    .b_resp_i       (cap.bresp),
    .pre_id_i       (wr_pre_id),
    .pre_win_i      (wr_pre_win),
    .time_i         (time_q),
    .time_max_i     (time_max),
    .start_valid_o  (evt.wr_start_valid),
    .start_txn_o    (evt.wr_start_txn),
    .start_tracked_o(evt.wr_start_tracked),
    .done_valid_o   (evt.wr_done_valid),
    .done_txn_o     (evt.wr_done_txn),
    .done_bytes_o   (evt.wr_done_bytes),
    .done_resp_o    (evt.wr_done_resp),
    .done_lat_o     (evt.wr_done_lat),
    .done_early_o   (evt.wr_done_early),
    .orphan_o       (evt.wr_orphan),
    .preen_o        (evt.wr_preen),
    .occ_o          (evt.wr_occ),
    .burst_open_o   (evt.wr_burst_open),
    .start_idx_o    (evt.wr_start_idx),
    .own_o          (evt.wr_own),
    .aw_wait_o      (evt.wr_aw_wait),
    .w_ahead_o      (evt.wr_w_ahead),
    .w_prog_o       (evt.wr_w_prog)
  );

  assign err_o = evt.rd_orphan || evt.wr_orphan || (evt.wr_done_valid && evt.wr_done_early);

endmodule
