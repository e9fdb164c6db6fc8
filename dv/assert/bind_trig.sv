// bind_trig: binds the checkers of the trigger unit and the system message source (bound by
// module name). Compilation-unit scope, no module: compile after rtl/trig/trig.f,
// rtl/syssrc/syssrc.f, dv/assert/idl_trig_chk.sv and dv/assert/idl_sys_src_chk.sv.

bind idl_trig idl_trig_chk #(
  .NC(NC),
  .RW(RW)
) u_idl_trig_chk (
  .sys_clk_i (sys_clk_i),
  .sys_rst_ni(sys_rst_ni),
  .reg_req   (regs.req),
  .reg_ack   (regs.ack),
  .cmp_en    (cmp_en),
  .cmp_active(cmp_active),
  .cmp_src   (cmp_src),
  .cmp_idx   (cmp_idx),
  .cmp_cfg   (cmp_cfg),
  .sel_core_d(sel_core_d),
  .sel_sys   (sel_sys),
  .hits      (hits),
  .arm       (arm),
  .armed     (armed),
  .state     (state),
  .trig_o    (trig_o),
  .sink_send (sink_send),
  .sink_busy (sink_busy)
);

bind idl_sys_src idl_sys_src_chk #(
  .NM(idl_sys_src_pkg::SM_NUM)
) u_idl_sys_src_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .msg_valid   (msg.valid),
  .msg_ready   (msg.ready),
  .msg_mtype   (msg.mtype),
  .msg_nbytes  (msg.nbytes),
  .msg_payload (msg.payload),
  .msg_ts      (msg.ts),
  .msg_flush   (msg.flush),
  .flush_req   (flush.req),
  .flush_done  (flush.done),
  .reg_req     (regs.req),
  .reg_ack     (regs.ack),
  .rem         (rem),
  .pick        (pick),
  .q_in_valid  (q_in_valid),
  .q_in_ready  (q_in_ready),
  .drop_now    (drop_now),
  .drop_q      (drop_q),
  .flush_pend_q(flush_pend_q)
);
