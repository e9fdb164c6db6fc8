// idl_pktz_chk: concurrent assertions for idl_pktz, bound by dv/assert/bind_trace.sv.
// Checks the message and word handshakes (valid held, fields stable while not taken), the
// word format of the word link (doc/stream.rst, Word link), that a packet starts only when
// the FIFO has room for all its words and is then written on consecutive cycles, that the
// header fields are in range, and that the timestamps of the source's messages never decrease.
module idl_pktz_chk
  import idl_pkg::*;
#(
  parameter int unsigned W = 64  // word width
) (
  input logic                         clk_i,        // source clock
  input logic                         rst_ni,       // source reset
  // message side
  input logic                         msg_valid,    // message offered
  input logic                         msg_ready,    // message taken
  input logic [MSG_LEN_W-1:0]         msg_nbytes,   // payload length
  input logic [MSG_BYTES*8-1:0]       msg_payload,  // payload bytes
  input logic [TS_W-1:0]              msg_ts,       // timestamp
  input logic                         msg_flush,    // flush marker follows
  // word side
  input logic                         out_valid,    // word offered
  input logic                         out_ready,    // word taken
  input logic [W-1:0]                 out_data,     // word bytes
  input logic [$clog2(W/8):0]         out_nbytes,   // valid bytes
  input logic                         out_eop,      // last word of a packet or marker
  input logic                         out_marker,   // flush marker
  input logic [7:0]                   fifo_free_i,  // free FIFO words
  input logic                         idle_o        // packetizer idle
);
  localparam int unsigned WB = W / 8;  // bytes per word
  localparam int unsigned WB_LOG = $clog2(WB);
  localparam int unsigned NB_W = WB_LOG + 1;
  // header byte 0 = {type, 0, tsn}, byte 1 = payload length (doc/stream.rst, Packets)
  localparam int unsigned HDR_TSN_LSB = 0;
  localparam int unsigned HDR_ZERO_BIT = PKT_TSN_W;
  localparam int unsigned HDR_TYPE_LSB = 4;
  localparam int unsigned HDR_TYPE_W = 4;
  localparam int unsigned HDR_LEN_LSB = 8;
  localparam int unsigned HDR_LEN_W = 8;
  localparam logic [HDR_TYPE_W-1:0] TYPE_NONE_LO = 4'h0;  // never a packet type
  localparam logic [HDR_TYPE_W-1:0] TYPE_NONE_HI = 4'hF;  // never a packet type
  // Timestamps are compared modulo 2^TS_W, so the counter's wrap is a step forward. A step
  // back of 1 to TS_BACK_MAX cycles between two messages fails: more than any encoder's
  // pipeline holds a record. A larger step back can only come from a software load of the
  // time base (TS_CTRL.LOAD to a smaller value), which this checker does not see.
  localparam logic [TS_W-1:0] TS_BACK_MAX = TS_W'(64);

  logic                  in_pkt_q;     // inside a packet: words after the first
  logic                  out_fire;     // a word is written
  logic [HDR_TYPE_W-1:0] hdr_type;     // header fields of the word offered, if a first word
  logic                  hdr_zero;
  logic [PKT_TSN_W-1:0]  hdr_tsn;
  logic [HDR_LEN_W-1:0]  hdr_len;
  int unsigned           first_words;  // words of the packet whose first word is offered
  logic                  msg_fire;     // a message is taken
  logic                  last_ts_vld_q;  // a message was taken since reset
  logic [TS_W-1:0]       last_ts_q;    // timestamp of the last message taken
  logic [TS_W-1:0]       ts_back;      // last_ts_q - msg_ts, modulo 2^TS_W

  assign out_fire = out_valid & out_ready;
  assign msg_fire = msg_valid & msg_ready;
  assign ts_back  = last_ts_q - msg_ts;
  assign hdr_type = out_data[HDR_TYPE_LSB+:HDR_TYPE_W];
  assign hdr_zero = out_data[HDR_ZERO_BIT];
  assign hdr_tsn  = out_data[HDR_TSN_LSB+:PKT_TSN_W];
  assign hdr_len  = out_data[HDR_LEN_LSB+:HDR_LEN_W];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_pkt_q <= 1'b0;
    end else if (out_fire) begin
      in_pkt_q <= ~out_eop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_ts_vld_q <= 1'b0;
    end else if (msg_fire) begin
      last_ts_vld_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (msg_fire) begin
      last_ts_q <= msg_ts;
    end
  end

  always_comb begin
    first_words = (PKT_HDR_BYTES + 32'(hdr_tsn) + 32'(hdr_len) + WB - 1) >> WB_LOG;
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_msg_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (msg_valid && !msg_ready) |=>
      (msg_valid && $stable(msg_nbytes) && $stable(msg_payload) && $stable(msg_ts) &&
       $stable(msg_flush)))
    else $error("idl_pktz_chk: message withdrawn or changed before ready");

  a_msg_len: assert property (@(posedge clk_i) disable iff (!rst_ni)
    msg_valid |-> (msg_nbytes <= MSG_LEN_W'(MSG_BYTES)))
    else $error("idl_pktz_chk: message longer than MSG_BYTES");

  a_out_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid && !out_ready) |=>
      (out_valid && $stable(out_data) && $stable(out_nbytes) && $stable(out_eop) &&
       $stable(out_marker)))
    else $error("idl_pktz_chk: word withdrawn or changed before ready");

  a_consecutive: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_fire && !out_eop) |=> out_valid)
    else $error("idl_pktz_chk: packet words not on consecutive cycles");

  a_fifo_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid |-> out_ready)
    else $error("idl_pktz_chk: word offered while the FIFO is full");

  a_start_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid && !in_pkt_q && !out_marker) |-> (32'(fifo_free_i) >= first_words))
    else $error("idl_pktz_chk: packet started without room for all its words");

  a_full_words: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid && !out_eop) |-> (out_nbytes == NB_W'(WB) && !out_marker))
    else $error("idl_pktz_chk: word before eop not full");

  a_marker_fmt: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid && out_marker) |-> (out_eop && out_nbytes == '0 && !in_pkt_q))
    else $error("idl_pktz_chk: malformed flush marker");

  a_last_fmt: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid && out_eop && !out_marker) |-> (out_nbytes != '0))
    else $error("idl_pktz_chk: empty last word");

  a_header: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid && !in_pkt_q && !out_marker) |->
      (hdr_type != TYPE_NONE_LO && hdr_type != TYPE_NONE_HI && !hdr_zero &&
       32'(hdr_tsn) <= TS_BYTES && 32'(hdr_len) <= MSG_BYTES))
    else $error("idl_pktz_chk: header fields out of range");

  // doc/stream.rst, Timestamps: every message, OVERFLOW and SYNC included, is stamped with a
  // cycle no earlier than the message before it of the same source.
  a_ts_monotonic: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (msg_fire && last_ts_vld_q) |-> !(ts_back != '0 && ts_back <= TS_BACK_MAX))
    else $error("idl_pktz_chk: message timestamp %012h after %012h", msg_ts, last_ts_q);

  a_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !out_valid)
    else $error("idl_pktz_chk: idle while offering a word");
  // verilog_format: on

endmodule
