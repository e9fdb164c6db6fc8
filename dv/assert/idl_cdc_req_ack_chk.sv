// idl_cdc_req_ack_chk: bound checker of idl_cdc_req_ack (four-phase protocol phases).
// Source domain: src_req_i only while not busy; busy the cycle after a request; src_rsp_o
//   only while busy and one cycle wide; request level drops only after the acknowledge is
//   seen; src_rsp_data_o changes only at src_rsp_o. Destination domain: dst_rsp_i only
//   answering a delivered request; dst_req_o not while a request is pending or
//   acknowledged; dst_req_data_o stable while pending; acknowledge only falls once the
//   request has been seen low. Across the domains (counters of each side, compared in
//   simulation only): deliveries never exceed accepted requests, at most one in flight;
//   dst_req_o carries the accepted payload; one answer and one src_rsp_o per request, all
//   had while src_busy_o is low; src_rsp_o carries the answer's payload; dst_req_o within 2
//   destination edges of the request and src_rsp_o within 3 source edges of the answer.
module idl_cdc_req_ack_chk #(
  parameter int unsigned REQ_W = 1,  // request payload bits
  parameter int unsigned RSP_W = 1   // response payload bits
) (
  input logic             src_clk_i,       // source clock
  input logic             src_rst_ni,      // source reset
  input logic             src_req_i,       // request pulse
  input logic [REQ_W-1:0] src_req_data_i,  // request payload
  input logic             src_busy_o,      // busy
  input logic             src_rsp_o,       // response pulse
  input logic [RSP_W-1:0] src_rsp_data_o,  // response payload
  input logic             src_req_q,       // request level
  input logic             src_ack_sync,    // acknowledge seen in the source domain
  input logic             dst_clk_i,       // destination clock
  input logic             dst_rst_ni,      // destination reset
  input logic             dst_req_o,       // request pulse out
  input logic [REQ_W-1:0] dst_req_data_o,  // request payload out
  input logic             dst_rsp_i,       // response pulse in
  input logic [RSP_W-1:0] dst_rsp_data_i,  // response payload in
  input logic             dst_pend_q,      // request delivered, response outstanding
  input logic             dst_ack_q,       // acknowledge level
  input logic             dst_req_sync     // request seen in the destination domain
);

  int unsigned      acc_q;          // requests accepted (source domain)
  int unsigned      rsp_q;          // responses, pulses already ended (source domain)
  int unsigned      dlv_q;          // deliveries, pulses already ended (destination)
  int unsigned      ans_q;          // answers taken (destination)
  int unsigned      responses;      // responses, the current pulse included
  int unsigned      delivered;      // deliveries, the current pulse included
  logic [REQ_W-1:0] req_data_q;     // payload of the last accepted request
  logic [RSP_W-1:0] rsp_data_q;     // payload of the last answer
  int unsigned      dst_wait_q;     // destination edges out of reset, request not delivered
  int unsigned      dst_wait_id_q;  // the request they were counted for (its number)
  int unsigned      src_wait_q;     // source edges since the answer, no response yet

  assign responses = rsp_q + 32'(src_rsp_o);
  assign delivered = dlv_q + 32'(dst_req_o);

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      acc_q      <= 0;
      rsp_q      <= 0;
      src_wait_q <= 0;
    end else begin
      if (src_req_i && !src_busy_o) begin
        acc_q      <= acc_q + 1;
        req_data_q <= src_req_data_i;
      end
      if (src_rsp_o) rsp_q <= rsp_q + 1;
      src_wait_q <= (ans_q != responses) ? src_wait_q + 1 : 0;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dlv_q      <= 0;
      ans_q      <= 0;
      dst_wait_q <= 0;
    end else begin
      if (dst_req_o) dlv_q <= dlv_q + 1;
      if (dst_rsp_i) begin
        ans_q      <= ans_q + 1;
        rsp_data_q <= dst_rsp_data_i;
      end
      if (delivered == acc_q) begin
        dst_wait_q <= 0;
      end else if (dst_wait_id_q != acc_q) begin
        dst_wait_id_q <= acc_q;
        dst_wait_q    <= 1;
      end else begin
        dst_wait_q <= dst_wait_q + 1;
      end
    end
  end

  // A side reset alone while the other runs (not supported by the cell; the register bridge
  // recovers from it on its own) leaves the two sides' counts apart: the cross-domain checks
  // below are off from such a reset until both sides are in reset together again.
  logic src_rst_seen_q;  // src_rst_ni at the previous source edge
  logic dst_rst_seen_q;  // dst_rst_ni at the previous destination edge
  logic src_lone_q;      // the source entered reset while the destination ran
  logic dst_lone_q;      // the destination entered reset while the source ran
  logic lone_rst;

  always_ff @(posedge src_clk_i) begin
    src_rst_seen_q <= src_rst_ni;
    if (!src_rst_ni && !dst_rst_ni) begin
      src_lone_q <= 1'b0;
    end else if (src_rst_seen_q && !src_rst_ni && dst_rst_ni) begin
      src_lone_q <= 1'b1;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    dst_rst_seen_q <= dst_rst_ni;
    if (!src_rst_ni && !dst_rst_ni) begin
      dst_lone_q <= 1'b0;
    end else if (dst_rst_seen_q && !dst_rst_ni && src_rst_ni) begin
      dst_lone_q <= 1'b1;
    end
  end

  assign lone_rst = src_lone_q || dst_lone_q;

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_src_req_not_busy: assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    src_req_i |-> !src_busy_o)
    else $error("idl_cdc_req_ack_chk: src_req_i while src_busy_o");

  a_src_busy_after_req: assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    (src_req_i && !src_busy_o) |=> src_busy_o)
    else $error("idl_cdc_req_ack_chk: src_busy_o not high after src_req_i");

  a_src_rsp_while_busy: assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    src_rsp_o |-> src_busy_o)
    else $error("idl_cdc_req_ack_chk: src_rsp_o outside a handshake");

  a_src_rsp_single: assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    src_rsp_o |=> !src_rsp_o)
    else $error("idl_cdc_req_ack_chk: src_rsp_o high two cycles in a row");

  a_src_req_drop_after_ack: assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    $fell(src_req_q) |-> $past(src_ack_sync))
    else $error("idl_cdc_req_ack_chk: request dropped before the acknowledge");

  a_src_rsp_data_held: assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    !src_rsp_o |-> $stable(src_rsp_data_o))
    else $error("idl_cdc_req_ack_chk: src_rsp_data_o changed without src_rsp_o");

  a_dst_rsp_answers: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_rsp_i |-> (dst_pend_q || dst_req_o))
    else $error("idl_cdc_req_ack_chk: dst_rsp_i without a delivered request");

  a_dst_req_once: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_req_o |-> (!dst_pend_q && !dst_ack_q))
    else $error("idl_cdc_req_ack_chk: dst_req_o while a request is open");

  a_dst_data_stable: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_pend_q |-> $stable(dst_req_data_o))
    else $error("idl_cdc_req_ack_chk: dst_req_data_o changed while pending");

  a_dst_ack_fall: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    $fell(dst_ack_q) |-> !$past(dst_req_sync))
    else $error("idl_cdc_req_ack_chk: acknowledge fell while the request was high");

  a_in_flight: assert property (@(posedge dst_clk_i)
    disable iff (!dst_rst_ni || !src_rst_ni || lone_rst)
    delivered <= acc_q && acc_q <= delivered + 1 && ans_q <= delivered)
    else $error("idl_cdc_req_ack_chk: %0d requests accepted, %0d delivered", acc_q, delivered);

  a_req_data: assert property (@(posedge dst_clk_i)
    disable iff (!dst_rst_ni || !src_rst_ni || lone_rst)
    dst_req_o |-> dst_req_data_o == req_data_q)
    else $error("idl_cdc_req_ack_chk: dst_req_data_o is not the accepted payload");

  a_rsp_count: assert property (@(posedge src_clk_i)
    disable iff (!src_rst_ni || !dst_rst_ni || lone_rst)
    responses <= ans_q && acc_q <= responses + 1 && (src_busy_o || responses == acc_q))
    else $error("idl_cdc_req_ack_chk: %0d responses for %0d requests, %0d answers", responses,
                acc_q, ans_q);

  a_rsp_data: assert property (@(posedge src_clk_i)
    disable iff (!src_rst_ni || !dst_rst_ni || lone_rst)
    src_rsp_o |-> src_rsp_data_o == rsp_data_q)
    else $error("idl_cdc_req_ack_chk: src_rsp_data_o is not the answer's payload");

  a_dst_latency: assert property (@(posedge dst_clk_i)
    disable iff (!dst_rst_ni || !src_rst_ni || lone_rst)
    dst_wait_q <= 2)
    else $error("idl_cdc_req_ack_chk: request not delivered within 2 destination edges");

  a_rsp_latency: assert property (@(posedge src_clk_i)
    disable iff (!src_rst_ni || !dst_rst_ni || lone_rst)
    src_wait_q <= 3)
    else $error("idl_cdc_req_ack_chk: response not out within 3 source edges of the answer");
  // verilog_format: on

endmodule
