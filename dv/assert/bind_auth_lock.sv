// bind_auth_lock: binds idl_auth_lock_chk (the concurrent twins of the proof in
// dv/formal/auth_lock) to idl_auth by module name: frame 11, the unit's ports and the ports of
// its SipHash unit u_sip. Compilation-unit scope, no module: compile after rtl/auth/auth.f and
// dv/assert/idl_auth_lock_chk.sv.

bind idl_auth idl_auth_lock_chk #(
  .DEVICE_ID(DEVICE_ID)
) u_idl_auth_lock_chk (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .req            (regs.req),
  .we             (regs.we),
  .addr           (regs.addr),
  .wdata          (regs.wdata),
  .wstrb          (regs.wstrb),
  .ack            (regs.ack),
  .rdata          (regs.rdata),
  .required_i     (required_i),
  .auth_key_i     (auth_key_i),
  .rng_valid_i    (rng_valid_i),
  .rng_ready_o    (rng_ready_o),
  .rng_data_i     (rng_data_i),
  .dap_level_o    (dap_level_o),
  .dap_policy_ro_o(dap_policy_ro_o),
  .start          (u_sip.start_i),
  .key_in         (u_sip.key_i),
  .m0             (u_sip.m0_i),
  .m1             (u_sip.m1_i),
  .done           (u_sip.done_o),
  .tag            (u_sip.tag_o)
);
