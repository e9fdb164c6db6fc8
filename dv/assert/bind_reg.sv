// bind_reg: binds a checker to every instance of each register-access module (by module
// name). Compilation-unit scope, no module: compile it after rtl/reg/reg.f and the
// dv/assert/idl_{apb_slave,reg_arb,reg_fabric,reg_bridge,id_regs}_chk.sv checkers.

bind idl_apb_slave idl_apb_slave_chk u_idl_apb_slave_chk (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .psel_i   (psel_i),
  .penable_i(penable_i),
  .pwrite_i (pwrite_i),
  .paddr_i  (paddr_i),
  .pwdata_i (pwdata_i),
  .pstrb_i  (pstrb_i),
  .prdata_o (prdata_o),
  .pready_o (pready_o),
  .pslverr_o(pslverr_o),
  .bus_req  (bus.req),
  .bus_we   (bus.we),
  .bus_addr (bus.addr),
  .bus_wdata(bus.wdata),
  .bus_wstrb(bus.wstrb),
  .bus_ack  (bus.ack)
);

bind idl_reg_arb idl_reg_arb_chk u_idl_reg_arb_chk (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .apb_req  (apb.req),
  .apb_we   (apb.we),
  .apb_addr (apb.addr),
  .apb_wdata(apb.wdata),
  .apb_wstrb(apb.wstrb),
  .apb_ack  (apb.ack),
  .apb_rdata(apb.rdata),
  .apb_err  (apb.err),
  .dap_req  (dap.req),
  .dap_we   (dap.we),
  .dap_addr (dap.addr),
  .dap_wdata(dap.wdata),
  .dap_wstrb(dap.wstrb),
  .dap_ack  (dap.ack),
  .dap_rdata(dap.rdata),
  .dap_err  (dap.err),
  .bus_req  (bus.req),
  .bus_we   (bus.we),
  .bus_addr (bus.addr),
  .bus_wdata(bus.wdata),
  .bus_wstrb(bus.wstrb),
  .bus_ack  (bus.ack),
  .bus_rdata(bus.rdata),
  .bus_err  (bus.err),
  .owner_q  (owner_q)
);

bind idl_reg_fabric idl_reg_fabric_chk #(
  .FRAME_PRESENT(FRAME_PRESENT)
) u_idl_reg_fabric_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .bus_req    (bus.req),
  .bus_we     (bus.we),
  .bus_addr   (bus.addr),
  .bus_wdata  (bus.wdata),
  .bus_wstrb  (bus.wstrb),
  .bus_ack    (bus.ack),
  .bus_rdata  (bus.rdata),
  .bus_err    (bus.err),
  .frm_req_o  (frm_req_o),
  .frm_we_o   (frm_we_o),
  .frm_addr_o (frm_addr_o),
  .frm_wdata_o(frm_wdata_o),
  .frm_wstrb_o(frm_wstrb_o),
  .frm_ack_i  (frm_ack_i),
  .frm_rdata_i(frm_rdata_i),
  .frm_err_i  (frm_err_i)
);

bind idl_reg_bridge idl_reg_bridge_chk u_idl_reg_bridge_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .up_req    (up.req),
  .up_ack    (up.ack),
  .up_err    (up.err),
  .timeout_i (timeout_i),
  .timeout_o (timeout_o),
  .issue     (issue),
  .reject    (reject),
  .complete  (complete),
  .src_busy  (src_busy),
  .dst_clk_i (dst_clk_i),
  .dst_rst_ni(dst_rst_ni),
  .dst_req   (dst_req),
  .dst_cancel(dst_cancel),
  .down_req  (down.req),
  .down_we   (down.we),
  .down_addr (down.addr),
  .down_wdata(down.wdata),
  .down_wstrb(down.wstrb),
  .down_ack  (down.ack)
);

bind idl_id_regs idl_id_regs_chk u_idl_id_regs_chk (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .regs_req        (regs.req),
  .regs_we         (regs.we),
  .regs_addr       (regs.addr),
  .regs_ack        (regs.ack),
  .regs_rdata      (regs.rdata),
  .regs_err        (regs.err),
  .evt_trigger_i   (evt_trigger_i),
  .evt_sink_i      (evt_sink_i),
  .err_bridge_i    (err_bridge_i),
  .err_msink_i     (err_msink_i),
  .err_tap_i       (err_tap_i),
  .err_dap_i       (err_dap_i),
  .err_msink_prot_i(err_msink_prot_i),
  .err_tslock_i    (err_tslock_i),
  .irq_trigger_o   (irq_trigger_o),
  .irq_sink_o      (irq_sink_o),
  .irq_error_o     (irq_error_o),
  .bridge_timeout_o(bridge_timeout_o),
  .irq_status_q    (irq_status_q),
  .irq_enable_q    (irq_enable_q),
  .err_status_q    (err_status_q),
  .tmo_q           (tmo_q)
);
