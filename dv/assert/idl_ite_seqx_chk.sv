// idl_ite_seqx_chk: bound checker of idl_ite_seqx (the sequencer state's crossing into a core
//   domain). The four-phase protocol of the cell itself is checked by idl_cdc_req_ack_chk.
// Checks, system side: a transfer starts only while the cell is free, and always when it is
//   free and the state differs from the one last sent; sent_q changes only at a transfer
//   start, to the state sent, and holds while the cell is busy. Core side: the request is
//   answered in the cycle it arrives; seq_q changes only at an arrival and then takes the
//   payload, which is the state the system side last sent (sent_q holds while busy, so the
//   comparison across the domains is exact in simulation).
module idl_ite_seqx_chk
  import idl_ite_pkg::*;
(
  input logic                   sys_clk_i,   // system clock
  input logic                   sys_rst_ni,  // system reset
  input logic [SEQ_STATE_W-1:0] state_i,     // sequencer state
  input logic [SEQ_STATE_W-1:0] sent_q,      // state last sent
  input logic                   src_req,     // transfer start
  input logic                   src_busy,    // the cell is busy
  input logic                   clk_i,       // core clock
  input logic                   rst_ni,      // core reset
  input logic                   dst_req,     // arrival pulse
  input logic [SEQ_STATE_W-1:0] dst_data,    // arrived state
  input logic [SEQ_STATE_W-1:0] seq_q        // core-domain state
);

  a_req_free :
  assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni) src_req |-> !src_busy)
  else $error("idl_ite_seqx_chk: transfer started while the crossing is busy");

  a_req_due :
  assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    (!src_busy && (state_i != sent_q)) |-> src_req)
  else $error("idl_ite_seqx_chk: a changed state was not sent with the crossing free");

  a_sent_load :
  assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni) src_req |=> (sent_q == $past(
    state_i
  )))
  else $error("idl_ite_seqx_chk: sent_q does not hold the state sent");

  a_sent_hold :
  assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni) !src_req |=> $stable(sent_q))
  else $error("idl_ite_seqx_chk: sent_q changed without a transfer");

  a_seq_only_at_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dst_req |=> $stable(seq_q))
  else $error("idl_ite_seqx_chk: seq_q changed without an arrival");

  a_seq_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dst_req |=> (seq_q == $past(dst_data)))
  else $error("idl_ite_seqx_chk: seq_q does not take the arrived state");

  a_seq_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dst_req |-> (dst_data == sent_q))
  else $error("idl_ite_seqx_chk: arrived state differs from the state sent");

endmodule
