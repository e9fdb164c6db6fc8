// ICGx1_ASAP7_75t_R (model for the flattened netlist of make netlist-sim): the ASAP7
//   integrated clock gate that syn/idl_clk_gate.sv instantiates, written out for Yosys, whose
//   read_liberty builds every other cell of the netlist from its Liberty function but skips
//   this one (its Liberty state is a statetable, which read_liberty does not read).
// Function: the Liberty statetable of the cell and the platform's Verilog model: a latch,
//   transparent while CLK is low, holds ENA | SE; GCLK is CLK and the latch. An enable that
//   changes while CLK is high reaches GCLK only after the next falling edge, so GCLK has no
//   glitch. The latch starts at whatever the simulator gives it (no initial value).
// Latency: none (GCLK follows CLK). Handshakes: none.
module ICGx1_ASAP7_75t_R (
  // clock
  input  logic CLK,  // clock in
  // enables
  input  logic ENA,  // functional enable
  input  logic SE,   // scan enable, opens the gate like ENA
  // gated clock
  output logic GCLK  // gated clock out
);

  logic en_q;  // enable latched while CLK is low

  // Transparent while CLK is low: the enable cannot change while CLK is high.
  always_latch begin
    if (!CLK) begin
      en_q = ENA | SE;
    end
  end

  assign GCLK = CLK & en_q;

endmodule
