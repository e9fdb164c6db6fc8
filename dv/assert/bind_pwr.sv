// bind_pwr: binds the checkers of the power and clock controller (by module name):
// idl_qch_chk to every idl_pwr_qch, idl_pwr_core_chk to every idl_pwr_core, idl_pwr_sys_chk
// to every idl_pwr_sys, and idl_pwr_chk to every idl_pwr, where it reads the sequencing of
// the trace part (u_trace) and the system part (u_sys). Compilation-unit scope, no module:
// compile after rtl/pwr/pwr.f and the checkers.

bind idl_pwr_qch idl_qch_chk u_idl_qch_chk (.*);

bind idl_pwr_core idl_pwr_core_chk #(.RETIRE_WIDTH(RETIRE_WIDTH)) u_idl_pwr_core_chk (.*);

bind idl_pwr_sys idl_pwr_sys_chk #(.NUM_CORES(NUM_CORES)) u_idl_pwr_sys_chk (.*);

bind idl_pwr idl_pwr_chk #(
  .NUM_CORES(NUM_CORES),
  .NUM_TAPS (NUM_TAPS)
) u_idl_pwr_chk (
  .trace_clk_i   (trace_clk_i),
  .trace_rst_ni  (trace_rst_ni),
  .flush_req_o   (flush_req_o),
  .pend_q        (u_trace.pend_q),
  .flushed       (u_trace.flushed),
  .done_q        (u_trace.done_q),
  .refl_q        (u_trace.refl_q),
  .funnel_empty  (funnel_empty_i),
  .funnel_tail   (funnel_tail_i),
  .funnel_usable (funnel_usable_i),
  .core_qaccept_no(core_qaccept_no),
  .core_q_off_o  (core_q_off_o),
  .core_idle_s   (u_trace.core_idle_s),
  .tap_idle_s    (u_trace.tap_idle_s),
  .sys_src_idle_s(u_trace.sys_src_idle_s),
  .ch_state      (u_trace.ch_state),
  .ch_accept     (u_trace.ch_accept),
  .ch_started    (u_trace.ch_started),
  .ch_stopped    (u_trace.ch_stopped),
  .grant_s       (u_trace.grant_s),
  .iso_core_ack  (u_trace.iso_core_ack),
  .gate_off_q    (u_trace.gate_off_q),
  .sys_stop_q    (u_trace.sys_stop_q),
  .sys_ack_s     (u_trace.sys_ack_s),
  .sys_gates_done(u_trace.sys_gates_done),
  .pwrup_s       (u_trace.pwrup_s),
  .pwrup_ack_q   (u_trace.pwrup_ack_q),
  .sys_clk_i     (sys_clk_i),
  .sys_rst_ni    (sys_rst_ni),
  .stop_s        (u_sys.stop_s),
  .sys_ack_q     (u_sys.sys_ack_q),
  .sys_en        (u_sys.sys_en),
  .axi_busy      (u_sys.axi_busy),
  .outst_q       (u_sys.outst_q),
  .apb_psel_i    (apb_psel_i),
  .m_awvalid_i   (m_awvalid_i),
  .m_awready_i   (m_awready_i),
  .m_wvalid_i    (m_wvalid_i),
  .m_bvalid_i    (m_bvalid_i),
  .m_bready_i    (m_bready_i)
);
