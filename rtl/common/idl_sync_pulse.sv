// idl_sync_pulse: toggle pulse synchronizer with a busy handshake back to the source.
// Function: a one-cycle src_pulse_i flips a source toggle flop; the toggle crosses through
//   idl_sync_2ff and its change gives one registered dst_pulse_o; the destination's copy of
//   the toggle crosses back, and src_busy_o stays high from the cycle after the pulse until
//   that copy equals the source toggle.
// Latency: dst_pulse_o 3 to 4 dst_clk_i cycles after src_pulse_i; src_busy_o low again about
//   3 dst plus 3 src cycles after the pulse.
// Handshake: src_pulse_i only while src_busy_o is low. A pulse while busy is ignored (the
//   toggle does not flip) and flagged by the bound checker; it is a protocol error.
// Reset: both toggles and all synchronizer flops reset to 0. The two resets must assert
//   together (one rst_ni through per-domain idl_rst_sync); they may deassert in any order:
//   a pulse taken while the destination is still in reset is delivered after it leaves it.
// Timing: the two toggle nets are asynchronous crossings into idl_sync_2ff.
module idl_sync_pulse (
  // source domain
  input  logic src_clk_i,    // source clock
  input  logic src_rst_ni,   // source synchronous reset, active low
  input  logic src_pulse_i,  // one-cycle event, only while src_busy_o is low
  output logic src_busy_o,   // previous event not yet acknowledged
  // destination domain
  input  logic dst_clk_i,    // destination clock
  input  logic dst_rst_ni,   // destination synchronous reset, active low
  output logic dst_pulse_o   // one-cycle event, registered
);

  logic src_tgl_q;    // source toggle, flips once per accepted event
  logic src_tgl_d;
  logic src_ack_tgl;  // destination toggle copy, synchronized into the source domain
  logic dst_tgl_sync; // source toggle, synchronized into the destination domain
  logic dst_tgl_q;    // destination copy of the toggle
  logic dst_pulse_q;  // registered event output
  logic dst_pulse_d;

  // ---- source domain -------------------------------------------------------------------
  always_comb begin
    src_tgl_d = src_tgl_q;
    if (src_pulse_i && !src_busy_o) begin
      src_tgl_d = !src_tgl_q;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_tgl_q <= 1'b0;
    end else begin
      src_tgl_q <= src_tgl_d;
    end
  end

  idl_sync_2ff #(
    .W(1)
  ) u_sync_ack (
    .clk_i (src_clk_i),
    .rst_ni(src_rst_ni),
    .d_i   (dst_tgl_q),
    .q_o   (src_ack_tgl)
  );

  assign src_busy_o = src_tgl_q ^ src_ack_tgl;

  // ---- destination domain --------------------------------------------------------------
  idl_sync_2ff #(
    .W(1)
  ) u_sync_req (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_ni),
    .d_i   (src_tgl_q),
    .q_o   (dst_tgl_sync)
  );

  assign dst_pulse_d = dst_tgl_sync ^ dst_tgl_q;

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_tgl_q   <= 1'b0;
      dst_pulse_q <= 1'b0;
    end else begin
      dst_tgl_q   <= dst_tgl_sync;
      dst_pulse_q <= dst_pulse_d;
    end
  end

  assign dst_pulse_o = dst_pulse_q;

endmodule
