// idl_clk_gate (synthesis body for the OpenROAD flow on ASAP7): the clock-gate technology
//   wrapper of rtl/common as the library's integrated clock-gate cell ICGx1_ASAP7_75t_R.
//   Read by the flow in place of the behavioural body of rtl/common (syn/orfs_asap7.mk); not
//   simulated.
// Function: as the behavioural body: the cell's latch is transparent while CLK is low and
//   captures ENA | SE; GCLK = CLK & latch. SE is the scan enable, which forces the gate open.
// Latency: none; an enable change takes effect at the next rising edge of clk_i.
// Handshakes: none; en_i is a level from logic on clk_i, checked by the cell's clock-gating
//   setup and hold arcs against the rising edge of clk_i.
module idl_clk_gate (
  // clock in
  input  logic clk_i,      // free-running clock
  // enables
  input  logic en_i,       // functional enable, from logic on clk_i
  input  logic scan_en_i,  // DFT: force the clock on
  // clock out
  output logic clk_o       // gated clock
);

  ICGx1_ASAP7_75t_R u_icg (
    .GCLK(clk_o),
    .ENA (en_i),
    .SE  (scan_en_i),
    .CLK (clk_i)
  );

endmodule
