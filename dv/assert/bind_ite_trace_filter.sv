// bind_ite_trace_filter: binds the trace filter checker (idl_ite_trace_filter_chk) into the
// instruction trace encoder, reading its compare stage (u_fcmp: the filter registers and the
// sequencer state it compares with) and stage 1 (u_filter: the condition register, the
// entries written and its filter state). Compilation-unit scope, no module: compile after
// rtl/ite/ite.f and dv/assert/idl_ite_trace_filter_chk.sv.

bind idl_ite idl_ite_trace_filter_chk #(
  .RETIRE_WIDTH(RETIRE_WIDTH),
  .NW          (RETIRE_WIDTH + 1)
) u_idl_ite_trace_filter_chk (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .cfg_i    (u_fcmp.cfg_i),
  .seq_i    (u_fcmp.seq_i),
  .cv_valid (u_filter.cv_valid_i),
  .cv_pc    (u_filter.cv_pc_i),
  .cv_itype (u_filter.cv_itype_i),
  .cv_priv  (u_filter.cv_priv_i),
  .cv_cond  (u_filter.cv_cond_i),
  .cv_reason(u_filter.cv_reason_i),
  .cv_start (u_filter.cv_start_i),
  .cv_stop  (u_filter.cv_stop_i),
  .start_en (u_filter.start_en_i),
  .en_rise  (u_filter.en_rise),
  .slot_wr  (u_filter.slot_wr),
  .drop     (u_filter.cyc_drop),
  .wr_num   (u_filter.wr_num_o),
  .wr_entry (u_filter.wr_entry_o),
  .on_q     (u_filter.on_q),
  .ss_q     (u_filter.ss_q)
);
