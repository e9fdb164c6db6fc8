// idl_pwr_rgate: root clock gate of one domain of the power and clock controller (doc/pwr.rst,
//   Clock-gate map): the trace root gate, each core root gate and the trace port's root gate.
// Function: clk_o is clk_i with the gate closed while stop_i is high; open while the domain's
//   reset is asserted (the gated registers reset synchronously) and under scan_en_i.
// Latency: none; a change of stop_i takes effect at the next rising edge of clk_i.
// Handshakes: none. stop_i is a register of clk_i's domain (a synchronizer output where the
//   request comes from another domain), so the enable has no glitch (idl_clk_gate).
module idl_pwr_rgate (
  // clock and reset of the domain
  input  logic clk_i,      // free-running clock of the domain
  input  logic rst_ni,     // domain reset, active low
  input  logic scan_en_i,  // DFT: gate open
  // request
  input  logic stop_i,     // close the gate (register of clk_i)
  // gated clock
  output logic clk_o       // root-gated clock
);

  idl_clk_gate u_cg (
    .clk_i    (clk_i),
    .en_i     (!rst_ni || !stop_i),
    .scan_en_i(scan_en_i),
    .clk_o    (clk_o)
  );

endmodule
