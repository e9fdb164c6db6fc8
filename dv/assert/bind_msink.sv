// bind_msink: binds idl_repl_chk and idl_sink_mem_chk to every instance of idl_repl and
// idl_sink_mem (by module name). Compilation-unit scope, no module: compile after
// rtl/msink/msink.f and the two checkers. Interface members are connected by name; the
// buffer counts are reached inside the memory sink's buffer instance.

bind idl_repl idl_repl_chk #(
  .W(W)
) u_idl_repl_chk (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .in_valid         (in.valid[0]),
  .in_ready         (in.ready[0]),
  .in_data          (in.data[0]),
  .o_valid          (o_valid),
  .o_ready          (o_ready),
  .o_data           (o_data),
  .o_nbytes         (o_nbytes),
  .o_eop            (o_eop),
  .o_marker         (o_marker),
  .en_eff           (en_eff),
  .f_word           (f_word),
  .f_omit           (f_omit),
  .filter           (filter_i),
  .fun_flush_req_o  (fun_flush_req_o),
  .fun_flush_done_i (fun_flush_done_i),
  .sram_flush_done_o(sram_flush_done_o),
  .marker_pend_q    (marker_pend_q)
);

bind idl_sink_mem idl_sink_mem_chk #(
  .AXI_ID(AXI_ID)
) u_idl_sink_mem_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .awvalid    (m_axi.awvalid),
  .awready    (m_axi.awready),
  .awid       (m_axi.awid),
  .awaddr     (m_axi.awaddr),
  .awlen      (m_axi.awlen),
  .awsize     (m_axi.awsize),
  .awburst    (m_axi.awburst),
  .awlock     (m_axi.awlock),
  .wvalid     (m_axi.wvalid),
  .wready     (m_axi.wready),
  .wdata      (m_axi.wdata),
  .wstrb      (m_axi.wstrb),
  .wlast      (m_axi.wlast),
  .bvalid     (m_axi.bvalid),
  .bid        (m_axi.bid),
  .bready     (m_axi.bready),
  .bresp      (m_axi.bresp),
  .arvalid    (m_axi.arvalid),
  .rready     (m_axi.rready),
  .issue      (issue),
  .halt       (halt),
  .outstanding(outstanding),
  .queue_room (u_axi.wq_in_ready && u_axi.bq_in_ready),
  .start      (start_ok_q),
  .axi_busy   (axi_busy),
  .issue_nbeats(desc_head.nbeats),
  .issue_half (desc_head.half),
  .beat_valid (beat_valid),
  .beat_data  (beat_rdata),
  .beat_pop   (beat_pop),
  .beat_wr    (beat_wr),
  .buf_room   (buf_room),
  .desc_push  (desc_push),
  .desc_room  (desc_room),
  .buf_count  (u_buf.count_q),
  .desc_count (u_buf.desc_cnt_q),
  .outq_count (u_buf.outq_cnt_q),
  .in_valid   (in.valid[0]),
  .in_ready   (in.ready[0]),
  .capture    (capture),
  .ended      (ended),
  .marker_out (marker_out),
  .flush_req_o(flush_req_o),
  .err_o      (err_o),
  .prot_err_o (prot_err_o),
  .prot_err_q (u_regs.prot_err_q),
  .regs_req   (regs.req),
  .regs_ack   (regs.ack)
);
