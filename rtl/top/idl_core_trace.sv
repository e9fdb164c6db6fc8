// idl_core_trace: the trace path of one core, from its retirement ingress to the funnel.
// Function: core domain: idl_ts_sync receives the Gray timestamp, idl_ite encodes the
//   retirement slots into messages, idl_pktz turns them into words, and idl_fifo_async carries
//   the words {data, nbytes, eop, marker} into the trace domain. The funnel's flush request
//   (trace pulse) crosses through idl_sync_pulse and its SYNC flag (trace level) through
//   idl_sync_2ff.
// Latency: ITE pipeline and packetizer as in their units; FIFO 3 to 4 trace cycles from a
//   word written to fifo_valid_o. Flush request: 3 to 4 core cycles through the pulse
//   synchronizer plus FLUSH_DELAY core cycles.
// Ordering hazard: the SYNC flag and the request pulse cross through separate synchronizers.
//   The flush interface needs the flag stable two core cycles before the request. The funnel
//   raises the flag two trace cycles before the pulse, but in core cycles that lead depends
//   on the clock ratio; the flag takes 2 to 3 core cycles and the pulse 3 to 4, so the pulse
//   is delayed FLUSH_DELAY more core cycles, which keeps two cycles of margin at any ratio.
//   flush.done is not used: completion returns to the funnel as the flush marker.
// Handshakes: fifo_valid_o / fifo_ready_i is the FIFO read side (valid/ready, trace clock).
//   fifo_free for the packetizer is the FIFO's registered write-side count, which includes
//   every word written before the current cycle.
module idl_core_trace
  import idl_pkg::*;
#(
  parameter int unsigned  RETIRE_WIDTH = 2,                  // retirement slots per cycle
  parameter int unsigned  DICT_ENTRIES = 16,                 // address dictionary entries
  parameter int unsigned  W            = 64,                 // funnel word width (FUNNEL_W)
  localparam int unsigned NB_W         = $clog2(W / 8) + 1,  // byte count width of a word
  localparam int unsigned ITYPE_W      = $bits(itype_e)      // instruction type width
) (
  // core domain
  input  logic                                  clk_i,          // core clock
  input  logic                                  rst_ni,         // core synchronous reset
  input  logic                                  scan_en_i,      // DFT: clock gates open
  // retirement ingress (core domain)
  input  logic [RETIRE_WIDTH-1:0]               rt_valid_i,     // slot valid
  input  logic [RETIRE_WIDTH-1:0][PC_W-1:0]     rt_pc_i,        // pc or epc
  input  logic [RETIRE_WIDTH-1:0][ITYPE_W-1:0]  rt_itype_i,     // instruction type
  input  logic [RETIRE_WIDTH-1:0][PRIV_W-1:0]   rt_priv_i,      // privilege level
  input  logic [RETIRE_WIDTH-1:0][CAUSE_W-1:0]  rt_cause_i,     // trap cause
  // register frame of the encoder (core domain, from its register bridge)
  idl_reg_if.dev                                regs,           // AW = FRAME_OFS_W
  // status (core domain)
  output logic                                  idle_o,         // encoder and packetizer idle
  // trace domain
  input  logic                                  trace_clk_i,    // trace clock
  input  logic                                  trace_rst_ni,   // trace synchronous reset
  input  logic [TS_W-1:0]                       ts_gray_i,      // Gray timestamp register
  input  logic                                  flush_req_i,    // pulse: flush this source
  input  logic                                  flush_sync_i,   // level: flush with SYNC
  output logic                                  fifo_valid_o,   // word for the funnel
  input  logic                                  fifo_ready_i,   // funnel takes it
  output logic [W-1:0]                          fifo_data_o,    // word bytes
  output logic [NB_W-1:0]                       fifo_nbytes_o,  // valid bytes
  output logic                                  fifo_eop_o,     // last word of a packet
  output logic                                  fifo_marker_o   // flush marker
);

  // 40-byte packets plus a flush marker need 6 words of 64 bits or 11 of 32 bits; the
  // FIFO holds at least two such packets.
  localparam int unsigned FIFO_DEPTH = (W == 64) ? 16 : 32;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH) + 1;
  localparam int unsigned FIFO_W = W + NB_W + 2;  // {data, nbytes, eop, marker}
  localparam int unsigned FLUSH_DELAY = 2;  // extra core cycles on the request
  localparam int unsigned FREE_W = PKTZ_FREE_W;  // free-word count of the packetizer

  idl_retire_if #(.RETIRE_WIDTH(RETIRE_WIDTH)) retire ();
  idl_msg_if msg ();
  idl_flush_if flush ();
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) pkt_out ();

  logic [TS_W-1:0]        ts;             // timestamp in the core domain
  logic                   ite_idle;
  logic                   pktz_idle;
  logic [FIFO_CNT_W-1:0]  fifo_wr_count;
  logic [FIFO_CNT_W-1:0]  fifo_rd_count;
  logic [FIFO_W-1:0]      fifo_wr_data;
  logic [FIFO_W-1:0]      fifo_rd_data;
  logic [FREE_W-1:0]      fifo_free;
  logic                   flush_pulse;    // request pulse after the pulse synchronizer
  logic [FLUSH_DELAY-1:0] flush_dly_q;    // request delay line (control, reset)
  logic                   flush_busy;     // pulse synchronizer still busy (trace domain)

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_core_trace: W must be 32 or 64");
  end
  if (FIFO_CNT_W > FREE_W) begin : g_param_check_free
    $error("idl_core_trace: the FIFO count does not fit the packetizer's free-word input");
  end

  // ---- retirement ingress --------------------------------------------------------------
  always_comb begin
    for (int unsigned s = 0; s < RETIRE_WIDTH; s++) begin
      retire.valid[s] = rt_valid_i[s];
      retire.pc[s]    = rt_pc_i[s];
      retire.itype[s] = itype_e'(rt_itype_i[s]);
      retire.priv[s]  = priv_e'(rt_priv_i[s]);
      retire.cause[s] = rt_cause_i[s];
    end
  end

  // ---- timestamp -----------------------------------------------------------------------
  idl_ts_sync u_ts_sync (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .ts_gray_i(ts_gray_i),
    .ts_o     (ts)
  );

  // ---- encoder and packetizer ----------------------------------------------------------
  idl_ite #(
    .RETIRE_WIDTH(RETIRE_WIDTH),
    .DICT_ENTRIES(DICT_ENTRIES)
  ) u_ite (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .scan_en_i(scan_en_i),
    .retire   (retire),
    .ts_i     (ts),
    .msg      (msg),
    .flush    (flush),
    .regs     (regs),
    .idle_o   (ite_idle)
  );

  idl_pktz #(
    .W(W)
  ) u_pktz (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .msg        (msg),
    .out        (pkt_out),
    .fifo_free_i(fifo_free),
    .idle_o     (pktz_idle)
  );

  assign idle_o = ite_idle && pktz_idle;

  // ---- dual-clock FIFO into the trace domain -------------------------------------------
  assign fifo_wr_data = {pkt_out.data[0], pkt_out.nbytes[0], pkt_out.eop[0], pkt_out.marker[0]};
  assign fifo_free    = FREE_W'(FIFO_DEPTH) - FREE_W'(fifo_wr_count);

  idl_fifo_async #(
    .W    (FIFO_W),
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .wr_clk_i  (clk_i),
    .wr_rst_ni (rst_ni),
    .wr_valid_i(pkt_out.valid[0]),
    .wr_ready_o(pkt_out.ready[0]),
    .wr_data_i (fifo_wr_data),
    .wr_count_o(fifo_wr_count),
    .rd_clk_i  (trace_clk_i),
    .rd_rst_ni (trace_rst_ni),
    .rd_valid_o(fifo_valid_o),
    .rd_ready_i(fifo_ready_i),
    .rd_data_o (fifo_rd_data),
    .rd_count_o(fifo_rd_count)
  );

  assign {fifo_data_o, fifo_nbytes_o, fifo_eop_o, fifo_marker_o} = fifo_rd_data;

  // ---- flush request from the funnel ---------------------------------------------------
  idl_sync_pulse u_flush_pulse (
    .src_clk_i  (trace_clk_i),
    .src_rst_ni (trace_rst_ni),
    .src_pulse_i(flush_req_i),
    .src_busy_o (flush_busy),
    .dst_clk_i  (clk_i),
    .dst_rst_ni (rst_ni),
    .dst_pulse_o(flush_pulse)
  );

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b0)
  ) u_flush_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (flush_sync_i),
    .q_o   (flush.sync)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_dly_q <= '0;
    end else begin
      flush_dly_q <= {flush_dly_q[FLUSH_DELAY-2:0], flush_pulse};
    end
  end

  assign flush.req = flush_dly_q[FLUSH_DELAY-1];

  // The funnel issues a source's next flush only after the previous marker has returned,
  // long after the synchronizer is free, so busy is not needed; the read-side count is not
  // used either (the funnel uses fifo_valid_o).
  logic unused_fifo_status;
  assign unused_fifo_status = ^{flush_busy, fifo_rd_count, flush.done};

endmodule
