// bind_jtag: binds idl_jtag_chk to every instance of idl_dap (by module name); the TAP's
// state and TDO enable are reached inside its u_tap instance. Compilation-unit scope, no
// module: compile after rtl/jtag/jtag.f and dv/assert/idl_jtag_chk.sv.

bind idl_dap idl_jtag_chk u_idl_jtag_chk (
  .tck_i     (tck_i),
  .tck_rst_ni(tck_rst_ni),
  .tms_i     (tms_i),
  .state_q   (u_tap.state_q),
  .tdo_oe_o  (tdo_oe_o),
  .issue     (issue),
  .pend_q    (pend_q),
  .sent_q    (sent_q),
  .err_q     (err_q),
  .src_req   (src_req),
  .src_busy  (src_busy),
  .sys_clk_i (sys_clk_i),
  .sys_rst_ni(sys_rst_ni),
  .dap_en_i  (dap_en_i),
  .dst_req   (dst_req),
  .dst_rsp   (dst_rsp),
  .refuse_q  (refuse_q),
  .locked_q  (locked_q),
  .allow     (allow),
  .bus_req   (bus.req),
  .bus_we    (bus.we),
  .bus_addr  (bus.addr),
  .bus_wdata (bus.wdata),
  .bus_ack   (bus.ack)
);
