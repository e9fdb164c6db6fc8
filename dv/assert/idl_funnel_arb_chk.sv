// idl_funnel_arb_chk: concurrent assertions for idl_funnel_arb, bound by bind_trace.sv.
// Checks: in_ready_o one-hot or zero; each input holds its word stable until taken (FIFO
//   read side, first word fall through); the grant is held for whole packets (after a word
//   without eop only the same input is taken, until eop); a packet is started only on an
//   input that is enabled or in flush; the output word is only offered when the skid buffer
//   takes it; an input in flush with a word waiting at a packet boundary wins.
module idl_funnel_arb_chk #(
  parameter int unsigned NUM_CORES = 4,
  parameter int unsigned NUM_TAPS  = 4,
  parameter int unsigned W         = 64,
  localparam int unsigned NUM_SOURCES = NUM_CORES + NUM_TAPS + 1,
  localparam int unsigned NB_W        = $clog2(W / 8) + 1
) (
  input logic                             clk_i,
  input logic                             rst_ni,
  input logic                             en_i,
  input logic [NUM_SOURCES-1:0]           src_en_i,
  input logic [NUM_SOURCES-1:0]           flush_busy_i,
  input logic [NUM_SOURCES-1:0]           in_valid_i,
  input logic [NUM_SOURCES-1:0]           in_ready_o,
  input logic [NUM_SOURCES-1:0][W-1:0]    in_data_i,
  input logic [NUM_SOURCES-1:0][NB_W-1:0] in_nbytes_i,
  input logic [NUM_SOURCES-1:0]           in_eop_i,
  input logic [NUM_SOURCES-1:0]           in_marker_i,
  input logic                             out_valid_o,
  input logic                             out_ready_i
);
  logic                   held_q;   // a packet is open (word without eop taken)
  logic [NUM_SOURCES-1:0] owner_q;  // input of the open packet
  logic [NUM_SOURCES-1:0] take;

  assign take = in_valid_i & in_ready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q  <= 1'b0;
      owner_q <= '0;
    end else if (take != '0) begin
      held_q  <= (in_eop_i & take) == '0;
      owner_q <= take;
    end
  end

  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(in_ready_o))
  else $error("idl_funnel_arb_chk: in_ready_o not one-hot");

  a_held_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q && take != '0 |-> take == owner_q)
  else $error("idl_funnel_arb_chk: grant moved inside a packet");

  a_start_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !held_q && take != '0 |-> (take & ((src_en_i & {NUM_SOURCES{en_i}}) | flush_busy_i)) != '0)
  else $error("idl_funnel_arb_chk: packet granted to a disabled input");

  a_flush_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !held_q && take != '0 && (in_valid_i & flush_busy_i) != '0 |-> (take & flush_busy_i) != '0)
  else $error("idl_funnel_arb_chk: input in flush passed over");

  a_out_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_ready_i)
  else $error("idl_funnel_arb_chk: word offered without room");

  for (genvar k = 0; k < NUM_SOURCES; k++) begin : g_in
    a_in_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i[k] && !in_ready_o[k] |=> in_valid_i[k] && $stable(
      in_data_i[k]
    ) && $stable(
      in_nbytes_i[k]
    ) && $stable(
      in_eop_i[k]
    ) && $stable(
      in_marker_i[k]
    ))
    else $error("idl_funnel_arb_chk: input %0d word withdrawn or changed", k);
  end

endmodule
