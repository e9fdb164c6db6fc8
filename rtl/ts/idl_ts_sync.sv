// idl_ts_sync: timestamp receiver in a source domain.
// Function: samples the Gray-coded timestamp of idl_ts_gen through the two-flop
//   synchronizer idl_sync_2ff and converts it back to binary into one further register.
// Handshakes: none; ts_o is a new value every cycle.
// Latency: ts_o follows ts_gray_i after 3 clk_i edges (2 to 3 cycles plus the sampling
//   phase, one more if the first flop resolves late); with the generator's Gray register,
//   ts_o lags the counter by at least 2 and at most 4 clk_i cycles plus one trace cycle
//   (doc/timestamp.rst). Every sampled value is one the counter held, as the Gray code
//   changes one bit per trace cycle while the counter runs.
// Timing: the Gray-to-binary conversion is a prefix XOR (depth log2(48)), registered.
// Hazards: a TS_LOAD changes many bits at once; a destination may see one incoherent value
//   in the cycles around a load (doc/timestamp.rst says when to load).
module idl_ts_sync (
  // destination clock and reset
  input  logic                      clk_i,      // source-domain clock
  input  logic                      rst_ni,     // synchronous reset, active low
  // crossing from the trace domain
  input  logic [idl_pkg::TS_W-1:0]  ts_gray_i,  // Gray code register of idl_ts_gen
  // timestamp in this domain
  output logic [idl_pkg::TS_W-1:0]  ts_o        // binary timestamp, registered
);
  import idl_pkg::*;

  logic [TS_W-1:0] gray_sync;  // synchronized Gray code
  logic [TS_W-1:0] bin_d;      // converted to binary
  logic [TS_W-1:0] ts_q;

  idl_sync_2ff #(
    .W        (TS_W),
    .RESET_VAL('0)
  ) u_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (ts_gray_i),
    .q_o   (gray_sync)
  );

  // Binary bit i is the XOR of Gray bits i and above.
  always_comb begin
    for (int unsigned i = 0; i < TS_W; i++) begin
      bin_d[i] = ^(gray_sync >> i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ts_q <= '0;
    end else begin
      ts_q <= bin_d;
    end
  end

  assign ts_o = ts_q;

endmodule
