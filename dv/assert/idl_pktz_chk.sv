// idl_pktz_chk: concurrent assertions for idl_pktz, bound by dv/assert/bind_trace.sv.
// Checks the message and word handshakes (valid held, fields stable while not taken), the
// word format of the word link (doc/stream.rst, Word link), that a packet starts only when
// the FIFO has room for all its words and is then written on consecutive cycles, and that
// the header fields are in range.
module idl_pktz_chk #(
  parameter int unsigned W = 64  // word width
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  // message side
  input logic                                msg_valid,
  input logic                                msg_ready,
  input logic [idl_pkg::MSG_LEN_W-1:0]       msg_nbytes,
  input logic [idl_pkg::MSG_BYTES*8-1:0]     msg_payload,
  input logic [idl_pkg::TS_W-1:0]            msg_ts,
  input logic                                msg_flush,
  // word side
  input logic                                out_valid,
  input logic                                out_ready,
  input logic [W-1:0]                        out_data,
  input logic [$clog2(W/8):0]                out_nbytes,
  input logic                                out_eop,
  input logic                                out_marker,
  input logic [7:0]                          fifo_free_i,
  input logic                                idle_o
);
  localparam int unsigned WB = W / 8;

  logic in_pkt_q;    // inside a packet: words after the first
  logic out_fire;
  int unsigned first_words;  // words of the packet whose first word is offered

  assign out_fire = out_valid & out_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_pkt_q <= 1'b0;
    end else if (out_fire) begin
      in_pkt_q <= ~out_eop;
    end
  end

  always_comb begin
    first_words = (2 + 32'(out_data[2:0]) + 32'(out_data[15:8]) + WB - 1) / WB;
  end

  a_msg_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    msg_valid && !msg_ready |=> msg_valid && $stable(
    msg_nbytes
  ) && $stable(
    msg_payload
  ) && $stable(
    msg_ts
  ) && $stable(
    msg_flush
  ))
  else $error("idl_pktz_chk: message withdrawn or changed before ready");

  a_msg_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    msg_valid |-> msg_nbytes <= idl_pkg::MSG_LEN_W'(idl_pkg::MSG_BYTES))
  else $error("idl_pktz_chk: message longer than MSG_BYTES");

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && !out_ready |=> out_valid && $stable(
    out_data
  ) && $stable(
    out_nbytes
  ) && $stable(
    out_eop
  ) && $stable(
    out_marker
  ))
  else $error("idl_pktz_chk: word withdrawn or changed before ready");

  a_consecutive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_fire && !out_eop |=> out_valid)
  else $error("idl_pktz_chk: packet words not on consecutive cycles");

  a_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> out_ready)
  else $error("idl_pktz_chk: word offered while the FIFO is full");

  a_start_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && !in_pkt_q && !out_marker |-> 32'(fifo_free_i) >= first_words)
  else $error("idl_pktz_chk: packet started without room for all its words");

  a_full_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && !out_eop |-> out_nbytes == ($clog2(
    W / 8
  ) + 1)'(WB) && !out_marker)
  else $error("idl_pktz_chk: word before eop not full");

  a_marker_fmt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && out_marker |-> out_eop && out_nbytes == '0 && !in_pkt_q)
  else $error("idl_pktz_chk: malformed flush marker");

  a_last_fmt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && out_eop && !out_marker |-> out_nbytes != '0)
  else $error("idl_pktz_chk: empty last word");

  a_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && !in_pkt_q && !out_marker |->
    out_data[7:4] != 4'h0 && out_data[7:4] != 4'hF && out_data[3] == 1'b0 &&
    out_data[2:0] <= 3'd6 && out_data[15:8] <= 8'd32)
  else $error("idl_pktz_chk: header fields out of range");

  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !out_valid)
  else $error("idl_pktz_chk: idle while offering a word");

endmodule
