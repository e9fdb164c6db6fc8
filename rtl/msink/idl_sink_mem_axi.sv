// idl_sink_mem_axi: AXI4 write master of the memory sink (system domain).
// Function: issues the burst at the head of the descriptor queue (INCR, 8-byte beats,
//   AWLEN = beats - 1, AWADDR = base + ring offset) when the address register is free, fewer
//   than MAX_OUTSTANDING bursts are outstanding, no bus error was logged in this capture and
//   the ring has space; streams each issued burst's beats from the buffer's output queue on
//   W with WLAST and exact strobes; retires responses in order (one ID), reports OKAY bursts
//   to the ring and logs the first SLVERR or DECERR of a capture; a response with another BID
//   or with no burst outstanding retires nothing and is reported as a protocol error. After
//   either, nothing more is issued while every issued burst completes. Reads are idle.
// Latency: issue in cycle t: AWVALID and the burst on the write-data queue from t + 1, so
//   WVALID at the earliest in t + 1 (before AWREADY, as AXI4 allows). A response in cycle t
//   frees its outstanding place and updates the ring in t + 1.
// Handshakes: AW and W are held (valid and payload) until accepted; BREADY is always 1. The
//   address of a burst is issued only when all its data is buffered, so W never bubbles
//   inside a burst while WREADY is high.
module idl_sink_mem_axi
  import idl_pkg::*;
  import idl_sink_mem_pkg::*;
#(
  parameter logic [AXI_ID_W-1:0] AXI_ID = '0  // AWID of every burst
) (
  // clock and reset (system domain)
  input  logic                   clk_i,          // system clock
  input  logic                   rst_ni,         // synchronous reset, active low
  // configuration
  input  logic [AXI_ADDR_W-1:0]  cfg_base_i,     // MSINK_BASE
  input  logic [AXI_CACHE_W-1:0] cfg_cache_i,    // AWCACHE
  input  logic [AXI_PROT_W-1:0]  cfg_prot_i,     // AWPROT
  input  logic [AXI_QOS_W-1:0]   cfg_qos_i,      // AWQOS
  input  logic                   start_i,        // pulse: capture starts (clears the halt)
  // burst buffer
  input  logic                   desc_valid_i,   // a closed burst waits
  input  burst_desc_t            desc_i,         // the oldest one
  output logic                   desc_pop_o,     // it is issued
  input  logic                   beat_valid_i,   // a beat is buffered at the head
  input  logic [AXI_DATA_W-1:0]  beat_data_i,    // its data
  output logic                   beat_pop_o,     // it is sent
  // ring
  input  logic                   space_ok_i,     // the head burst fits (mode 2)
  output logic                   issue_o,        // pulse: a burst is issued
  output logic [OFS_W-1:0]       issue_end_o,    // its end offset
  output logic                   commit_o,       // pulse: a burst completed with OKAY
  output logic [OFS_W-1:0]       commit_end_o,   // its end offset
  output logic                   commit_wraps_o, // it ends at the ring's end
  // error log
  output logic                   err_log_o,      // pulse: first bus error of the capture
  output logic [AXI_RESP_W-1:0]  err_resp_o,     // its BRESP
  output logic [AXI_ADDR_W-1:0]  err_addr_o,     // its AWADDR, held until the next log
  output logic                   halt_o,         // a bus or protocol error in this capture
  // protocol error (combinational, in the cycle of the response)
  output logic                   prot_o,         // the response is a protocol error
  output logic                   prot_cause_o,   // 1: BID is not AXI_ID; 0: none outstanding
  output logic [AXI_RESP_W-1:0]  prot_resp_o,    // its BRESP
  output logic [AXI_ID_W-1:0]    prot_bid_o,     // its BID
  // AXI4 master
  idl_axi_if.master              m_axi,          // write channels; reads idle
  // status
  output logic                   busy_o,         // an address, data or response pending
  output logic [OUTST_W-1:0]     outstanding_o   // bursts outstanding
);

  localparam int unsigned QLEN_W = NBEATS_W - 1;  // AWLEN of a burst, 0..15
  // write-data queue entry: {AWLEN, half}; response queue entry: {AWADDR, end, wraps}
  localparam int unsigned WQ_W = QLEN_W + 1;
  localparam int unsigned BQ_W = AXI_ADDR_W + OFS_W + 1;
  localparam logic [OUTST_W-1:0] OUTST_MAX = OUTST_W'(MAX_OUTSTANDING);

  logic                   aw_free;      // the address register may take a burst
  logic                   b_take;       // a response retires the oldest burst
  logic                   b_err;        // it is SLVERR or DECERR
  logic                   b_id_ok;      // the response carries the sink's AWID
  logic                   b_prot;       // a response that retires nothing (protocol error)
  logic                   issue;
  logic [AXI_ADDR_W-1:0]  issue_addr;
  logic                   awvalid_q;
  logic [AXI_ADDR_W-1:0]  awaddr_q;
  logic [QLEN_W-1:0]      awlen_q;
  logic [AXI_CACHE_W-1:0] awcache_q;
  logic [AXI_PROT_W-1:0]  awprot_q;
  logic [AXI_QOS_W-1:0]   awqos_q;
  logic [OUTST_W-1:0]     outst_q;
  logic [OUTST_W-1:0]     outst_d;
  logic                   halt_q;
  logic                   halt_d;
  logic [AXI_ADDR_W-1:0]  err_addr_q;
  // write data
  logic                   wq_in_ready;
  logic                   wq_valid;
  logic [WQ_W-1:0]        wq_data;
  logic [QLEN_W-1:0]      wq_len;
  logic                   wq_half;
  logic                   wq_pop;
  logic [2:0]             wq_count;
  logic [QLEN_W-1:0]      beat_q;       // beat of the head burst sent next
  logic                   w_fire;
  logic                   w_last;
  // responses
  logic                   bq_in_ready;
  logic                   bq_valid;
  logic [BQ_W-1:0]        bq_data;
  logic [AXI_ADDR_W-1:0]  bq_addr;
  logic [OFS_W-1:0]       bq_end;
  logic                   bq_wraps;
  logic [2:0]             bq_count;

  // ---- address channel -----------------------------------------------------------------
  // Nothing is issued in the cycle of a failing or stray response either.
  assign aw_free    = !awvalid_q || m_axi.awready;
  assign b_id_ok    = (m_axi.bid == AXI_ID);
  assign b_take     = m_axi.bvalid && bq_valid && b_id_ok;
  assign b_prot     = m_axi.bvalid && !(bq_valid && b_id_ok);
  assign b_err      = m_axi.bresp[1];
  assign issue      = desc_valid_i && aw_free && (outst_q != OUTST_MAX) && !halt_q &&
                      !(b_take && b_err) && !b_prot && space_ok_i;
  assign issue_addr = cfg_base_i + AXI_ADDR_W'(desc_i.ofs);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
    end else if (issue) begin
      awvalid_q <= 1'b1;
    end else if (m_axi.awready) begin
      awvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      awaddr_q  <= issue_addr;
      awlen_q   <= QLEN_W'(desc_i.nbeats - NBEATS_W'(1));
      awcache_q <= cfg_cache_i;
      awprot_q  <= cfg_prot_i;
      awqos_q   <= cfg_qos_i;
    end
  end

  always_comb begin
    outst_d = outst_q;
    if (issue && !b_take) begin
      outst_d = outst_q + OUTST_W'(1);
    end else if (!issue && b_take) begin
      outst_d = outst_q - OUTST_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outst_q <= '0;
    end else begin
      outst_q <= outst_d;
    end
  end

  // Both queues hold at most the outstanding bursts, so they always have room at an issue.
  idl_fifo_sync #(
    .W    (WQ_W),
    .DEPTH(MAX_OUTSTANDING)
  ) u_wq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (issue),
    .in_ready_o (wq_in_ready),
    .in_data_i  ({QLEN_W'(desc_i.nbeats - NBEATS_W'(1)), desc_i.half}),
    .out_valid_o(wq_valid),
    .out_ready_i(wq_pop),
    .out_data_o (wq_data),
    .count_o    (wq_count)
  );

  idl_fifo_sync #(
    .W    (BQ_W),
    .DEPTH(MAX_OUTSTANDING)
  ) u_bq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (issue),
    .in_ready_o (bq_in_ready),
    .in_data_i  ({issue_addr, desc_i.end_ofs, desc_i.end_wraps}),
    .out_valid_o(bq_valid),
    .out_ready_i(b_take),
    .out_data_o (bq_data),
    .count_o    (bq_count)
  );

  // ---- write data ----------------------------------------------------------------------
  assign {wq_len, wq_half} = wq_data;
  assign w_last = (beat_q == wq_len);
  assign w_fire = wq_valid && beat_valid_i && m_axi.wready;
  assign wq_pop = w_fire && w_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (w_fire) begin
      beat_q <= w_last ? '0 : beat_q + QLEN_W'(1);
    end
  end

  // ---- responses and error log ---------------------------------------------------------
  assign {bq_addr, bq_end, bq_wraps} = bq_data;

  always_comb begin
    halt_d = halt_q;
    if (start_i) begin
      halt_d = 1'b0;
    end else if ((b_take && b_err) || b_prot) begin
      halt_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      halt_q     <= 1'b0;
      err_addr_q <= '0;
    end else begin
      halt_q <= halt_d;
      if (err_log_o) begin
        err_addr_q <= bq_addr;
      end
    end
  end

  assign err_log_o      = b_take && b_err && !halt_q;
  assign err_resp_o     = m_axi.bresp;
  assign err_addr_o     = err_addr_q;
  assign commit_o       = b_take && !b_err && !halt_q;
  assign commit_end_o   = bq_end;
  assign commit_wraps_o = bq_wraps;
  assign halt_o         = halt_q;
  assign prot_o         = b_prot;
  assign prot_cause_o   = !b_id_ok;
  assign prot_resp_o    = m_axi.bresp;
  assign prot_bid_o     = m_axi.bid;

  // ---- outputs -------------------------------------------------------------------------
  assign desc_pop_o    = issue;
  assign beat_pop_o    = w_fire;
  assign issue_o       = issue;
  assign issue_end_o   = desc_i.end_ofs;
  assign busy_o        = awvalid_q || (outst_q != '0) || wq_valid;
  assign outstanding_o = outst_q;

  assign m_axi.awvalid = awvalid_q;
  assign m_axi.awid    = AXI_ID;
  assign m_axi.awaddr  = awaddr_q;
  assign m_axi.awlen   = AXI_LEN_W'(awlen_q);
  assign m_axi.awsize  = AXI_SIZE_BEAT;
  assign m_axi.awburst = AXI_BURST_INCR;
  assign m_axi.awlock  = 1'b0;
  assign m_axi.awcache = awcache_q;
  assign m_axi.awprot  = awprot_q;
  assign m_axi.awqos   = awqos_q;
  assign m_axi.wvalid  = wq_valid && beat_valid_i;
  assign m_axi.wdata   = beat_data_i;
  assign m_axi.wstrb   = (w_last && wq_half) ? STRB_HALF : STRB_FULL;
  assign m_axi.wlast   = w_last;
  assign m_axi.bready  = 1'b1;
  assign m_axi.arvalid = 1'b0;
  assign m_axi.arid    = '0;
  assign m_axi.araddr  = '0;
  assign m_axi.arlen   = '0;
  assign m_axi.arsize  = '0;
  assign m_axi.arburst = '0;
  assign m_axi.arlock  = 1'b0;
  assign m_axi.arcache = '0;
  assign m_axi.arprot  = '0;
  assign m_axi.arqos   = '0;
  assign m_axi.rready  = 1'b1;

  // The read channels are not observed; the queues never refuse an issue (at most
  // MAX_OUTSTANDING entries, checked by the binder).
  logic unused_axi;
  assign unused_axi = ^{m_axi.arready, m_axi.rvalid, m_axi.rid,
                        m_axi.rdata, m_axi.rresp, m_axi.rlast, wq_in_ready, bq_in_ready,
                        wq_count, bq_count};

endmodule
