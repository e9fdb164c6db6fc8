// idl_sync_gray: Gray-code synchronizer for a counter value crossing clock domains.
// Function: src_bin_i is registered as Gray code in the source domain, the Gray register
//   crosses through idl_sync_2ff, and the destination converts it back to binary (XOR
//   prefix: bin[i] = XOR of gray[W-1:i]) into a register. Because the Gray register changes
//   in at most one bit per source cycle, every destination sample is a value the counter held.
// Latency: 1 source cycle, then 3 destination cycles, at every width (the conversion is one
//   stage; the widths built here, event and hit counts, are a few bits).
// Handshakes: none. Constraint: src_bin_i changes by at most one (up or down, with wrap)
//   per source cycle; otherwise the destination may see a value the counter never held
//   (bound checker).
// Timing: the Gray bus into idl_sync_2ff needs a max-delay (datapath only) of at most one
//   destination period and bit-to-bit skew below one source period (doc/common_cells.rst).
// Reset: both sides reset to 0 (Gray of 0 is 0). A counter that is not 0 when the source
//   leaves reset is loaded in one multi-bit step: the destination must then still be in reset
//   or ignore its first samples.
module idl_sync_gray #(
  parameter int unsigned W = 8  // counter width, 2 to 64
) (
  // source domain
  input  logic         src_clk_i,   // source clock
  input  logic         src_rst_ni,  // source synchronous reset, active low
  input  logic [W-1:0] src_bin_i,   // binary counter value
  // destination domain
  input  logic         dst_clk_i,   // destination clock
  input  logic         dst_rst_ni,  // destination synchronous reset, active low
  output logic [W-1:0] dst_bin_o    // binary counter value, delayed
);

  logic [W-1:0] src_gray_q;  // registered Gray code, the only net that crosses
  logic [W-1:0] src_gray_d;
  logic [W-1:0] dst_gray;    // synchronized Gray code
  logic [W-1:0] dst_bin_q;   // converted binary value
  logic [W-1:0] dst_bin_d;

  if (W < 2 || W > 64) begin : g_param_check_w
    $error("idl_sync_gray: W must be 2 to 64");
  end

  // ---- source domain -------------------------------------------------------------------
  assign src_gray_d = src_bin_i ^ (src_bin_i >> 1);

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_gray_q <= '0;
    end else begin
      src_gray_q <= src_gray_d;
    end
  end

  idl_sync_2ff #(
    .W(W)
  ) u_sync (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_ni),
    .d_i   (src_gray_q),
    .q_o   (dst_gray)
  );

  // ---- destination domain: Gray to binary ---------------------------------------------
  // Each bit is its own XOR reduction. Synthesis may share them as a chain from the top bit,
  // W XORs deep: short at the widths built here; idl_ts_sync converts its 48 bits in two
  // stages for that reason (doc/common_cells.rst, idl_sync_gray).
  always_comb begin
    for (int unsigned i = 0; i < W; i++) begin
      dst_bin_d[i] = ^(dst_gray >> i);
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_bin_q <= '0;
    end else begin
      dst_bin_q <= dst_bin_d;
    end
  end

  assign dst_bin_o = dst_bin_q;

endmodule
