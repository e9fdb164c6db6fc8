// bind_ctm: binds the checkers of the cross-trigger hub and the per-core run control (bound
// by module name). Compilation-unit scope, no module: compile after rtl/ctm/ctm.f,
// dv/assert/idl_ctm_chk.sv and dv/assert/idl_runctl_chk.sv.

bind idl_ctm idl_ctm_chk #(
  .NC(NC)
) u_idl_ctm_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .reg_req       (regs.req),
  .reg_ack       (regs.ack),
  .pwr_q_req_i   (pwr_q_req_i),
  .pwr_q_active_i(pwr_q_active_i),
  .grant_q       (grant_q),
  .deny_q        (deny_q),
  .wake_o        (wake_o),
  .busy_now      (busy_now),
  .rc_busy       (rc_busy),
  .busy_o        (busy_o),
  .cmd_valid_o   (cmd_valid_o),
  .cmd_o         (cmd_o),
  .cmd_busy_i    (cmd_busy_i),
  .halt_pend_q   (halt_pend_q),
  .res_pend_q    (res_pend_q),
  .step_pend_q   (step_pend_q),
  .same_h        (same_h),
  .same_r        (same_r),
  .dbgen         (dbgen)
);

bind idl_runctl idl_runctl_chk u_idl_runctl_chk (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .rc_halt_req_o  (rc_halt_req_o),
  .rc_halted_i    (rc_halted_i),
  .rc_resume_req_o(rc_resume_req_o),
  .rc_running_i   (rc_running_i),
  .rc_step_o      (rc_step_o),
  .state_q        (state_q),
  .dbgen          (dbgen),
  .step_q         (step_q),
  .step_ret_q     (step_ret_q),
  .ev_send        (ev_send),
  .ev_busy        (ev_busy),
  .sys_clk_i      (sys_clk_i),
  .sys_rst_ni     (sys_rst_ni),
  .cmd_valid_i    (cmd_valid_i),
  .cmd_i          (cmd_i),
  .cmd_busy_o     (cmd_busy_o)
);
