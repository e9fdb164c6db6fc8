// idl_ts_sync: timestamp receiver in a source domain.
// Function: samples the Gray-coded timestamp of idl_ts_gen and its jump flag through the
//   two-flop synchronizer idl_sync_2ff (49 bits) and converts the code back to binary in two
//   register stages: part_q holds, per TS_GROUP_W-bit group, each bit XORed with the bits
//   above it inside the group (the flag registered beside it); ts_q XORs each bit of part_q
//   with the parity of every group above. When the registered flag changes, ts_q holds for
//   JUMP_HOLD = 16 cycles (that one and 15 more), then takes samples again: a load or forward
//   step, announced by the flag 4 trace cycles before its Gray change, is shown as the old
//   value, then the new one, never a mix (doc/ts_link.rst, Forward steps and the receivers).
// Handshakes: none; ts_o is a new value every cycle outside a hold.
// Latency: ts_o follows ts_gray_i after TS_SYNC_EDGES = 4 clk_i edges (3 to 4 cycles plus the
//   sampling phase, one more if the first flop resolves late); with the generator's Gray
//   register, ts_o lags the counter by at least 3 and at most 5 clk_i cycles plus one trace
//   cycle (doc/timestamp.rst). Every sampled value is one the counter held, as the Gray code
//   changes one bit per trace cycle while the counter runs.
// Timing: each stage is at most TS_GROUP_W XOR inputs deep (six groups, so five parities and
//   one bit in the second), however synthesis shares the XORs.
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

  localparam int unsigned GW = TS_GROUP_W;
  localparam int unsigned GROUPS = TS_W / GW;

  if (GROUPS * GW != TS_W) begin : g_check_group
    $error("idl_ts_sync: TS_W must be a multiple of TS_GROUP_W");
  end
  // idl_pwr_core counts TS_SYNC_EDGES for this pipeline: two flops, part_q and ts_q.
  if (TS_SYNC_EDGES != 4) begin : g_check_edges
    $error("idl_ts_sync: TS_SYNC_EDGES must be 4, the edges of this receiver's pipeline");
  end

  logic [TS_W-1:0]        gray_sync;  // synchronized Gray code
  logic                   jump_sync;  // synchronized jump flag
  logic [TS_W-1:0]        part_d;     // XOR of each bit with the bits above it in its group
  logic [TS_W-1:0]        part_q;
  logic                   jump_p_q;   // jump flag beside part_q
  logic                   jump_q;     // its previous value
  logic                   jump_chg;   // the flag changed: start a hold
  logic [JUMP_HOLD_W-1:0] hold_q;     // hold cycles still to come after this one
  logic [GROUPS-1:0]      grp_par;    // parity of each group of the code (part_q at its base)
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

  // ---- first stage: prefix XOR inside each group ------------------------------------------
  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned b = 0; b < GW; b++) begin
        part_d[g*GW+b] = ^(gray_sync[g*GW+:GW] >> b);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      part_q   <= '0;
      jump_p_q <= 1'b0;
    end else begin
      part_q   <= part_d;
      jump_p_q <= jump_sync;
    end
  end

  // ---- second stage: the parities of the groups above ---------------------------------------
  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      grp_par[g] = part_q[g*GW];
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned b = 0; b < GW; b++) begin
        bin_d[g*GW+b] = part_q[g*GW+b] ^ (^(grp_par >> (g + 1)));
      end
    end
  end

  assign jump_chg = jump_p_q ^ jump_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      jump_q <= 1'b0;
      hold_q <= '0;
    end else begin
      jump_q <= jump_p_q;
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
