// idl_skid: two-entry skid buffer (pipeline register with registered ready), W bits.
// Function: an output register and a skid register. in_ready_o is the inverted skid-full
//   flag, a register, so the ready path is cut between the two sides. A word taken while
//   the output register is held (out_ready_i low) goes into the skid register and in_ready_o
//   falls in the next cycle; the skid word moves to the output before new input.
// Latency: 1 cycle from in_valid_i & in_ready_o to out_valid_o. Full throughput: one word
//   per cycle while out_ready_i stays high.
// Handshakes: valid/ready on both sides; out_valid_o and out_data_o are held until taken.
module idl_skid #(
  parameter int unsigned W = 8  // word width
) (
  // clock and reset
  input  logic         clk_i,        // clock
  input  logic         rst_ni,       // synchronous reset, active low
  // input side
  input  logic         in_valid_i,   // word offered
  output logic         in_ready_o,   // space for a word (registered)
  input  logic [W-1:0] in_data_i,    // word
  // output side
  output logic         out_valid_o,  // word available (registered)
  input  logic         out_ready_i,  // word taken
  output logic [W-1:0] out_data_o    // word (registered)
);

  logic         out_valid_q;   // output register holds a word
  logic         out_valid_d;
  logic [W-1:0] out_data_q;
  logic [W-1:0] out_data_d;
  logic         out_load;      // output register loads this cycle
  logic         skid_valid_q;  // skid register holds a word
  logic         skid_valid_d;
  logic [W-1:0] skid_data_q;
  logic         skid_load;     // skid register loads this cycle
  logic         in_fire;       // word accepted
  logic         out_free;      // output register empty or being emptied

  if (W < 1) begin : g_param_check
    $error("idl_skid: W must be at least 1");
  end

  assign in_ready_o = ~skid_valid_q;
  assign in_fire    = in_valid_i & ~skid_valid_q;
  assign out_free   = ~out_valid_q | out_ready_i;

  // Output register: refill from the skid register first, else from the input.
  always_comb begin
    out_load    = 1'b0;
    out_valid_d = out_valid_q;
    out_data_d  = out_data_q;
    if (out_free) begin
      out_load    = 1'b1;
      out_valid_d = skid_valid_q | in_fire;
      out_data_d  = skid_valid_q ? skid_data_q : in_data_i;
    end
  end

  // Skid register: catches the input word while the output register is held.
  always_comb begin
    skid_load    = in_fire & ~out_free;
    skid_valid_d = skid_valid_q;
    if (skid_load) begin
      skid_valid_d = 1'b1;
    end else if (out_free) begin
      skid_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= out_data_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_load) begin
      skid_data_q <= in_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

endmodule
