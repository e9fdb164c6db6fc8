// idl_rst_sync: reset synchronizer for one clock domain.
// Function: rst_no falls as soon as rst_ni falls (asynchronous assertion, no clock needed)
//   and rises on the second clk_i edge after rst_ni has risen (synchronous deassertion, so
//   every flop of the domain leaves reset in the same cycle). test_mode_i passes rst_ni
//   straight through, so a tester controls reset directly.
// Latency: assertion immediate; deassertion 2 clk_i cycles (STAGES).
// Handshakes: none.
// These are the only asynchronous-reset flops of the design: reset must reach a domain
//   whose clock is stopped or not yet running, and the domain's synchronous-reset logic then
//   sees a clean, synchronized deassertion. The first flop's D is a constant 1, so only its
//   reset release is asynchronous; the second stage resolves that metastability.
// Timing: rst_ni is an asynchronous input (false path to the reset pins, recovery/removal
//   checked on the synchronizer flops); rst_no fans out as a synchronous data signal.
module idl_rst_sync #(
  parameter int unsigned STAGES = 2  // synchronizing flops, at least 2
) (
  // clock of the domain
  input  logic clk_i,        // domain clock
  // reset
  input  logic rst_ni,       // asynchronous reset input, active low
  input  logic test_mode_i,  // DFT: bypass the synchronizer
  output logic rst_no        // domain reset, active low
);

  logic [STAGES-1:0] sync_q;  // shift register of ones after release

  if (STAGES < 2) begin : g_param_check
    $error("idl_rst_sync: STAGES must be at least 2");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = test_mode_i ? rst_ni : sync_q[STAGES-1];

endmodule
