// idl_clk_gate: latch-based integrated clock gate; the technology wrapper for the ICG cell.
// Function: the enable (en_i | scan_en_i) is captured by a latch that is transparent while
//   clk_i is low, so it cannot change while clk_i is high; clk_o = clk_i & latch. clk_o has
//   no glitch as long as en_i and scan_en_i meet setup to the rising edge of clk_i.
// Latency: none; an enable change takes effect at the next rising edge of clk_i.
// scan_en_i (DFT) forces the gate open.
// Handshakes: none; en_i is a level from logic on clk_i, sampled by the latch.
// This is a behavioural model and the one intended latch of the design; synthesis replaces
//   the module body with the library ICG cell. It has no reset: it holds no state beyond the
//   latch, which follows its input every low phase of clk_i.
// Timing: en_i is a clock-gating check against the rising edge of clk_i (the ICG's setup).
module idl_clk_gate (
  // clock in
  input  logic clk_i,      // free-running clock
  // enables
  input  logic en_i,       // functional enable, from logic on clk_i
  input  logic scan_en_i,  // DFT: force the clock on
  // clock out
  output logic clk_o       // gated clock
);

  logic en_latch;  // enable, held while clk_i is high

  // The intended latch: transparent while clk_i is low.
  always_latch begin
    if (!clk_i) begin
      en_latch = en_i | scan_en_i;
    end
  end

  assign clk_o = clk_i & en_latch;

endmodule
