// idl_skid_chk: bound checker of idl_skid.
// Checks: in_valid_i held with stable in_data_i until taken (input rule); out_valid_o held
//   with stable out_data_o until taken; in_ready_o low only while the skid register is full,
//   which happens only with out_valid_o high; words held never exceed two.
module idl_skid_chk #(
  parameter int unsigned W = 8  // word width
) (
  input logic         clk_i,        // clock
  input logic         rst_ni,       // reset
  input logic         in_valid_i,   // word offered
  input logic         in_ready_o,   // space
  input logic [W-1:0] in_data_i,    // word in
  input logic         out_valid_o,  // word available
  input logic         out_ready_i,  // word taken
  input logic [W-1:0] out_data_o    // word out
);

  int unsigned held_q;  // words inside the buffer

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= 0;
    end else begin
      held_q <= held_q + 32'(in_valid_i && in_ready_o) - 32'(out_valid_o && out_ready_i);
    end
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_in_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_valid_i && !in_ready_o) |=> (in_valid_i && $stable(in_data_i)))
    else $error("idl_skid_chk: in_valid_i dropped or in_data_i changed before taken");

  a_out_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_data_o)))
    else $error("idl_skid_chk: out_valid_o dropped or out_data_o changed before taken");

  a_not_ready_means_full: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !in_ready_o |-> (out_valid_o && held_q == 2))
    else $error("idl_skid_chk: in_ready_o low without two words held");

  a_held_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q <= 2)
    else $error("idl_skid_chk: more than two words held");

  a_valid_means_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o == (held_q != 0))
    else $error("idl_skid_chk: out_valid_o disagrees with words held");
  // verilog_format: on

endmodule
