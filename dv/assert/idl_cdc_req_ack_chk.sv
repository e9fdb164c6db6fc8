// idl_cdc_req_ack_chk: bound checker of idl_cdc_req_ack (four-phase protocol phases).
// Source domain: src_req_i only while not busy; busy the cycle after a request; src_rsp_o
//   only while busy and one cycle wide; request level drops only after the acknowledge is
//   seen; src_rsp_data_o changes only at src_rsp_o. Destination domain: dst_rsp_i only
//   answering a delivered request; dst_req_o not while a request is pending or
//   acknowledged; dst_req_data_o stable while pending; acknowledge only falls once the
//   request has been seen low.
module idl_cdc_req_ack_chk #(
  parameter int unsigned REQ_W = 1,  // request payload bits
  parameter int unsigned RSP_W = 1   // response payload bits
) (
  input logic             src_clk_i,       // source clock
  input logic             src_rst_ni,      // source reset
  input logic             src_req_i,       // request pulse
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
  input logic             dst_pend_q,      // request delivered, response outstanding
  input logic             dst_ack_q,       // acknowledge level
  input logic             dst_req_sync     // request seen in the destination domain
);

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
  // verilog_format: on

endmodule
