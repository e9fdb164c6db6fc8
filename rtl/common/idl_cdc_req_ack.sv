// idl_cdc_req_ack: four-phase request/acknowledge crossing with request and response payload.
// Function: src_req_i captures src_req_data_i and raises the request level; the destination
//   sees it through idl_sync_2ff and pulses dst_req_o once; dst_rsp_i captures dst_rsp_data_i
//   and raises the acknowledge level; the source sees it, captures the response into
//   src_rsp_data_o, pulses src_rsp_o and drops the request; the destination drops the
//   acknowledge once it sees the request low; src_busy_o falls when the source sees it low.
// Latency: dst_req_o 2 to 3 dst cycles after src_req_i; src_rsp_o 3 to 4 src cycles after
//   dst_rsp_i; src_busy_o low about 3 cycles of each clock later.
// Handshakes: src_req_i only while src_busy_o is low. dst_rsp_i once per dst_req_o, in the
//   same cycle or later. dst_req_data_o is stable from dst_req_o until src_busy_o falls;
//   src_rsp_data_o is valid at src_rsp_o and held until the next response.
// Payloads: both cross without synchronizers; each is held in a register of its sending
//   domain from before its level rises until after the other side has sampled it (SDC:
//   max-delay on the payload nets below the synchronizer latency, see doc/common_cells.rst).
// A destination whose clock stops leaves src_busy_o high; the handshake resumes unchanged
//   when the clock returns. Both resets must assert together; deassertion order is free.
module idl_cdc_req_ack #(
  parameter int unsigned REQ_W = 1,  // request payload bits
  parameter int unsigned RSP_W = 1   // response payload bits
) (
  // source domain
  input  logic             src_clk_i,       // source clock
  input  logic             src_rst_ni,      // source synchronous reset, active low
  input  logic             src_req_i,       // start a transfer (pulse, only while not busy)
  input  logic [REQ_W-1:0] src_req_data_i,  // request payload, captured at src_req_i
  output logic             src_busy_o,      // four-phase cycle in progress
  output logic             src_rsp_o,       // response arrived (pulse)
  output logic [RSP_W-1:0] src_rsp_data_o,  // response payload, held until the next one
  // destination domain
  input  logic             dst_clk_i,       // destination clock
  input  logic             dst_rst_ni,      // destination synchronous reset, active low
  output logic             dst_req_o,       // request arrived (pulse)
  output logic [REQ_W-1:0] dst_req_data_o,  // request payload, stable until completion
  input  logic             dst_rsp_i,       // answer to dst_req_o (pulse)
  input  logic [RSP_W-1:0] dst_rsp_data_i   // response payload, sampled at dst_rsp_i
);

  // source domain state
  logic             src_req_q;       // request level
  logic             src_req_d;
  logic [REQ_W-1:0] src_req_data_q;  // request payload register
  logic             src_ack_sync;    // acknowledge level seen in the source domain
  logic             src_take;        // accept a new request
  logic             src_done;        // acknowledge seen while the request is high
  logic             src_rsp_q;       // response pulse register
  logic [RSP_W-1:0] src_rsp_data_q;  // response payload register
  // destination domain state
  logic             dst_req_sync;    // request level seen in the destination domain
  logic             dst_pend_q;      // request delivered, response outstanding
  logic             dst_pend_d;
  logic             dst_ack_q;       // acknowledge level
  logic             dst_ack_d;
  logic             dst_fire;        // deliver the request this cycle
  logic             dst_take_rsp;    // accept the response this cycle
  logic [RSP_W-1:0] dst_rsp_data_q;  // response payload register

  if (REQ_W < 1 || RSP_W < 1) begin : g_param_check
    $error("idl_cdc_req_ack: REQ_W and RSP_W must be at least 1");
  end

  // ---- source domain -------------------------------------------------------------------
  assign src_busy_o = src_req_q | src_ack_sync;
  assign src_take   = src_req_i & ~src_busy_o;
  assign src_done   = src_req_q & src_ack_sync;

  always_comb begin
    src_req_d = src_req_q;
    if (src_take) begin
      src_req_d = 1'b1;
    end else if (src_done) begin
      src_req_d = 1'b0;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
      src_rsp_q <= 1'b0;
    end else begin
      src_req_q <= src_req_d;
      src_rsp_q <= src_done;
    end
  end

  // Payload registers: enables only, no reset needed (datapath).
  always_ff @(posedge src_clk_i) begin
    if (src_take) begin
      src_req_data_q <= src_req_data_i;
    end
  end

  // The destination holds dst_rsp_data_q from before the acknowledge rises until the next
  // response, which needs a new request: it is stable when src_done samples it.
  always_ff @(posedge src_clk_i) begin
    if (src_done) begin
      src_rsp_data_q <= dst_rsp_data_q;
    end
  end

  assign src_rsp_o      = src_rsp_q;
  assign src_rsp_data_o = src_rsp_data_q;

  idl_sync_2ff #(
    .W(1)
  ) u_sync_ack (
    .clk_i (src_clk_i),
    .rst_ni(src_rst_ni),
    .d_i   (dst_ack_q),
    .q_o   (src_ack_sync)
  );

  // ---- destination domain --------------------------------------------------------------
  idl_sync_2ff #(
    .W(1)
  ) u_sync_req (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_ni),
    .d_i   (src_req_q),
    .q_o   (dst_req_sync)
  );

  assign dst_fire     = dst_req_sync & ~dst_pend_q & ~dst_ack_q;
  assign dst_take_rsp = dst_rsp_i & (dst_pend_q | dst_fire);

  always_comb begin
    dst_pend_d = dst_pend_q;
    if (dst_take_rsp) begin
      dst_pend_d = 1'b0;
    end else if (dst_fire) begin
      dst_pend_d = 1'b1;
    end
  end

  // The acknowledge falls only after the request has been seen low (return to zero).
  always_comb begin
    dst_ack_d = dst_ack_q;
    if (dst_take_rsp) begin
      dst_ack_d = 1'b1;
    end else if (dst_ack_q && !dst_req_sync) begin
      dst_ack_d = 1'b0;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_pend_q <= 1'b0;
      dst_ack_q  <= 1'b0;
    end else begin
      dst_pend_q <= dst_pend_d;
      dst_ack_q  <= dst_ack_d;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_take_rsp) begin
      dst_rsp_data_q <= dst_rsp_data_i;
    end
  end

  assign dst_req_o      = dst_fire;
  assign dst_req_data_o = src_req_data_q;

endmodule
