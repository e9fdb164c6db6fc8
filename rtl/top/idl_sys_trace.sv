// idl_sys_trace: the trace path of the system message source, from its events to the funnel.
// Function: system domain: idl_sys_src turns trigger, run-control, stimulus and SYNC events
//   into messages, idl_pktz turns them into words, and idl_fifo_async carries the words
//   {data, nbytes, eop, marker} into the trace domain. The funnel's flush request (trace
//   pulse) crosses through idl_sync_pulse and its SYNC flag (trace level) through
//   idl_sync_2ff, exactly as in idl_core_trace.
// Latency: source and packetizer as in their units; FIFO 3 to 4 trace cycles from a word
//   written to fifo_valid_o. Flush request: 3 to 4 system cycles through the pulse
//   synchronizer plus FLUSH_DELAY system cycles.
// Ordering hazard: the SYNC flag and the request pulse cross through separate synchronizers;
//   the pulse is delayed FLUSH_DELAY more cycles so that the flag is stable two cycles before
//   it at any clock ratio (as in idl_core_trace). flush.done is not used: completion returns
//   to the funnel as the flush marker.
// Handshakes: fifo_valid_o / fifo_ready_i is the FIFO read side (valid/ready, trace clock).
module idl_sys_trace
  import idl_pkg::*;
#(
  parameter int unsigned  NUM_CORES = 4,                  // cores with run-control events
  parameter int unsigned  W         = 64,                 // funnel word width (FUNNEL_W)
  localparam int unsigned NB_W      = $clog2(W / 8) + 1,  // byte count width of a word
  localparam int unsigned TST_W     = idl_sys_src_pkg::TST_W
) (
  // system domain
  input  logic                  sys_clk_i,      // system clock
  input  logic                  sys_rst_ni,     // system synchronous reset
  idl_reg_if.dev                regs,           // frame 8, AW = FRAME_OFS_W
  input  logic [TS_W-1:0]       ts_i,           // system-domain timestamp
  input  logic                  trig_i,         // pulse: trigger fired
  input  logic [7:0]            trig_cause_i,   // PKT_TRIGGER byte
  input  logic                  seq_chg_i,      // pulse: sequencer change or arm
  input  logic [7:0]            seq_byte_i,     // PKT_SEQ byte
  input  logic [TST_W-1:0]      trig_state_i,   // {triggered, armed, state}
  input  logic [NUM_CORES-1:0]  rc_halted_i,    // pulse: core i halted
  input  logic [NUM_CORES-1:0]  rc_resumed_i,   // pulse: core i resumed
  output logic                  idle_o,         // source and packetizer idle
  // trace domain
  input  logic                  trace_clk_i,    // trace clock
  input  logic                  trace_rst_ni,   // trace synchronous reset
  input  logic                  flush_req_i,    // pulse: flush this source
  input  logic                  flush_sync_i,   // level: flush with SYNC
  output logic                  fifo_valid_o,   // word for the funnel
  input  logic                  fifo_ready_i,   // funnel takes it
  output logic [W-1:0]          fifo_data_o,    // word bytes
  output logic [NB_W-1:0]       fifo_nbytes_o,  // valid bytes
  output logic                  fifo_eop_o,     // last word of a packet
  output logic                  fifo_marker_o   // flush marker
);

  // Two largest packets (12 bytes) plus a marker fit easily; the depth matches the cores'.
  localparam int unsigned FIFO_DEPTH = (W == 64) ? 16 : 32;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH) + 1;
  localparam int unsigned FIFO_W = W + NB_W + 2;  // {data, nbytes, eop, marker}
  localparam int unsigned FLUSH_DELAY = 2;  // extra system cycles on the request
  localparam int unsigned FREE_W = PKTZ_FREE_W;

  idl_msg_if msg ();
  idl_flush_if flush ();
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) pkt_out ();

  logic                   src_idle;
  logic                   pktz_idle;
  logic [FIFO_CNT_W-1:0]  fifo_wr_count;
  logic [FIFO_CNT_W-1:0]  fifo_rd_count;
  logic [FIFO_W-1:0]      fifo_wr_data;
  logic [FIFO_W-1:0]      fifo_rd_data;
  logic [FREE_W-1:0]      fifo_free;
  logic                   flush_pulse;
  logic [FLUSH_DELAY-1:0] flush_dly_q;
  logic                   flush_busy;

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_sys_trace: W must be 32 or 64");
  end
  if (FIFO_CNT_W > FREE_W) begin : g_param_check_free
    $error("idl_sys_trace: the FIFO count does not fit the packetizer's free-word input");
  end

  // ---- source and packetizer -----------------------------------------------------------
  idl_sys_src #(
    .NUM_CORES(NUM_CORES)
  ) u_sys_src (
    .clk_i       (sys_clk_i),
    .rst_ni      (sys_rst_ni),
    .regs        (regs),
    .trig_i      (trig_i),
    .trig_cause_i(trig_cause_i),
    .seq_chg_i   (seq_chg_i),
    .seq_byte_i  (seq_byte_i),
    .trig_state_i(trig_state_i),
    .rc_halted_i (rc_halted_i),
    .rc_resumed_i(rc_resumed_i),
    .ts_i        (ts_i),
    .msg         (msg),
    .flush       (flush),
    .idle_o      (src_idle)
  );

  idl_pktz #(
    .W(W)
  ) u_pktz (
    .clk_i      (sys_clk_i),
    .rst_ni     (sys_rst_ni),
    .msg        (msg),
    .out        (pkt_out),
    .fifo_free_i(fifo_free),
    .idle_o     (pktz_idle)
  );

  assign idle_o = src_idle && pktz_idle;

  // ---- dual-clock FIFO into the trace domain -------------------------------------------
  assign fifo_wr_data = {pkt_out.data[0], pkt_out.nbytes[0], pkt_out.eop[0], pkt_out.marker[0]};
  assign fifo_free    = FREE_W'(FIFO_DEPTH) - FREE_W'(fifo_wr_count);

  idl_fifo_async #(
    .W    (FIFO_W),
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .wr_clk_i  (sys_clk_i),
    .wr_rst_ni (sys_rst_ni),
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
    .dst_clk_i  (sys_clk_i),
    .dst_rst_ni (sys_rst_ni),
    .dst_pulse_o(flush_pulse)
  );

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b0)
  ) u_flush_sync (
    .clk_i (sys_clk_i),
    .rst_ni(sys_rst_ni),
    .d_i   (flush_sync_i),
    .q_o   (flush.sync)
  );

  always_ff @(posedge sys_clk_i) begin
    if (!sys_rst_ni) begin
      flush_dly_q <= '0;
    end else begin
      flush_dly_q <= {flush_dly_q[FLUSH_DELAY-2:0], flush_pulse};
    end
  end

  assign flush.req = flush_dly_q[FLUSH_DELAY-1];

  // The funnel issues the next flush only after the previous marker has returned, so busy is
  // not needed; the read-side count is not used (the funnel uses fifo_valid_o).
  logic unused_fifo_status;
  assign unused_fifo_status = ^{flush_busy, fifo_rd_count, flush.done};

endmodule
