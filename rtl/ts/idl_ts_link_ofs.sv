// idl_ts_link_ofs: offset of a good frame, D = COUNT + k - F (48-bit, modulo 2^48, taken as
//   signed), clamped to -2^31 .. 2^31 - 1, with its magnitude (doc/ts_link.rst, Follower
//   correction). k is TSL_RX_LAT + TSL_LATENCY.
// Timing: five register stages, each at most one 24-bit add (the 48-bit sums are split in
//   halves whose carry is added in the next stage), or the 32-bit negate of the magnitude.
// Latency: vld_o is 1 five cycles after vld_i; count_i, f_i and k_i are sampled with vld_i.
// Handshakes: none; a new vld_i may come every cycle (frames come at least 1,024 apart).
module idl_ts_link_ofs
  import idl_ts_link_pkg::*;
(
  // clock and reset (trace domain)
  input  logic                      clk_i,    // trace clock
  input  logic                      rst_ni,   // synchronous reset, active low
  input  logic                      flush_i,  // drop the offsets in flight (restart)
  // good frame
  input  logic                      vld_i,    // a good frame
  input  logic [idl_pkg::TS_W-1:0]  count_i,  // its COUNT
  input  logic [idl_pkg::TS_W-1:0]  f_i,      // own count at its reference edge
  input  logic [LAT_W:0]            k_i,      // TSL_RX_LAT + TSL_LATENCY
  // offset
  output logic                      vld_o,    // offset valid, one cycle
  output logic [OFS_W-1:0]          d_o,      // clamped offset, two's complement
  output logic                      neg_o,    // d_o < 0
  output logic [OFS_W-1:0]          mag_o     // |d_o| (2^31 for -2^31)
);
  localparam int unsigned TS_W = idl_pkg::TS_W;
  localparam int unsigned H = TS_W / 2;  // 24-bit halves
  localparam int unsigned STAGES = 5;

  logic [STAGES-1:0] vld_q;  // stage valid
  logic [H:0]        a_lo_q;  // stage 1: COUNT - F, low half with carry, high half without
  logic [H-1:0]      a_hi_q;
  logic [H-1:0]      k_q;
  logic [H:0]        b_lo_q;  // stage 2: + k in the low half; low carry into the high half
  logic [H-1:0]      b_hi_q;
  logic [TS_W-1:0]   c_q;  // stage 3: the 48-bit offset
  logic [OFS_W-1:0]  d_q;  // stage 4: clamped
  logic [OFS_W-1:0]  mag_q;  // stage 5: magnitude
  logic [OFS_W-1:0]  d5_q;
  logic              in_range;

  if (TS_W != 48) begin : g_param_check
    $error("idl_ts_link_ofs: the timestamp is 48 bits");
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vld_q <= '0;
    end else if (flush_i) begin
      vld_q <= '0;
    end else begin
      vld_q <= {vld_q[STAGES-2:0], vld_i};
    end
  end

  // COUNT - F = COUNT + ~F + 1, in halves.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a_lo_q <= '0;
      a_hi_q <= '0;
      k_q    <= '0;
    end else if (vld_i) begin
      a_lo_q <= {1'b0, count_i[H-1:0]} + {1'b0, ~f_i[H-1:0]} + (H + 1)'(1);
      a_hi_q <= count_i[TS_W-1:H] + ~f_i[TS_W-1:H];
      k_q    <= H'(k_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_lo_q <= '0;
      b_hi_q <= '0;
    end else if (vld_q[0]) begin
      b_lo_q <= {1'b0, a_lo_q[H-1:0]} + {1'b0, k_q};
      b_hi_q <= a_hi_q + H'(a_lo_q[H]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_q <= '0;
    end else if (vld_q[1]) begin
      c_q <= {b_hi_q + H'(b_lo_q[H]), b_lo_q[H-1:0]};
    end
  end

  // In range when bits 47 to 31 are all equal.
  assign in_range = (c_q[TS_W-1:OFS_W-1] == '0) || (c_q[TS_W-1:OFS_W-1] == '1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d_q <= '0;
    end else if (vld_q[2]) begin
      if (in_range) begin
        d_q <= c_q[OFS_W-1:0];
      end else begin
        d_q <= c_q[TS_W-1] ? {1'b1, {(OFS_W - 1) {1'b0}}} : {1'b0, {(OFS_W - 1) {1'b1}}};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mag_q <= '0;
      d5_q  <= '0;
    end else if (vld_q[3]) begin
      mag_q <= d_q[OFS_W-1] ? (~d_q + OFS_W'(1)) : d_q;
      d5_q  <= d_q;
    end
  end

  assign vld_o = vld_q[STAGES-1];
  assign d_o   = d5_q;
  assign neg_o = d5_q[OFS_W-1];
  assign mag_o = mag_q;

endmodule
