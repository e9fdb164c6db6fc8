// bind_tport: binds idl_tport_chk to every instance of idl_tport_tx (by module name).
// Compilation-unit scope, no module: compile after rtl/tport/tport.f and the checker.

bind idl_tport_tx idl_tport_chk #(
  .W       (W),
  .TP_MAX_W(TP_MAX_W)
) u_idl_tport_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .en_i        (en_i),
  .cfg_ctl_i   (cfg_ctl_i),
  .cfg_pat_en_i(cfg_pat_en_i),
  .cfg_width_i (cfg_width_i),
  .rd_valid_i  (rd_valid_i),
  .rd_ready_o  (rd_ready_o),
  .rd_marker_i (rd_marker_i),
  .slot        (slot),
  .choice      (choice),
  .pat_busy_q  (pat_busy_q),
  .stopped_q   (stopped_q),
  .cnt_q       (cnt_q),
  .item_q      (item_q),
  .data_rise_o (data_rise_o),
  .data_fall_o (data_fall_o),
  .ctl_rise_o  (ctl_rise_o),
  .ctl_fall_o  (ctl_fall_o),
  .clk_en_o    (clk_en_o),
  .st_bytes_o  (st_bytes_o)
);
