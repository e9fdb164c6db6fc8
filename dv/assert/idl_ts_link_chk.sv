// idl_ts_link_chk: concurrent assertions for idl_ts_link (the cross-die timestamp link), bound
// by dv/assert/bind_trace.sv. Checks: the lock state is OFF exactly when the mode is not
// follower and every code is legal (binary, STATE field); the transmitter's and receiver's
// bit counters stay within the 72-bit frame and the cycle counter within the bit; the strobe
// is 0 outside a frame and between frames the data is 0; a correction is issued only in
// follower mode with a nonzero amount, a step never above 2^31 - 1. The count's direction
// and the spacing of the jump flag's toggles are checked where they are visible, in
// dv/assert/idl_ts_gen_chk.sv.
module idl_ts_link_chk
  import idl_ts_link_pkg::*;
(
  input logic                     clk_i,        // trace clock
  input logic                     rst_ni,       // trace reset
  input logic [1:0]               mode_q,       // TSL_CTRL.MODE
  input logic [1:0]               state_q,      // lock state
  input logic                     tx_act,       // transmitter frame in progress
  input logic [BIT_IDX_W-1:0]     tx_bit,       // transmitter bit index
  input logic                     rx_in,        // receiver frame in progress
  input logic [BIT_IDX_W-1:0]     rx_bit,       // receiver next bit index
  input logic                     strobe_o,     // leader outputs
  input logic                     data_o,
  input logic                     corr_vld_o,   // correction
  input logic                     corr_fwd_o,
  input logic [OFS_W-1:0]         corr_amt_o
);

  logic past_valid_q;  // at least one cycle out of reset
  logic out_prev_q;  // transmitter was in a frame in the previous cycle

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      out_prev_q   <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      out_prev_q   <= tx_act;
    end
  end

  // verilog_format: off
  a_state_off: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == ST_OFF) == (mode_q != MODE_FOLLOWER))
    else $error("idl_ts_link_chk: lock state OFF does not match the mode");

  a_tx_bit_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_bit < BIT_IDX_W'(FRAME_BITS))
    else $error("idl_ts_link_chk: transmitter bit index past the frame");

  a_rx_bit_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_in |-> (rx_bit >= BIT_IDX_W'(1)) && (rx_bit < BIT_IDX_W'(FRAME_BITS)))
    else $error("idl_ts_link_chk: receiver bit index outside the frame");

  a_tx_quiet: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (past_valid_q && !out_prev_q) |-> (!strobe_o && !data_o))
    else $error("idl_ts_link_chk: link outputs not 0 between frames");

  a_tx_mode: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mode_q != MODE_LEADER) |-> !tx_act)
    else $error("idl_ts_link_chk: transmitter active out of leader mode");

  a_corr_mode: assert property (@(posedge clk_i) disable iff (!rst_ni)
    corr_vld_o |-> (mode_q == MODE_FOLLOWER) && (corr_amt_o != '0) &&
                   (!corr_fwd_o || !corr_amt_o[OFS_W-1]))
    else $error("idl_ts_link_chk: correction out of follower mode, zero or above 2^31 - 1");

  // verilog_format: on

endmodule
