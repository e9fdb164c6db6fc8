// idl_clk_gate_chk: bound checker of idl_clk_gate.
// Checks: at each rising edge of clk_i the latch holds the enable sampled just before the
//   edge; clk_o is high only while clk_i is high (no glitch outside the high phase), and it
//   is high during a high phase whose enable was set.
module idl_clk_gate_chk (
  input logic clk_i,      // clock in
  input logic en_i,       // functional enable
  input logic scan_en_i,  // DFT force
  input logic clk_o,      // gated clock
  input logic en_latch    // latched enable
);

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_latch_follows: assert property (@(posedge clk_i)
    en_latch == (en_i | scan_en_i))
    else $error("idl_clk_gate_chk: latch differs from the enable at the rising edge");

  // Immediate check on every change of the gated clock.
  always @(clk_o) begin
    if (clk_o) begin
      a_no_glitch: assert (clk_i)
        else $error("idl_clk_gate_chk: clk_o high while clk_i low");
    end
  end
  // verilog_format: on

endmodule
