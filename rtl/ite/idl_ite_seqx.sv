// idl_ite_seqx: crossing of the trigger sequencer's state into one core domain, for the
//   instruction encoder's sequencer-state filter (doc/filter.rst, Sequencer state crossing).
// Function: system side: the register sent_q holds the last state sent; in every system cycle
//   in which the crossing is free and state_i differs from sent_q, a transfer of state_i
//   starts and sent_q takes it. One idl_cdc_req_ack carries the 2-bit state; the core side
//   answers every request at once and seq_q takes the payload. seq_q therefore only holds a
//   value that state_i held, never a mix of bits; a state held for less than one handshake
//   may be skipped, and the core domain then sees the later state.
// Latency: with the crossing free, a state on state_i after system edge e starts at edge
//   e + 1 and is in seq_q 3 core edges later (plus the phase); with a transfer in flight it
//   waits for it, at most about 7 core plus 7 system cycles in all.
// Handshakes: none at the ports (state_i is a level; seq_o is a register of the core domain).
//   Both sides are reset by the subsystem reset.
module idl_ite_seqx
  import idl_ite_pkg::*;
(
  // system domain
  input  logic                   sys_clk_i,   // system clock (root-gated)
  input  logic                   sys_rst_ni,  // system synchronous reset
  input  logic [SEQ_STATE_W-1:0] state_i,     // trigger sequencer state[1:0], registered
  // core domain
  input  logic                   clk_i,       // core clock
  input  logic                   rst_ni,      // core synchronous reset
  output logic [SEQ_STATE_W-1:0] seq_o        // the state as the core domain holds it
);

  localparam int unsigned RSP_W = 1;  // the response carries nothing

  // ---------------------------------------------------------------------------------------
  // System side
  // ---------------------------------------------------------------------------------------
  logic [SEQ_STATE_W-1:0] sent_q;  // state last sent (reset: the sequencer's reset state)
  logic                   src_busy;
  logic                   src_req;  // start a transfer of state_i

  assign src_req = !src_busy && (state_i != sent_q);

  always_ff @(posedge sys_clk_i) begin
    if (!sys_rst_ni) begin
      sent_q <= '0;
    end else if (src_req) begin
      sent_q <= state_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Crossing
  // ---------------------------------------------------------------------------------------
  logic                   dst_req;   // pulse: a state arrived
  logic [SEQ_STATE_W-1:0] dst_data;  // that state, stable until the transfer completes
  logic                   src_rsp;
  logic [RSP_W-1:0]       src_rsp_data;
  logic                   unused_rsp;

  assign unused_rsp = src_rsp ^ (^src_rsp_data);

  idl_cdc_req_ack #(
    .REQ_W(SEQ_STATE_W),
    .RSP_W(RSP_W)
  ) u_cdc (
    .src_clk_i     (sys_clk_i),
    .src_rst_ni    (sys_rst_ni),
    .src_req_i     (src_req),
    .src_req_data_i(state_i),
    .src_busy_o    (src_busy),
    .src_rsp_o     (src_rsp),
    .src_rsp_data_o(src_rsp_data),
    .dst_clk_i     (clk_i),
    .dst_rst_ni    (rst_ni),
    .dst_req_o     (dst_req),
    .dst_req_data_o(dst_data),
    .dst_rsp_i     (dst_req),
    .dst_rsp_data_i('0)
  );

  // ---------------------------------------------------------------------------------------
  // Core side
  // ---------------------------------------------------------------------------------------
  logic [SEQ_STATE_W-1:0] seq_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (dst_req) begin
      seq_q <= dst_data;
    end
  end

  assign seq_o = seq_q;

endmodule
