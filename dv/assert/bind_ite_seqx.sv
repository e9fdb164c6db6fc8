// bind_ite_seqx: binds the checker of the sequencer state's crossing into each core domain
// (idl_ite_seqx, in idl_core_dom). Compilation-unit scope, no module.

bind idl_ite_seqx idl_ite_seqx_chk u_idl_ite_seqx_chk (
  .sys_clk_i (sys_clk_i),
  .sys_rst_ni(sys_rst_ni),
  .state_i   (state_i),
  .sent_q    (sent_q),
  .src_req   (src_req),
  .src_busy  (src_busy),
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .dst_req   (dst_req),
  .dst_data  (dst_data),
  .seq_q     (seq_q)
);
