// idl_sync_pulse_fv: formal harness and properties of idl_sync_pulse with two free clocks
//   (SymbiYosys multiclock, sync_pulse.sby).
// Environment: src_clk_i and dst_clk_i toggle freely and independently (any frequency ratio
//   and phase, either may stop); src_pulse_i is free (a pulse while busy is a protocol error
//   that the cell ignores, so it is allowed). Both resets are low at the start and each
//   rises only after both clocks have had RST_EDGES rising edges, in either order, and then
//   stays high (one reset at power-up; the cell's page supports no reset of one side alone).
//   Synchronizer flops are plain flops: metastability is not modelled.
// Properties (doc/common_cells.rst, idl_sync_pulse): events delivered (dst_pulse_o) never
//   exceed events accepted (src_pulse_i while not busy), and at most one is in flight; while
//   src_busy_o is low every accepted event has been delivered; src_busy_o is high after an
//   accepted pulse; dst_pulse_o lasts one destination cycle; an accepted event is delivered
//   within 3 destination edges (out of reset) and src_busy_o falls within 2 source edges
//   after the delivery.
// Form: immediate assertions over registers of the harness, checked in every step of the
//   formal time base (multiclock). The harness relies on initial values of its own registers.
module idl_sync_pulse_fv #(
  parameter int unsigned RST_EDGES = 3  // edges of each clock with both resets low
) (
  // source domain
  input logic src_clk_i,    // source clock (free)
  input logic src_rst_ni,   // source reset (constrained below)
  input logic src_pulse_i,  // event (free)
  // destination domain
  input logic dst_clk_i,    // destination clock (free)
  input logic dst_rst_ni    // destination reset (constrained below)
);

  localparam int unsigned EW = 4;  // event counters, compared modulo 2^EW (one in flight)

  logic src_busy_o;
  logic dst_pulse_o;

  idl_sync_pulse u_dut (
    .src_clk_i  (src_clk_i),
    .src_rst_ni (src_rst_ni),
    .src_pulse_i(src_pulse_i),
    .src_busy_o (src_busy_o),
    .dst_clk_i  (dst_clk_i),
    .dst_rst_ni (dst_rst_ni),
    .dst_pulse_o(dst_pulse_o)
  );

  // ---- resets --------------------------------------------------------------------------
  logic [1:0] src_edges_q = '0;  // source edges seen, saturating at RST_EDGES
  logic [1:0] dst_edges_q = '0;
  logic       src_out_q = 1'b0;  // the source reset has risen
  logic       dst_out_q = 1'b0;
  logic       rst_done;          // both clocks had their edges

  assign rst_done = 32'(src_edges_q) >= RST_EDGES && 32'(dst_edges_q) >= RST_EDGES;

  always_ff @(posedge src_clk_i) begin
    if (32'(src_edges_q) < RST_EDGES) src_edges_q <= src_edges_q + 1'b1;
    src_out_q <= src_out_q || src_rst_ni;
  end

  always_ff @(posedge dst_clk_i) begin
    if (32'(dst_edges_q) < RST_EDGES) dst_edges_q <= dst_edges_q + 1'b1;
    dst_out_q <= dst_out_q || dst_rst_ni;
  end

  always_comb begin
    if (!rst_done) assume (!src_rst_ni && !dst_rst_ni);
    if (src_out_q) assume (src_rst_ni);
    if (dst_out_q) assume (dst_rst_ni);
  end

  // ---- events counted on each side -----------------------------------------------------
  logic [EW-1:0] src_events_q = '0;  // accepted
  logic [EW-1:0] dst_events_q = '0;  // delivered, pulses already ended
  logic [EW-1:0] delivered;          // delivered, the current pulse included
  logic [EW-1:0] in_flight;
  logic          accept_q = 1'b0;    // a pulse accepted at the last source edge
  logic          pulse_q = 1'b0;     // dst_pulse_o before the last destination edge
  logic [2:0]    dst_wait_q = '0;    // destination edges out of reset with an event in flight
  logic [EW-1:0] dst_wait_id_q = '0; // the event they were counted for (its number)
  logic [2:0]    src_wait_q = '0;    // source edges with src_busy_o after the delivery

  assign delivered = dst_events_q + EW'(dst_pulse_o);
  assign in_flight = src_events_q - delivered;

  always_ff @(posedge src_clk_i) begin
    accept_q <= src_rst_ni && src_pulse_i && !src_busy_o;
    if (src_rst_ni && src_pulse_i && !src_busy_o) src_events_q <= src_events_q + 1'b1;
    if (src_rst_ni && src_busy_o && in_flight == '0) begin
      src_wait_q <= src_wait_q + 1'b1;
    end else begin
      src_wait_q <= '0;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    pulse_q <= dst_pulse_o;
    if (dst_rst_ni && dst_pulse_o) dst_events_q <= dst_events_q + 1'b1;
    if (in_flight == '0) begin
      dst_wait_q <= '0;
    end else if (dst_wait_id_q != src_events_q) begin
      dst_wait_id_q <= src_events_q;
      dst_wait_q    <= 3'(dst_rst_ni);
    end else if (dst_rst_ni) begin
      dst_wait_q <= dst_wait_q + 1'b1;
    end
  end

  // ---- properties ----------------------------------------------------------------------
  always_comb begin
    if (rst_done) begin
      a_in_flight : assert (in_flight <= EW'(1));
      a_idle_delivered : assert (!src_rst_ni || src_busy_o || in_flight == '0);
      a_busy_after_pulse : assert (!accept_q || src_busy_o);
      a_pulse_one_cycle : assert (!dst_rst_ni || !(pulse_q && dst_pulse_o));
      a_dst_latency : assert (dst_wait_q <= 3'd3);
      a_busy_latency : assert (src_wait_q <= 3'd2);
    end
  end

  // ---- covers --------------------------------------------------------------------------
  always_comb begin
    c_two_events : cover (rst_done && src_events_q == EW'(2) && delivered == EW'(2) && !src_busy_o);
    c_dst_slow : cover (rst_done && dst_wait_q == 3'd3 && dst_pulse_o);
    c_busy_slow : cover (rst_done && src_wait_q == 3'd2 && !src_busy_o);
    c_pulse_in_reset : cover (rst_done && !dst_rst_ni && src_events_q == EW'(1));
  end

endmodule
