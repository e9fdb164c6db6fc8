// bind_common: binds a checker to every instance of each common cell (bound by module name).
// Compilation-unit scope, no module: compile this file after rtl/common/common.f and the
// dv/assert/idl_*_chk.sv checkers, in any testbench or lint run that wants the checks.

bind idl_sync_2ff idl_sync_2ff_chk #(
  .W(W)
) u_idl_sync_2ff_chk (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .d_i   (d_i),
  .q_o   (q_o)
);

bind idl_sync_pulse idl_sync_pulse_chk u_idl_sync_pulse_chk (
  .src_clk_i  (src_clk_i),
  .src_rst_ni (src_rst_ni),
  .src_pulse_i(src_pulse_i),
  .src_busy_o (src_busy_o),
  .dst_clk_i  (dst_clk_i),
  .dst_rst_ni (dst_rst_ni),
  .dst_pulse_o(dst_pulse_o)
);

bind idl_cdc_req_ack idl_cdc_req_ack_chk #(
  .REQ_W(REQ_W),
  .RSP_W(RSP_W)
) u_idl_cdc_req_ack_chk (
  .src_clk_i     (src_clk_i),
  .src_rst_ni    (src_rst_ni),
  .src_req_i     (src_req_i),
  .src_req_data_i(src_req_data_i),
  .src_busy_o    (src_busy_o),
  .src_rsp_o     (src_rsp_o),
  .src_rsp_data_o(src_rsp_data_o),
  .src_req_q     (src_req_q),
  .src_ack_sync  (src_ack_sync),
  .dst_clk_i     (dst_clk_i),
  .dst_rst_ni    (dst_rst_ni),
  .dst_req_o     (dst_req_o),
  .dst_req_data_o(dst_req_data_o),
  .dst_rsp_i     (dst_rsp_i),
  .dst_rsp_data_i(dst_rsp_data_i),
  .dst_pend_q    (dst_pend_q),
  .dst_ack_q     (dst_ack_q),
  .dst_req_sync  (dst_req_sync)
);

bind idl_sync_gray idl_sync_gray_chk #(
  .W(W)
) u_idl_sync_gray_chk (
  .src_clk_i (src_clk_i),
  .src_rst_ni(src_rst_ni),
  .src_bin_i (src_bin_i),
  .src_gray_q(src_gray_q)
);

bind idl_fifo_async idl_fifo_async_chk #(
  .W    (W),
  .DEPTH(DEPTH)
) u_idl_fifo_async_chk (
  .wr_clk_i  (wr_clk_i),
  .wr_rst_ni (wr_rst_ni),
  .wr_valid_i(wr_valid_i),
  .wr_ready_o(wr_ready_o),
  .wr_data_i (wr_data_i),
  .wr_count_o(wr_count_o),
  .wr_gray_q (wr_gray_q),
  .rd_clk_i  (rd_clk_i),
  .rd_rst_ni (rd_rst_ni),
  .rd_valid_o(rd_valid_o),
  .rd_ready_i(rd_ready_i),
  .rd_data_o (rd_data_o),
  .rd_count_o(rd_count_o),
  .rd_gray_q (rd_gray_q)
);

bind idl_fifo_sync idl_fifo_sync_chk #(
  .W    (W),
  .DEPTH(DEPTH)
) u_idl_fifo_sync_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .in_valid_i (in_valid_i),
  .in_ready_o (in_ready_o),
  .in_data_i  (in_data_i),
  .out_valid_o(out_valid_o),
  .out_ready_i(out_ready_i),
  .out_data_o (out_data_o),
  .count_o    (count_o),
  .wr_idx_q   (wr_idx_q),
  .rd_idx_q   (rd_idx_q)
);

bind idl_skid idl_skid_chk #(
  .W(W)
) u_idl_skid_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .in_valid_i (in_valid_i),
  .in_ready_o (in_ready_o),
  .in_data_i  (in_data_i),
  .out_valid_o(out_valid_o),
  .out_ready_i(out_ready_i),
  .out_data_o (out_data_o)
);

bind idl_rst_sync idl_rst_sync_chk u_idl_rst_sync_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .test_mode_i(test_mode_i),
  .rst_no     (rst_no)
);

bind idl_clk_gate idl_clk_gate_chk u_idl_clk_gate_chk (
  .clk_i    (clk_i),
  .en_i     (en_i),
  .scan_en_i(scan_en_i),
  .clk_o    (clk_o),
  .en_latch (en_latch)
);

bind idl_sram_sp idl_sram_sp_chk #(
  .W    (W),
  .DEPTH(DEPTH)
) u_idl_sram_sp_chk (
  .clk_i  (clk_i),
  .req_i  (req_i),
  .we_i   (we_i),
  .addr_i (addr_i),
  .rdata_o(rdata_o)
);

bind idl_rf_1r1w idl_rf_1r1w_chk #(
  .W    (W),
  .DEPTH(DEPTH)
) u_idl_rf_1r1w_chk (
  .wr_clk_i (wr_clk_i),
  .wr_en_i  (wr_en_i),
  .wr_addr_i(wr_addr_i),
  .rd_clk_i (rd_clk_i),
  .rd_en_i  (rd_en_i),
  .rd_addr_i(rd_addr_i),
  .rd_data_o(rd_data_o)
);
