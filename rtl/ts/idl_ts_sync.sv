// idl_ts_sync: timestamp receiver in a source domain.
// Function: samples the Gray-coded timestamp of idl_ts_gen and its jump flag through the
//   two-flop synchronizer idl_sync_2ff (49 bits) and converts the code back to binary into
//   one further register. When the synchronized flag changes, the output holds for
//   JUMP_HOLD = 16 cycles (that one and 15 more), then takes samples again: a load or forward
//   step, announced by the flag 4 trace cycles before its Gray change, is shown as the old
//   value, then the new one, never a mix (doc/ts_link.rst, Forward steps and the receivers).
// Handshakes: none; ts_o is a new value every cycle outside a hold.
// Latency: ts_o follows ts_gray_i after 3 clk_i edges (2 to 3 cycles plus the sampling
//   phase, one more if the first flop resolves late); with the generator's Gray register,
//   ts_o lags the counter by at least 2 and at most 4 clk_i cycles plus one trace cycle
//   (doc/timestamp.rst). Every sampled value is one the counter held, as the Gray code
//   changes one bit per trace cycle while the counter runs.
// Timing: the Gray-to-binary conversion is a prefix XOR (depth log2(48)), registered.
// Hazards: the lead covers clk_i periods up to two trace periods (doc/ts_link.rst).
module idl_ts_sync (
  // destination clock and reset
  input  logic                      clk_i,      // source-domain clock
  input  logic                      rst_ni,     // synchronous reset, active low
  // crossing from the trace domain
  input  logic [idl_pkg::TS_W-1:0]  ts_gray_i,  // Gray code register of idl_ts_gen
  input  logic                      ts_jump_i,  // jump flag register of idl_ts_gen
  // timestamp in this domain
  output logic [idl_pkg::TS_W-1:0]  ts_o        // binary timestamp, registered
);
  import idl_pkg::*;

  import idl_ts_link_pkg::JUMP_HOLD;
  import idl_ts_link_pkg::JUMP_HOLD_W;

  logic [TS_W-1:0]        gray_sync;  // synchronized Gray code
  logic                   jump_sync;  // synchronized jump flag
  logic                   jump_q;     // its previous value
  logic                   jump_chg;   // the flag changed: start a hold
  logic [JUMP_HOLD_W-1:0] hold_q;     // hold cycles still to come after this one
  logic [TS_W-1:0]        bin_d;      // converted to binary
  logic [TS_W-1:0]        ts_q;

  idl_sync_2ff #(
    .W        (TS_W + 1),
    .RESET_VAL('0)
  ) u_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   ({ts_jump_i, ts_gray_i}),
    .q_o   ({jump_sync, gray_sync})
  );

  // Binary bit i is the XOR of Gray bits i and above.
  always_comb begin
    for (int unsigned i = 0; i < TS_W; i++) begin
      bin_d[i] = ^(gray_sync >> i);
    end
  end

  assign jump_chg = jump_sync ^ jump_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      jump_q <= 1'b0;
      hold_q <= '0;
    end else begin
      jump_q <= jump_sync;
      if (jump_chg) begin
        hold_q <= JUMP_HOLD_W'(JUMP_HOLD - 1);
      end else if (hold_q != '0) begin
        hold_q <= hold_q - JUMP_HOLD_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ts_q <= '0;
    end else if (!jump_chg && hold_q == '0) begin
      ts_q <= bin_d;
    end
  end

  assign ts_o = ts_q;

endmodule
