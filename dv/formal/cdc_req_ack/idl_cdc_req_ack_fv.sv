// idl_cdc_req_ack_fv: formal harness and properties of idl_cdc_req_ack with two free clocks
//   (SymbiYosys multiclock, cdc_req_ack.sby).
// Environment: src_clk_i and dst_clk_i toggle freely and independently; src_req_i and both
//   payloads are free (a request while busy is ignored by the cell, so it is allowed); the
//   destination answers with dst_rsp_i only for a delivered request, in the cycle of
//   dst_req_o or later, once. Both resets are low at the start and each rises only after
//   both clocks have had RST_EDGES rising edges, then stays high. No metastability model.
// Properties (doc/common_cells.rst, idl_cdc_req_ack): requests delivered never exceed
//   requests accepted (src_req_i while not busy), at most one in flight; dst_req_o carries
//   the accepted payload, stable until the handshake completes; every accepted request gets
//   one answer and one src_rsp_o, and all have had it while src_busy_o is low; src_rsp_o carries the
//   payload given with dst_rsp_i and src_rsp_data_o holds it until the next response;
//   src_busy_o is high after an accepted request; dst_req_o comes within 2 destination edges
//   of the request and src_rsp_o within 3 source edges of the answer.
// Form: immediate assertions over registers of the harness, checked in every step of the
//   formal time base (multiclock). The harness relies on initial values of its own registers.
module idl_cdc_req_ack_fv #(
  parameter int unsigned REQ_W     = 2,  // request payload bits
  parameter int unsigned RSP_W     = 2,  // response payload bits
  parameter int unsigned RST_EDGES = 3   // edges of each clock with both resets low
) (
  // source domain
  input logic             src_clk_i,       // source clock (free)
  input logic             src_rst_ni,      // source reset (constrained below)
  input logic             src_req_i,       // request (free)
  input logic [REQ_W-1:0] src_req_data_i,  // request payload (free)
  // destination domain
  input logic             dst_clk_i,       // destination clock (free)
  input logic             dst_rst_ni,      // destination reset (constrained below)
  input logic             dst_rsp_i,       // answer (constrained below)
  input logic [RSP_W-1:0] dst_rsp_data_i   // response payload (free)
);

  localparam int unsigned EW = 3;  // event counters, compared modulo 2^EW (one in flight)

  logic             src_busy_o;
  logic             src_rsp_o;
  logic [RSP_W-1:0] src_rsp_data_o;
  logic             dst_req_o;
  logic [REQ_W-1:0] dst_req_data_o;

  idl_cdc_req_ack #(
    .REQ_W(REQ_W),
    .RSP_W(RSP_W)
  ) u_dut (
    .src_clk_i     (src_clk_i),
    .src_rst_ni    (src_rst_ni),
    .src_req_i     (src_req_i),
    .src_req_data_i(src_req_data_i),
    .src_busy_o    (src_busy_o),
    .src_rsp_o     (src_rsp_o),
    .src_rsp_data_o(src_rsp_data_o),
    .dst_clk_i     (dst_clk_i),
    .dst_rst_ni    (dst_rst_ni),
    .dst_req_o     (dst_req_o),
    .dst_req_data_o(dst_req_data_o),
    .dst_rsp_i     (dst_rsp_i),
    .dst_rsp_data_i(dst_rsp_data_i)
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

  // ---- destination answers only a delivered request ------------------------------------
  logic dst_open_q = 1'b0;  // a request delivered and not answered

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni || dst_rsp_i) begin
      dst_open_q <= 1'b0;
    end else if (dst_req_o) begin
      dst_open_q <= 1'b1;
    end
  end

  always_comb begin
    if (!rst_done) assume (!src_rst_ni && !dst_rst_ni);
    if (src_out_q) assume (src_rst_ni);
    if (dst_out_q) assume (dst_rst_ni);
    if (dst_rsp_i) assume (dst_rst_ni && (dst_open_q || dst_req_o));
  end

  // ---- events and payloads counted on each side ----------------------------------------
  logic [EW-1:0]    acc_q = '0;      // requests accepted
  logic [EW-1:0]    rsp_q = '0;      // responses, pulses already ended
  logic [EW-1:0]    dlv_q = '0;      // deliveries, pulses already ended
  logic [EW-1:0]    responses;       // responses, the current pulse included
  logic [EW-1:0]    delivered;       // deliveries, the current pulse included
  logic [REQ_W-1:0] req_data_q;      // payload of the last accepted request
  logic [RSP_W-1:0] rsp_data_q;      // payload of the last answer
  logic             rsp_seen_q = 1'b0;  // a response has arrived
  logic [RSP_W-1:0] rsp_held_q;      // src_rsp_data_o at the last response
  logic             accept_q = 1'b0; // a request accepted at the last source edge
  logic [EW-1:0]    ans_q = '0;      // answers (dst_rsp_i) taken
  logic [2:0]       dst_wait_q = '0;  // destination edges out of reset, request not delivered
  logic [EW-1:0]    dst_wait_id_q = '0;
  logic [2:0]       src_wait_q = '0;  // source edges since the answer, no response yet

  assign responses = rsp_q + EW'(src_rsp_o);
  assign delivered = dlv_q + EW'(dst_req_o);

  always_ff @(posedge src_clk_i) begin
    accept_q <= src_rst_ni && src_req_i && !src_busy_o;
    if (src_rst_ni && src_req_i && !src_busy_o) begin
      acc_q      <= acc_q + 1'b1;
      req_data_q <= src_req_data_i;
    end
    if (src_rst_ni && src_rsp_o) begin
      rsp_q      <= rsp_q + 1'b1;
      rsp_seen_q <= 1'b1;
      rsp_held_q <= src_rsp_data_o;
    end
    if (ans_q != responses) begin
      src_wait_q <= src_wait_q + 1'b1;
    end else begin
      src_wait_q <= '0;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_rst_ni && dst_req_o) dlv_q <= dlv_q + 1'b1;
    if (dst_rst_ni && dst_rsp_i) begin
      rsp_data_q <= dst_rsp_data_i;
      ans_q      <= ans_q + 1'b1;
    end
    if (delivered == acc_q) begin
      dst_wait_q <= '0;
    end else if (dst_wait_id_q != acc_q) begin
      dst_wait_id_q <= acc_q;
      dst_wait_q    <= 3'(dst_rst_ni);
    end else if (dst_rst_ni) begin
      dst_wait_q <= dst_wait_q + 1'b1;
    end
  end

  // ---- properties ----------------------------------------------------------------------
  always_comb begin
    if (rst_done) begin
      a_in_flight : assert (acc_q - delivered <= EW'(1));
      a_req_data : assert (acc_q == responses || dst_req_data_o == req_data_q);
      a_rsp_count : assert (acc_q - responses <= EW'(1) && ans_q - responses <= EW'(1));
      a_ans_count : assert (delivered - ans_q <= EW'(1));
      a_idle_done : assert (!src_rst_ni || src_busy_o || (responses == acc_q));
      a_rsp_data : assert (!src_rsp_o || src_rsp_data_o == rsp_data_q);
      a_rsp_held : assert (src_rsp_o || !rsp_seen_q || src_rsp_data_o == rsp_held_q);
      a_busy_after_req : assert (!accept_q || src_busy_o);
      a_dst_latency : assert (dst_wait_q <= 3'd2);
      a_rsp_latency : assert (src_wait_q <= 3'd3);
    end
  end

  // ---- covers --------------------------------------------------------------------------
  always_comb begin
    c_second : cover (rst_done && acc_q == EW'(2) && dst_req_o);
    c_same_cycle : cover (rst_done && dst_req_o && dst_rsp_i);
    c_dst_slow : cover (rst_done && dst_wait_q == 3'd2 && dst_req_o);
    c_rsp_slow : cover (rst_done && src_wait_q == 3'd3 && src_rsp_o);
  end

endmodule
