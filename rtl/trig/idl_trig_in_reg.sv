// idl_trig_in_reg: input register of comparator lane values, shared by the comparator slices
//   that observe the same source (doc/trig.rst, Input registers).
// Function: a lane's value is loaded at a rising edge at which the lane is valid, on a clock
//   from idl_clk_gate that is open while en_i is high, where en_i is the OR of the run
//   enables of every slice fed by this register. A slice registers its own lane valid bits,
//   ANDed with its run enable, at the same edge, so a slice sees a valid lane only in a cycle
//   in which this register took that lane's value. Datapath only: no reset.
// Latency: value_o holds the value that was at value_i at the last edge with the lane valid
//   and the gate open (one cycle from the pins, as a slice's own input register would).
// Handshakes: none. en_i is a level from registers on clk_i (the slices' run enables).
module idl_trig_in_reg #(
  parameter int unsigned LANES = 2,  // lanes, 1 or 2
  parameter int unsigned W     = 64  // bits per lane value
) (
  // clock (source domain)
  input  logic                      clk_i,      // free-running source clock
  input  logic                      scan_en_i,  // DFT: clock gate open
  // control
  input  logic                      en_i,       // a slice fed by this register runs
  // lanes (pins of the source)
  input  logic [LANES-1:0]          valid_i,    // lane holds a value to compare
  input  logic [LANES-1:0][W-1:0]   value_i,    // lane value
  // registered values, to the slices
  output logic [LANES-1:0][W-1:0]   value_o     // value of the last valid lane
);

  logic                    gclk;     // gated clock: open while a fed slice runs
  logic [LANES-1:0][W-1:0] value_q;

  if (LANES < 1 || LANES > 2) begin : g_param_check_lanes
    $error("idl_trig_in_reg: LANES must be 1 or 2");
  end
  if (W < 1) begin : g_param_check_w
    $error("idl_trig_in_reg: W must be at least 1");
  end

  idl_clk_gate u_clk_gate (
    .clk_i    (clk_i),
    .en_i     (en_i),
    .scan_en_i(scan_en_i),
    .clk_o    (gclk)
  );

  // The gate runs only while a fed slice runs, so the lane's valid is the load enable; under
  // scan_en_i a value may load with no slice running, which no slice then marks valid.
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    always_ff @(posedge gclk) begin
      if (valid_i[l]) begin
        value_q[l] <= value_i[l];
      end
    end
  end

  assign value_o = value_q;

endmodule
