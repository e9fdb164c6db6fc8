// idl_pwr_cg: idle clock gate of one source unit that has no gate of its own (doc/pwr.rst,
//   Idle gating of sources).
// Function: counts consecutive cycles in which the unit is idle and nothing arrives (wake_i
//   low); the gate closes once the count reaches idle_cycles_i and opens in the cycle in which
//   wake_i rises or the unit is not idle, so the unit sees the edge that ends that cycle and
//   the first input is taken. cg_en_i low keeps the gate open; reset opens it.
// Latency: none on wake_i (same cycle); the gate closes idle_cycles_i cycles after the first
//   idle cycle (at once with 0); gated_o (a register, status only) one cycle behind the gate.
// Handshakes: none. idle_i comes from the gated unit's registers, wake_i from registers of
//   the parent domain; cg_en_i is asynchronous (idl_sync_2ff inside); idle_cycles_i is
//   quasi-static (PWR_SRC_IDLE, written while the unit's traffic does not matter).
module idl_pwr_cg
  import idl_pwr_pkg::*;
(
  // parent clock and reset
  input  logic              clk_i,          // parent clock (a root-gated clock)
  input  logic              rst_ni,         // parent domain reset, active low
  input  logic              scan_en_i,      // DFT: gate open
  // policy
  input  logic              cg_en_i,        // PWR_CTRL.SRC_CG_EN (other domain)
  input  logic [IDLE_W-1:0] idle_cycles_i,  // PWR_SRC_IDLE, quasi-static
  // unit
  input  logic              idle_i,         // unit idle (its idle_o)
  input  logic              wake_i,         // input valid, register request or trigger
  output logic              clk_o,          // gated clock of the unit
  output logic              gated_o         // gate was closed in the previous cycle
);

  logic              cg_en;     // synchronized policy
  logic              quiet;     // idle and nothing arriving
  logic [IDLE_W-1:0] cnt_q;     // consecutive quiet cycles, saturating
  logic              en;        // gate enable

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(CTRL_RESET[CTRL_SRC_CG_EN])
  ) u_sync_en (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (cg_en_i),
    .q_o   (cg_en)
  );

  assign quiet = idle_i && !wake_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else if (!quiet) begin
      cnt_q <= '0;
    end else if (cnt_q != '1) begin
      cnt_q <= cnt_q + 1'b1;
    end
  end

  // Reset needs the clock (the unit's registers reset synchronously).
  assign en = !rst_ni || !cg_en || !quiet || (cnt_q < idle_cycles_i);

  // The status may cross into another domain's synchronizer (the on-chip sink's into frame 7),
  // so it is a register: the decode of en can glitch.
  logic gated_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gated_q <= 1'b0;
    end else begin
      gated_q <= !en && !scan_en_i;
    end
  end

  assign gated_o = gated_q;

  idl_clk_gate u_cg (
    .clk_i    (clk_i),
    .en_i     (en),
    .scan_en_i(scan_en_i),
    .clk_o    (clk_o)
  );

endmodule
