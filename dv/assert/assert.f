// Bound checkers of the RTL (checker modules, then their bind files), for the top-level benches
// tb_dts and tb_tslink: one list, so that a checker added to the design reaches both.
dv/assert/idl_addr_comp_chk.sv
dv/assert/idl_apb_slave_chk.sv
dv/assert/idl_cdc_req_ack_chk.sv
dv/assert/idl_clk_gate_chk.sv
dv/assert/idl_fifo_async_chk.sv
dv/assert/idl_fifo_sync_chk.sv
dv/assert/idl_funnel_arb_chk.sv
dv/assert/idl_funnel_flush_chk.sv
dv/assert/idl_funnel_pwr_chk.sv
dv/assert/idl_funnel_fmt_chk.sv
dv/assert/idl_id_regs_chk.sv
dv/assert/idl_ite_chk.sv
dv/assert/idl_ite_enc_chk.sv
dv/assert/idl_ite_filter_chk.sv
dv/assert/idl_ite_recbuf_chk.sv
dv/assert/idl_pktz_chk.sv
dv/assert/idl_reg_arb_chk.sv
dv/assert/idl_reg_bridge_chk.sv
dv/assert/idl_reg_fabric_chk.sv
dv/assert/idl_rf_1r1w_chk.sv
dv/assert/idl_rst_sync_chk.sv
dv/assert/idl_sink_sram_chk.sv
dv/assert/idl_skid_chk.sv
dv/assert/idl_sram_sp_chk.sv
dv/assert/idl_sync_2ff_chk.sv
dv/assert/idl_sync_gray_chk.sv
dv/assert/idl_sync_pulse_chk.sv
dv/assert/idl_ts_gen_chk.sv
dv/assert/idl_ts_link_chk.sv
dv/assert/idl_repl_chk.sv
dv/assert/idl_tport_chk.sv
dv/assert/idl_sink_mem_chk.sv
dv/assert/idl_m_axi_chk.sv
dv/assert/idl_trig_chk.sv
dv/assert/idl_sys_src_chk.sv
dv/assert/idl_axi_tap_chk.sv
dv/assert/idl_axi_tracker_chk.sv
dv/assert/idl_bte_chk.sv
dv/assert/idl_pmu_chk.sv
dv/assert/idl_jtag_chk.sv
dv/assert/idl_auth_chk.sv
dv/assert/idl_auth_lock_chk.sv
dv/assert/idl_dap_lock_chk.sv
dv/assert/idl_ctm_chk.sv
dv/assert/idl_runctl_chk.sv
dv/assert/qch_rules_chk.sv
dv/assert/idl_qch_chk.sv
dv/assert/idl_pwr_chk.sv
dv/assert/idl_pwr_core_chk.sv
dv/assert/idl_pwr_sys_chk.sv
dv/assert/bind_common.sv
dv/assert/bind_ite.sv
dv/assert/bind_bte.sv
dv/assert/bind_reg.sv
dv/assert/bind_sink.sv
dv/assert/bind_trace.sv
dv/assert/bind_msink.sv
dv/assert/bind_tport.sv
dv/assert/bind_trig.sv
dv/assert/bind_tap.sv
dv/assert/bind_pmu.sv
dv/assert/bind_jtag.sv
dv/assert/bind_auth.sv
dv/assert/bind_auth_lock.sv
dv/assert/bind_ctm.sv
dv/assert/bind_pwr.sv
dv/assert/idl_ite_seqx_chk.sv
dv/assert/bind_ite_seqx.sv
dv/assert/idl_ite_trace_filter_chk.sv
dv/assert/bind_ite_trace_filter.sv
