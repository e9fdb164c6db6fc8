// idl_axi_tracker_pre: pre-enable classification inputs of one direction of the outstanding
//   tracker (doc/axi_tracker.rst, Enable during traffic).
// Function: addr_seen holds one bit per AXI ID value, set by every address handshake of that
//   ID (tracked or untracked) and cleared in every cycle with tracking disabled. For the
//   response handshake of the cycle it registers whether the response's ID has had no
//   address since the enable (pre_id_o) and whether the cycle is inside the settle window
//   (pre_win_o), both only while the classification is enabled.
// Latency: both outputs are registers loaded at the edge that ends the response's cycle at
//   the capture output, so they align with the tracker's stage-1 registers of the same
//   handshake. An address handshake sets its bit at the end of its own cycle: a response in
//   the same cycle does not see it (a response never answers its own cycle's address).
// Handshakes: none.
module idl_axi_tracker_pre
  import idl_pkg::*;
(
  // clock and reset
  input  logic                clk_i,       // system clock
  input  logic                rst_ni,      // synchronous reset
  input  logic                clr_i,       // tracking disabled: forget every address
  // configuration
  input  logic                preen_en_i,  // classification enabled (BTE_SETTLE.PREEN)
  input  logic                in_win_i,    // this cycle is inside the settle window
  // capture output of this direction
  input  logic                addr_hs_i,   // address handshake (AR or AW)
  input  logic [AXI_ID_W-1:0] addr_id_i,   // its ID
  input  logic [AXI_ID_W-1:0] rsp_id_i,    // ID of the response of this cycle (RID or BID)
  // stage 1, registered
  output logic                pre_id_o,    // the response's ID has had no address
  output logic                pre_win_o    // the response came inside the settle window
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;

  logic [NUM_IDS-1:0] seen_q;  // an address of the ID was seen since the enable
  logic               pre_id_q;
  logic               pre_win_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      seen_q <= '0;
    end else if (addr_hs_i) begin
      seen_q[addr_id_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pre_id_q  <= 1'b0;
      pre_win_q <= 1'b0;
    end else begin
      pre_id_q  <= preen_en_i && !seen_q[rsp_id_i];
      pre_win_q <= preen_en_i && in_win_i;
    end
  end

  assign pre_id_o  = pre_id_q;
  assign pre_win_o = pre_win_q;

endmodule
