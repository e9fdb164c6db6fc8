// idl_pmu_hist: one latency histogram of the performance monitor (doc/pmu.rst).
// Function: BINS counters; bin_i (one-hot or zero) selects the bin that counts one this
//   cycle through a single shared incrementer (the one-hot multiplexer of the bin's value).
//   An increment past the largest value raises ovf_o and saturates (sat_i) or wraps.
//   next_o is every bin's value after this cycle's increment; clr_i loads zeros instead.
// Latency: bins are registered; next_o and ovf_o are combinational from bin_i.
// Handshakes: none.
module idl_pmu_hist #(
  parameter int unsigned BINS = 16,  // bins, 2..16
  parameter int unsigned W    = 32   // bin counter width
) (
  // clock and reset
  input  logic                    clk_i,   // system clock
  input  logic                    rst_ni,  // synchronous reset
  // control
  input  logic [BINS-1:0]         bin_i,   // bin counting one, one-hot or zero
  input  logic                    sat_i,   // saturate (1) or wrap (0)
  input  logic                    clr_i,   // load zeros
  // values
  output logic [BINS-1:0][W-1:0]  next_o,  // bins after this cycle's increment
  output logic                    ovf_o    // this cycle's increment overflowed
);

  if ((BINS < 2) || (BINS > 16)) begin : g_param_check
    $error("idl_pmu_hist: BINS must be 2 to 16");
  end

  logic [BINS-1:0][W-1:0] cnt_q;  // bins
  logic [W-1:0] sel_val;  // value of the selected bin
  logic [W:0]   sum;      // it plus one, with carry
  logic [W-1:0] inc_val;  // its next value

  always_comb begin
    sel_val = '0;
    for (int unsigned k = 0; k < BINS; k++) begin
      if (bin_i[k]) begin
        sel_val = sel_val | cnt_q[k];
      end
    end
  end

  assign sum     = {1'b0, sel_val} + 1'b1;
  assign ovf_o   = (|bin_i) && sum[W];
  assign inc_val = (sum[W] && sat_i) ? '1 : sum[W-1:0];

  for (genvar k = 0; k < BINS; k++) begin : g_bin
    assign next_o[k] = bin_i[k] ? inc_val : cnt_q[k];

    always_ff @(posedge clk_i) begin
      if (!rst_ni || clr_i) begin
        cnt_q[k] <= '0;
      end else if (bin_i[k]) begin
        cnt_q[k] <= inc_val;
      end
    end
  end

endmodule
