// idl_sink_mem_axi_fv: formal harness and properties of the memory sink's AXI write master
//   idl_sink_mem_axi (SymbiYosys, sink_mem_axi.sby): its outstanding-burst credit counter,
//   address channel and error halt.
// Environment: every input is free in every cycle (descriptor, beats, space check, start,
//   configuration and the slave's AWREADY, WREADY, BVALID, BRESP, BID and read channels),
//   except that the slave keeps AXI4's write response dependency for responses with the
//   sink's ID: while a burst is outstanding, such a BVALID only in a cycle after that burst's
//   AW and WLAST handshakes. Other responses are free. rst_ni is low in the first cycle and
//   free afterwards (reset under traffic).
// Properties (doc/sink_mem.rst, Buffer and AXI master; Errors): at most MAX_OUTSTANDING
//   bursts outstanding, and the count equals bursts issued minus responses taken (the sink's
//   BID with a burst outstanding); every other response is flagged a protocol error; a burst
//   is issued only with fewer than MAX_OUTSTANDING outstanding and then finds room in the
//   write-data and response queues; nothing is issued after a bus or protocol error of the
//   capture, nor in the cycle of a failing or stray response, and the halt holds until the
//   next start; AWVALID is held until AWREADY; busy_o is high while a burst is outstanding.
// Form: clocked assert property of one expression (sampled values, as in SVA), $past kept in
//   explicit registers. The harness relies on initial values of its own registers only.
module idl_sink_mem_axi_fv
  import idl_pkg::*;
  import idl_sink_mem_pkg::*;
(
  // clock and reset
  input logic                   clk_i,          // system clock
  input logic                   rst_ni,         // synchronous reset, active low
  // master inputs (free)
  input logic [AXI_ADDR_W-1:0]  cfg_base_i,     // MSINK_BASE
  input logic [AXI_CACHE_W-1:0] cfg_cache_i,    // AWCACHE
  input logic [AXI_PROT_W-1:0]  cfg_prot_i,     // AWPROT
  input logic [AXI_QOS_W-1:0]   cfg_qos_i,      // AWQOS
  input logic                   start_i,        // capture starts
  input logic                   desc_valid_i,   // a closed burst waits
  input burst_desc_t            desc_i,         // the oldest one
  input logic                   beat_valid_i,   // a beat is buffered
  input logic [AXI_DATA_W-1:0]  beat_data_i,    // its data
  input logic                   space_ok_i,     // the head burst fits
  // AXI slave (free)
  input logic                   awready_i,
  input logic                   wready_i,
  input logic                   bvalid_i,
  input logic [AXI_ID_W-1:0]    bid_i,
  input logic [AXI_RESP_W-1:0]  bresp_i,
  input logic                   arready_i,
  input logic                   rvalid_i,
  input logic [AXI_ID_W-1:0]    rid_i,
  input logic [AXI_DATA_W-1:0]  rdata_i,
  input logic [AXI_RESP_W-1:0]  rresp_i,
  input logic                   rlast_i
);

  localparam int unsigned RW = OUTST_W + 1;  // reference width: room to see a fifth burst
  localparam int unsigned AW_PAYLOAD_W = AXI_ID_W + AXI_ADDR_W + AXI_LEN_W + AXI_SIZE_W +
    AXI_BURST_W + 1 + AXI_CACHE_W + AXI_PROT_W + AXI_QOS_W;

  idl_axi_if m_axi ();

  logic                  desc_pop_o;
  logic                  beat_pop_o;
  logic                  issue_o;
  logic [OFS_W-1:0]      issue_end_o;
  logic                  commit_o;
  logic [OFS_W-1:0]      commit_end_o;
  logic                  commit_wraps_o;
  logic                  err_log_o;
  logic [AXI_RESP_W-1:0] err_resp_o;
  logic [AXI_ADDR_W-1:0] err_addr_o;
  logic                  halt_o;
  logic                  prot_o;
  logic                  prot_cause_o;
  logic [AXI_RESP_W-1:0] prot_resp_o;
  logic [AXI_ID_W-1:0]   prot_bid_o;
  logic                  busy_o;
  logic [OUTST_W-1:0]    outstanding_o;

  assign m_axi.awready = awready_i;
  assign m_axi.wready  = wready_i;
  assign m_axi.bvalid  = bvalid_i;
  assign m_axi.bid     = bid_i;
  assign m_axi.bresp   = bresp_i;
  assign m_axi.arready = arready_i;
  assign m_axi.rvalid  = rvalid_i;
  assign m_axi.rid     = rid_i;
  assign m_axi.rdata   = rdata_i;
  assign m_axi.rresp   = rresp_i;
  assign m_axi.rlast   = rlast_i;

  idl_sink_mem_axi u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_base_i    (cfg_base_i),
    .cfg_cache_i   (cfg_cache_i),
    .cfg_prot_i    (cfg_prot_i),
    .cfg_qos_i     (cfg_qos_i),
    .start_i       (start_i),
    .desc_valid_i  (desc_valid_i),
    .desc_i        (desc_i),
    .desc_pop_o    (desc_pop_o),
    .beat_valid_i  (beat_valid_i),
    .beat_data_i   (beat_data_i),
    .beat_pop_o    (beat_pop_o),
    .space_ok_i    (space_ok_i),
    .issue_o       (issue_o),
    .issue_end_o   (issue_end_o),
    .commit_o      (commit_o),
    .commit_end_o  (commit_end_o),
    .commit_wraps_o(commit_wraps_o),
    .err_log_o     (err_log_o),
    .err_resp_o    (err_resp_o),
    .err_addr_o    (err_addr_o),
    .halt_o        (halt_o),
    .prot_o        (prot_o),
    .prot_cause_o  (prot_cause_o),
    .prot_resp_o   (prot_resp_o),
    .prot_bid_o    (prot_bid_o),
    .m_axi         (m_axi),
    .busy_o        (busy_o),
    .outstanding_o (outstanding_o)
  );

  logic [AW_PAYLOAD_W-1:0] aw_payload;
  logic                    b_take;    // a response taken: one is outstanding, the sink's ID
  logic                    b_fail;    // it is SLVERR or DECERR
  logic                    b_stray;   // any other response: a protocol error
  logic                    b_own_id;  // BID is the sink's AWID (0: the default AXI_ID)
  logic                    queues_ok; // both queues of the master have room

  assign aw_payload = {m_axi.awid, m_axi.awaddr, m_axi.awlen, m_axi.awsize, m_axi.awburst,
                       m_axi.awlock, m_axi.awcache, m_axi.awprot, m_axi.awqos};
  assign queues_ok  = u_dut.wq_in_ready && u_dut.bq_in_ready;

  // ---- reset in the first cycle --------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // ---- reference counter and previous cycle --------------------------------------------
  logic [RW-1:0]           issued_q;   // bursts issued minus responses taken
  logic                    run_q = 1'b0;
  logic                    aw_stall_q;  // AWVALID without AWREADY in the previous cycle
  logic [AW_PAYLOAD_W-1:0] aw_payload_q;
  logic                    halt_hold_q; // halted or failing response, and no start
  logic [RW-1:0]           aw_done_q;   // AW handshakes minus responses taken
  logic [RW-1:0]           w_done_q;    // WLAST handshakes minus responses taken
  logic                    aw_fire;
  logic                    wlast_fire;

  assign b_own_id = (m_axi.bid == '0);
  assign b_take   = m_axi.bvalid && m_axi.bready && issued_q != '0 && b_own_id;
  assign b_fail   = b_take && m_axi.bresp[1];
  assign b_stray  = m_axi.bvalid && !(issued_q != '0 && b_own_id);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= issued_q + RW'(issue_o) - RW'(b_take);
    end
  end

  assign aw_fire    = m_axi.awvalid && m_axi.awready;
  assign wlast_fire = m_axi.wvalid && m_axi.wready && m_axi.wlast;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_done_q <= '0;
      w_done_q  <= '0;
    end else begin
      aw_done_q <= aw_done_q + RW'(aw_fire) - RW'(b_take);
      w_done_q  <= w_done_q + RW'(wlast_fire) - RW'(b_take);
    end
  end

  // AXI4 write response dependency (in the slave): a response follows its burst's address
  // and last data handshakes, in a later cycle.
  always_comb begin
    if (rst_ni && issued_q != '0 && m_axi.bvalid && b_own_id) begin
      assume (aw_done_q != '0 && w_done_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    run_q        <= rst_ni;
    aw_stall_q   <= rst_ni && m_axi.awvalid && !m_axi.awready;
    aw_payload_q <= aw_payload;
    halt_hold_q  <= rst_ni && (halt_o || b_fail || b_stray) && !start_i;
  end

  // ---- write data: reference queue of the bursts issued ---------------------------------
  // Entry {AWLEN, half}, pushed at issue, popped at the WLAST handshake; the beat count of
  // the oldest burst. The buffer's output queue holds its head beat until it is popped.
  localparam int unsigned QLEN_W = NBEATS_W - 1;
  localparam int unsigned WQ_REF = 8;  // more than the bursts that can be open

  logic [WQ_REF-1:0][QLEN_W:0] wref_q;
  logic [2:0]                  wref_wr_q;
  logic [2:0]                  wref_rd_q;
  logic [3:0]                  wref_cnt_q;  // bursts issued whose WLAST has not been sent
  logic [QLEN_W-1:0]           wbeat_q;     // beats of the oldest one sent
  logic [QLEN_W-1:0]           head_len;
  logic                        head_half;
  logic                        w_fire;
  logic                        beat_wait_q;  // head beat offered and not popped last cycle
  logic [AXI_DATA_W-1:0]       beat_data_q;
  logic                        w_stall_q;    // WVALID without WREADY in the previous cycle
  logic [AXI_DATA_W+AXI_STRB_W:0] w_payload_q;

  assign w_fire                = m_axi.wvalid && m_axi.wready;
  assign {head_len, head_half} = wref_q[wref_rd_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wref_wr_q  <= '0;
      wref_rd_q  <= '0;
      wref_cnt_q <= '0;
      wbeat_q    <= '0;
    end else begin
      if (issue_o) begin
        wref_q[wref_wr_q] <= {QLEN_W'(desc_i.nbeats - NBEATS_W'(1)), desc_i.half};
        wref_wr_q         <= wref_wr_q + 1'b1;
      end
      if (w_fire && m_axi.wlast) begin
        wref_rd_q <= wref_rd_q + 1'b1;
        wbeat_q   <= '0;
      end else if (w_fire) begin
        wbeat_q <= wbeat_q + 1'b1;
      end
      wref_cnt_q <= wref_cnt_q + 4'(issue_o) - 4'(w_fire && m_axi.wlast);
    end
  end

  always_ff @(posedge clk_i) begin
    beat_wait_q <= rst_ni && beat_valid_i && !beat_pop_o;
    beat_data_q <= beat_data_i;
    w_stall_q   <= rst_ni && m_axi.wvalid && !m_axi.wready;
    w_payload_q <= {m_axi.wdata, m_axi.wstrb, m_axi.wlast};
  end

  // The descriptor queue holds bursts of 1 to 16 beats; the output queue keeps its head.
  always_comb begin
    if (desc_valid_i) assume (desc_i.nbeats != '0 && 32'(desc_i.nbeats) <= BURST_BEATS);
    if (run_q && rst_ni && beat_wait_q) assume (beat_valid_i && beat_data_i == beat_data_q);
  end

  // ---- properties ----------------------------------------------------------------------
  // verilog_format: off
  a_outst_limit: assert property (@(posedge clk_i) !rst_ni ||
    outstanding_o <= OUTST_W'(MAX_OUTSTANDING));
  a_outst_count: assert property (@(posedge clk_i) !rst_ni || RW'(outstanding_o) == issued_q);
  a_issue_credit: assert property (@(posedge clk_i) !rst_ni || !issue_o ||
    outstanding_o < OUTST_W'(MAX_OUTSTANDING));
  a_issue_room: assert property (@(posedge clk_i) !rst_ni || !issue_o || queues_ok);
  a_no_issue_err: assert property (@(posedge clk_i) !rst_ni || !issue_o ||
    (!halt_o && !b_fail && !b_stray));
  a_prot: assert property (@(posedge clk_i) !rst_ni || (prot_o == b_stray &&
    (!prot_o || (prot_cause_o == !b_own_id && prot_bid_o == m_axi.bid))));
  a_halt_held: assert property (@(posedge clk_i) !rst_ni || !halt_hold_q || halt_o);
  a_aw_held: assert property (@(posedge clk_i) !rst_ni || !aw_stall_q ||
    (m_axi.awvalid && aw_payload == aw_payload_q));
  a_busy: assert property (@(posedge clk_i) !rst_ni || outstanding_o == '0 || busy_o);
  a_w_issued: assert property (@(posedge clk_i) !rst_ni || !m_axi.wvalid || wref_cnt_q != '0);
  a_w_last: assert property (@(posedge clk_i) !rst_ni || !m_axi.wvalid ||
    m_axi.wlast == (wbeat_q == head_len));
  a_w_strb: assert property (@(posedge clk_i) !rst_ni || !m_axi.wvalid ||
    m_axi.wstrb == ((m_axi.wlast && head_half) ? STRB_HALF : STRB_FULL));
  a_w_beat: assert property (@(posedge clk_i) !rst_ni ||
    (beat_pop_o == w_fire && (!m_axi.wvalid || (beat_valid_i && m_axi.wdata == beat_data_i))));
  a_w_held: assert property (@(posedge clk_i) !rst_ni || !w_stall_q ||
    (m_axi.wvalid && {m_axi.wdata, m_axi.wstrb, m_axi.wlast} == w_payload_q));

  // ---- covers --------------------------------------------------------------------------
  c_fourth: cover property (@(posedge clk_i) rst_ni &&
    outstanding_o == OUTST_W'(MAX_OUTSTANDING - 1) && issue_o && !b_take);
  c_four_retire: cover property (@(posedge clk_i) rst_ni &&
    outstanding_o == OUTST_W'(MAX_OUTSTANDING) && b_take && !m_axi.bresp[1]);
  c_blocked: cover property (@(posedge clk_i) rst_ni &&
    outstanding_o == OUTST_W'(MAX_OUTSTANDING) && desc_valid_i && !b_take);
  c_err_with_out: cover property (@(posedge clk_i) rst_ni && b_fail && !halt_o &&
    outstanding_o == OUTST_W'(3));
  c_restart: cover property (@(posedge clk_i) rst_ni && halt_o && start_i && issued_q != '0);
  c_w_before_aw: cover property (@(posedge clk_i) rst_ni && w_fire && m_axi.awvalid &&
    !m_axi.awready);
  c_half_last: cover property (@(posedge clk_i) rst_ni && w_fire && m_axi.wlast &&
    m_axi.wstrb == STRB_HALF && wbeat_q != '0);
  c_stray_b: cover property (@(posedge clk_i) rst_ni && m_axi.bvalid && issued_q == '0);
  c_wrong_id: cover property (@(posedge clk_i) rst_ni && m_axi.bvalid && !b_own_id &&
    issued_q != '0);
  // verilog_format: on

endmodule
