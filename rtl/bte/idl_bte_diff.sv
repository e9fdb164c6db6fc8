// idl_bte_diff: differential coder of one field (address or data) of the bus trace encoder.
// Function: C1 subtracts the reference from the value and the value from the reference in
//   parallel (FW bits each) and keeps the borrow as the sign, then loads the reference with
//   the value; a clear (SYNC of the cycle) makes the reference 0 for this cycle's subtraction.
//   C2 selects the magnitude by the sign and counts its bytes (highest nonzero byte plus
//   one), so subtract, size-of and packing (in idl_bte_pack) are separate stages
//   (doc/stream.rst, Differences).
// Latency: value in C1, result registered into C3 (two edges), res_o valid in C3.
// Handshakes: none; one value per cycle.
module idl_bte_diff
  import idl_bte_pkg::*;
#(
  parameter int unsigned FW = 64  // field width: 40 (address) or 64 (data)
) (
  // clock and reset
  input  logic            clk_i,    // gated pipeline clock
  input  logic            rst_ni,   // synchronous reset
  // C1
  input  logic            use_i,    // the cycle in C1 records this field
  input  logic            clear_i,  // the cycle in C1 restarts the coders
  input  logic [FW-1:0]   val_i,    // the value
  // C3
  output bte_diff_t       res_o     // sign, magnitude, byte count
);

  localparam int unsigned FB = FW / 8;

  if ((FW % 8 != 0) || (FW > 64) || (FW < 8)) begin : g_fw_chk
    $error("idl_bte_diff: FW must be a multiple of 8 from 8 to 64");
  end

  logic [FW-1:0] ref_q;      // last value recorded (datapath, cleared by SYNC)
  logic [FW-1:0] ref_eff;
  logic [FW:0]   d_pos;      // value - reference, with borrow
  logic [FW-1:0] d_neg;      // reference - value
  logic          c2_use_q;
  logic          c2_neg_q;
  logic [FW-1:0] c2_pos_q;
  logic [FW-1:0] c2_negv_q;

  // C1: subtract
  assign ref_eff = clear_i ? '0 : ref_q;
  assign d_pos = {1'b0, val_i} - {1'b0, ref_eff};
  assign d_neg = ref_eff - val_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_q <= '0;
    end else if (use_i) begin
      ref_q <= val_i;
    end else if (clear_i) begin
      ref_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c2_use_q <= 1'b0;
    end else begin
      c2_use_q <= use_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (use_i) begin
      c2_neg_q  <= d_pos[FW];
      c2_pos_q  <= d_pos[FW-1:0];
      c2_negv_q <= d_neg;
    end
  end

  // C2: magnitude and size-of
  logic [FW-1:0]   mag;
  logic [ND_W-1:0] nb;

  assign mag = c2_neg_q ? c2_negv_q : c2_pos_q;

  always_comb begin
    nb = '0;
    for (int unsigned b = 0; b < FB; b++) begin
      if (mag[b*8+:8] != '0) begin
        nb = ND_W'(b + 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c2_use_q) begin
      res_o.sign <= c2_neg_q;
      res_o.n    <= nb;
      res_o.mag  <= idl_pkg::AXI_DATA_W'(mag);
    end
  end

endmodule
