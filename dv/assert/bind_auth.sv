// bind_auth: binds idl_auth_chk to idl_auth and idl_dap_lock_chk to idl_dap (by module
// name). Compilation-unit scope, no module: compile after rtl/auth/auth.f,
// rtl/jtag/jtag.f, dv/assert/idl_auth_chk.sv and dv/assert/idl_dap_lock_chk.sv.

bind idl_auth idl_auth_chk #(
  .DEVICE_ID(DEVICE_ID)
) u_idl_auth_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .state_q    (state_q),
  .level_q    (level_q),
  .cmd_level  (cmd_level),
  .dap_level_o(dap_level_o),
  .required_i (required_i),
  .submit_ok  (submit_ok),
  .chal_ok    (chal_ok),
  .cmd_relock (cmd_relock),
  .outcome    (outcome),
  .mism_q     (mism_q),
  .resp       (resp),
  .nonce_q    (nonce_q),
  .nonce_rd   (nonce_rd),
  .auth_key_i (auth_key_i),
  .rng_valid_i(rng_valid_i),
  .rng_ready_o(rng_ready_o),
  .take_ok    (take_ok),
  .lk_q       (lk_q),
  .fail_now   (fail_now),
  .lk_arm_q   (lk_arm_q),
  .lk_delay_q (lk_delay_q)
);

bind idl_dap idl_dap_lock_chk u_idl_dap_lock_chk (
  .sys_clk_i      (sys_clk_i),
  .sys_rst_ni     (sys_rst_ni),
  .dap_level_i    (dap_level_i),
  .dap_policy_ro_i(dap_policy_ro_i),
  .dst_req        (dst_req),
  .locked_q       (locked_q),
  .bus_req        (bus.req),
  .bus_we         (bus.we),
  .bus_addr       (bus.addr)
);
