// bind_trace: binds the checkers of the packetizer, timestamp generator and link, the funnel's
// units, its flush protocol and its power-controller status to every instance (bound by
// module name).
// Compilation-unit scope, no module: compile it after the RTL and the dv/assert/idl_*_chk.sv
// checkers it names.

bind idl_pktz idl_pktz_chk #(
  .W(W)
) u_idl_pktz_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .msg_valid  (msg.valid),
  .msg_ready  (msg.ready),
  .msg_nbytes (msg.nbytes),
  .msg_payload(msg.payload),
  .msg_ts     (msg.ts),
  .msg_flush  (msg.flush),
  .out_valid  (out.valid),
  .out_ready  (out.ready),
  .out_data   (out.data),
  .out_nbytes (out.nbytes),
  .out_eop    (out.eop),
  .out_marker (out.marker),
  .fifo_free_i(fifo_free_i),
  .idle_o     (idle_o)
);

bind idl_ts_gen idl_ts_gen_chk u_idl_ts_gen_chk (.*);

bind idl_ts_link idl_ts_link_chk u_idl_ts_link_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .mode_q    (mode_q),
  .state_q   (state_q),
  .tx_act    (u_tx.act_q),
  .tx_bit    (u_tx.bit_q),
  .rx_in     (u_rx.in_q),
  .rx_bit    (u_rx.bit_q),
  .strobe_o  (strobe_o),
  .data_o    (data_o),
  .corr_vld_o(corr_vld_o),
  .corr_fwd_o(corr_fwd_o),
  .corr_amt_o(corr_amt_o)
);

bind idl_funnel_arb idl_funnel_arb_chk #(
  .NUM_CORES(NUM_CORES),
  .NUM_TAPS (NUM_TAPS),
  .W        (W)
) u_idl_funnel_arb_chk (.*);

bind idl_funnel_fmt idl_funnel_fmt_chk #(
  .NUM_CORES(NUM_CORES),
  .NUM_TAPS (NUM_TAPS),
  .W        (W)
) u_idl_funnel_fmt_chk (.*);

bind idl_funnel idl_funnel_flush_chk #(
  .NUM_CORES  (NUM_CORES),
  .NUM_TAPS   (NUM_TAPS),
  .SRC_PRESENT(SRC_PRESENT)
) u_idl_funnel_flush_chk (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .en              (en),
  .src_en          (src_en),
  .core_off        (pwr_core_off_i),
  .reg_req         (reg_flush_req),
  .reg_mask        (reg_flush_mask),
  .sink_req_i      (sink_flush_req_i),
  .sink_done_o     (sink_flush_done_o),
  .pwr_req_i       (pwr_flush_req_i),
  .pwr_done_o      (pwr_flush_done_o),
  .src_flush_req_o (src_flush_req_o),
  .src_flush_sync_o(src_flush_sync_o),
  .marker_done_i   (marker_done)
);

bind idl_funnel idl_funnel_pwr_chk #(
  .NUM_CORES  (NUM_CORES),
  .NUM_TAPS   (NUM_TAPS),
  .SRC_PRESENT(SRC_PRESENT)
) u_idl_funnel_pwr_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .in_valid   (in.valid),
  .in_ready   (in.ready),
  .in_marker  (in.marker),
  .en         (en),
  .src_en     (src_en),
  .flush_busy (flush_busy),
  .core_off   (pwr_core_off_i),
  .arb_locked (arb_locked),
  .fmt_valid  (fmt_valid),
  .fmt_empty  (fmt_empty),
  .fmt_part   (fmt_part),
  .out_valid  (out.valid),
  .empty_o    (empty_o),
  .pwr_empty_o(pwr_empty_o),
  .pwr_tail_o (pwr_tail_o),
  .pwr_usable_o(pwr_usable_o)
);
