// idl_sync_2ff_chk: bound checker of idl_sync_2ff.
// Checks: two cycles after reset has been released for two cycles, q_o equals d_i as
//   sampled two clk_i edges earlier (the cell is a pure two-stage delay per bit).
module idl_sync_2ff_chk #(
  parameter int unsigned W = 1  // bits synchronized
) (
  input logic         clk_i,   // destination clock
  input logic         rst_ni,  // destination reset
  input logic [W-1:0] d_i,     // input level
  input logic [W-1:0] q_o      // synchronized level
);

  logic [1:0] out_of_reset_q;  // cycles since reset release, saturating at 2

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_of_reset_q <= '0;
    end else if (out_of_reset_q != 2'd2) begin
      out_of_reset_q <= out_of_reset_q + 2'd1;
    end
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_two_stage_delay: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_of_reset_q == 2'd2) |-> (q_o == $past(d_i, 2)))
    else $error("idl_sync_2ff_chk: q_o is not d_i delayed by two cycles");
  // verilog_format: on

endmodule
