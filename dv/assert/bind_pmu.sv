// bind_pmu: binds idl_pmu_chk to every instance of idl_pmu (by module name).
// Compilation-unit scope, no module: compile after rtl/pmu/pmu.f and
// dv/assert/idl_pmu_chk.sv. Internals are reached through u_regs, u_match and u_count.

bind idl_pmu idl_pmu_chk #(
  .HIST_BINS(HIST_BINS)
) u_idl_pmu_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .reg_req   (regs.req),
  .reg_ack   (regs.ack),
  .running   (running && niden_i),  // counting: running and not prohibited (doc/pmu.rst)
  .rd_done   (evt.rd_done_valid),
  .wr_done   (evt.wr_done_valid),
  .win_en    (win_en),
  .lat_ev_en (lat_ev_en),
  .s1_rd_bin (s1_rd_bin),
  .s1_wr_bin (s1_wr_bin),
  .s1_snap   (s1_snap),
  .s1_clr    (s1_clr),
  .s1_rd_occ (s1_rd_occ),
  .s1_wr_occ (s1_wr_occ),
  .rd_peak_q (u_count.rd_peak_q),
  .wr_peak_q (u_count.wr_peak_q),
  .snap_words(snap_words),
  .win_hit_o (win_hit_o),
  .lat_over_o(lat_over_o),
  .idle_o    (idle_o)
);
