// idl_sync_2ff: two-flop level synchronizer, W independent bits.
// Function: samples d_i (from another clock domain, or asynchronous) in clk_i through two
//   flops per bit; the first flop may go metastable, the second resolves it.
// Latency: q_o follows d_i after 2 to 3 clk_i edges (2 cycles plus the sampling phase).
// Hazards: bits are synchronized independently, so a multi-bit value that changes more than
//   one bit at a time may be seen mixed; pass only single-bit levels, Gray codes or payloads
//   that are held stable by a handshake. Reset puts RESET_VAL in both flops.
// Technology wrapper: the one place to swap in a library synchronizer cell.
// Timing: the d_i input is an asynchronous crossing (SDC: set_false_path or max-delay to the
//   first flop); keep the two flops adjacent.
module idl_sync_2ff #(
  parameter int unsigned    W         = 1,   // bits synchronized
  parameter logic [W-1:0]   RESET_VAL = '0   // value of both flops in reset
) (
  // destination clock and reset
  input  logic         clk_i,   // destination clock
  input  logic         rst_ni,  // destination synchronous reset, active low
  // crossing
  input  logic [W-1:0] d_i,     // level from another domain
  output logic [W-1:0] q_o      // synchronized level
);

  logic [W-1:0] meta_q;  // first stage: may be metastable
  logic [W-1:0] sync_q;  // second stage: resolved

  if (W < 1) begin : g_param_check
    $error("idl_sync_2ff: W must be at least 1");
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      meta_q <= RESET_VAL;
      sync_q <= RESET_VAL;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

endmodule
