// idl_src_link: link of one trace source into the trace domain, shared by every source.
// Function: source domain: idl_pktz turns the source's messages into W-bit words and
//   idl_fifo_async carries {data, nbytes, eop, marker} to the funnel in the trace domain;
//   the packetizer's free count is the FIFO's registered write-side count taken from DEPTH.
//   The funnel's flush request (trace pulse) is split by its SYNC flag, sampled with the
//   pulse in the trace domain, into two idl_sync_pulse crossings (flush with SYNC, flush
//   without); flush.req is the OR of their outputs and flush.sync the first one, so the
//   source sees the SYNC choice in the cycle of the request with no lead and no delay line.
// Latency: packetizer 2 source cycles to the first word; FIFO 3 to 4 trace cycles from a word
//   written to fifo_valid_o. Flush request: flush.req 3 to 4 source cycles after the pulse.
// Ordering: flush_sync_busy_o is the SYNC crossing's busy: from the cycle after the pulse
//   until the source domain's copy of its toggle has come back. That copy changes at the
//   source edge that raises flush.req, so any trace-domain decision taken after the busy
//   falls reaches the source domain (through a further two-flop crossing) only after the
//   source has taken the request (doc/pwr.rst, Isolation).
// Handshakes: msg valid/ready (source clock); fifo_valid_o / fifo_ready_i is the FIFO read
//   side (valid/ready, trace clock). The packetizer's fifo_free includes every word written
//   before the current cycle. The funnel issues a source's next flush only after the previous
//   marker has returned, so both pulse synchronizers are free when a request comes.
//   flush.done is not used: completion returns to the funnel as the flush marker.
module idl_src_link
  import idl_pkg::*;
#(
  parameter int unsigned  W    = 64,                 // funnel word width (FUNNEL_W)
  localparam int unsigned NB_W = $clog2(W / 8) + 1   // byte count width of a word
) (
  // source domain
  input  logic            clk_i,          // source clock
  input  logic            rst_ni,         // source synchronous reset
  idl_msg_if.pktz         msg,            // messages from the source's encoder
  idl_flush_if.requester  flush,          // flush request into the source
  output logic            idle_o,         // packetizer holds no message or packet
  // trace domain
  input  logic            trace_clk_i,    // trace clock
  input  logic            trace_rst_ni,   // trace synchronous reset
  input  logic            flush_req_i,    // pulse: flush this source
  input  logic            flush_sync_i,   // with SYNC (sampled with the pulse)
  output logic            flush_sync_busy_o,  // flush with SYNC not yet in the source domain
  output logic            fifo_valid_o,   // word for the funnel
  input  logic            fifo_ready_i,   // funnel takes it
  output logic [W-1:0]    fifo_data_o,    // word bytes
  output logic [NB_W-1:0] fifo_nbytes_o,  // valid bytes
  output logic            fifo_eop_o,     // last word of a packet
  output logic            fifo_marker_o   // flush marker
);

  // 40-byte packets plus a flush marker need 6 words of 64 bits or 11 of 32 bits; the
  // FIFO holds at least two such packets (every source has the same depth).
  localparam int unsigned FIFO_DEPTH = (W == 64) ? 16 : 32;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH) + 1;
  localparam int unsigned FIFO_W = W + NB_W + 2;  // {data, nbytes, eop, marker}
  localparam int unsigned FREE_W = PKTZ_FREE_W;  // free-word count of the packetizer

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_src_link: W must be 32 or 64");
  end
  if (FIFO_CNT_W > FREE_W) begin : g_param_check_free
    $error("idl_src_link: the FIFO count does not fit the packetizer's free-word input");
  end

  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) pkt_out ();

  logic [FIFO_CNT_W-1:0]  fifo_wr_count;
  logic [FIFO_CNT_W-1:0]  fifo_rd_count;
  logic [FIFO_W-1:0]      fifo_wr_data;
  logic [FIFO_W-1:0]      fifo_rd_data;
  logic [FREE_W-1:0]      fifo_free;
  logic                   sync_pulse;     // flush with SYNC, source domain pulse
  logic                   plain_pulse;    // flush without SYNC, source domain pulse
  logic                   plain_busy;     // its synchronizer still busy (trace domain)

  // ---- packetizer ----------------------------------------------------------------------
  idl_pktz #(
    .W(W)
  ) u_pktz (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .msg        (msg),
    .out        (pkt_out),
    .fifo_free_i(fifo_free),
    .idle_o     (idle_o)
  );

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
  // The SYNC choice travels with the pulse: one crossing per kind, so no level has to be
  // stable in the source domain before the pulse arrives.
  idl_sync_pulse u_flush_sync_pulse (
    .src_clk_i  (trace_clk_i),
    .src_rst_ni (trace_rst_ni),
    .src_pulse_i(flush_req_i && flush_sync_i),
    .src_busy_o (flush_sync_busy_o),
    .dst_clk_i  (clk_i),
    .dst_rst_ni (rst_ni),
    .dst_pulse_o(sync_pulse)
  );

  idl_sync_pulse u_flush_plain_pulse (
    .src_clk_i  (trace_clk_i),
    .src_rst_ni (trace_rst_ni),
    .src_pulse_i(flush_req_i && !flush_sync_i),
    .src_busy_o (plain_busy),
    .dst_clk_i  (clk_i),
    .dst_rst_ni (rst_ni),
    .dst_pulse_o(plain_pulse)
  );

  assign flush.req  = sync_pulse || plain_pulse;
  assign flush.sync = sync_pulse;

  // The plain crossing's busy is not needed (header, Handshakes); the read-side count is not
  // used either (the funnel uses fifo_valid_o).
  logic unused_fifo_status;
  assign unused_fifo_status = ^{plain_busy, fifo_rd_count, flush.done};

endmodule
