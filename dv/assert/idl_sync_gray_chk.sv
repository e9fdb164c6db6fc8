// idl_sync_gray_chk: bound checker of idl_sync_gray.
// Checks: src_bin_i changes by at most one (up or down) per source cycle; the registered
//   Gray code changes in at most one bit per source cycle (the property the crossing needs).
//   The first cycle after source reset is exempt: the counter's value at reset release is
//   loaded in one step (see the cell's reset note).
module idl_sync_gray_chk #(
  parameter int unsigned W = 8  // counter width
) (
  input logic         src_clk_i,   // source clock
  input logic         src_rst_ni,  // source reset
  input logic [W-1:0] src_bin_i,   // binary counter
  input logic [W-1:0] src_gray_q   // registered Gray code
);

  logic [W-1:0] prev_q;  // counter value in the previous cycle
  logic [W-1:0] step;    // change of the counter since the previous cycle

  always_ff @(posedge src_clk_i) begin
    prev_q <= src_bin_i;
  end

  assign step = src_bin_i - prev_q;

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_step_at_most_one: assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    $past(src_rst_ni) |-> (step == '0 || step == W'(1) || step == '1))
    else $error("idl_sync_gray_chk: src_bin_i changed by more than one");

  a_gray_one_bit: assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    ($past(src_rst_ni, 2) && $past(src_rst_ni)) |-> $onehot0(src_gray_q ^ $past(src_gray_q)))
    else $error("idl_sync_gray_chk: Gray code changed in more than one bit");
  // verilog_format: on

endmodule
