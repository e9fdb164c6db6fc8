// bind_tap: binds idl_axi_tracker_chk to every instance of idl_axi_tracker (by module name).
// Compilation-unit scope, no module: compile after rtl/tap/tap.f and
// dv/assert/idl_axi_tracker_chk.sv. Table internals are reached through the instances
// u_rd and u_wr; interface members are connected by name.

bind idl_axi_tracker idl_axi_tracker_chk #(
  .MAX_OUTSTANDING(MAX_OUTSTANDING),
  .W_EARLY        (W_EARLY)
) u_idl_axi_tracker_chk (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .en_i            (en_i),
  .rd_alloc_oh     (u_rd.alloc_oh),
  .rd_sel_d        (u_rd.s1_sel_d),
  .rd_sel_q        (u_rd.s1_sel_q),
  .rd_free_oh      (u_rd.free_oh),
  .rd_valid_q      (u_rd.valid_q),
  .rd_occ_q        (u_rd.occ_q),
  .wr_alloc_oh     (u_wr.alloc_oh),
  .wr_sel_d        (u_wr.s1_sel_d),
  .wr_sel_q        (u_wr.s1_sel_q),
  .wr_free_oh      (u_wr.free_oh),
  .wr_wait_hit     (u_wr.wait_hit),
  .wr_valid_q      (u_wr.valid_q),
  .wr_occ_q        (u_wr.occ_q),
  .wr_ecnt_q       (u_wr.ecnt_q),
  .wr_early_any    (u_wr.early_any),
  .wr_awwait_q     (u_wr.awwait_q),
  .rd_start_valid  (evt.rd_start_valid),
  .rd_start_tracked(evt.rd_start_tracked),
  .rd_done_valid   (evt.rd_done_valid),
  .rd_done_lat     (evt.rd_done_lat),
  .rd_orphan       (evt.rd_orphan),
  .rd_preen        (evt.rd_preen),
  .rd_occ          (evt.rd_occ),
  .wr_start_valid  (evt.wr_start_valid),
  .wr_start_tracked(evt.wr_start_tracked),
  .wr_done_valid   (evt.wr_done_valid),
  .wr_done_lat     (evt.wr_done_lat),
  .wr_done_early   (evt.wr_done_early),
  .wr_orphan       (evt.wr_orphan),
  .wr_preen        (evt.wr_preen),
  .wr_occ          (evt.wr_occ),
  .err_o           (err_o),
  .rd_own_q        (u_rd.s1_own_q),
  .wr_own_q        (u_wr.s1_own_q),
  .rd_start_idx    (evt.rd_start_idx),
  .rd_own          (evt.rd_own),
  .wr_start_idx    (evt.wr_start_idx),
  .wr_own          (evt.wr_own),
  .wr_aw_wait      (evt.wr_aw_wait),
  .wr_w_ahead      (evt.wr_w_ahead)
);
