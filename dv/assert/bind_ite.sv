// bind_ite: binds the instruction trace encoder's checkers (bound by module name).
// Compilation-unit scope, no module: compile after rtl/ite/ite.f and the dv/assert/idl_ite_*
// and idl_addr_comp_chk checkers.

bind idl_ite idl_ite_chk #(
  .RETIRE_WIDTH(RETIRE_WIDTH)
) u_idl_ite_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .msg_valid  (msg.valid),
  .msg_ready  (msg.ready),
  .msg_mtype  (msg.mtype),
  .msg_nbytes (msg.nbytes),
  .msg_payload(msg.payload),
  .msg_ts     (msg.ts),
  .msg_flush  (msg.flush),
  .flush_req  (flush.req),
  .flush_done (flush.done),
  .reg_req    (regs.req),
  .reg_ack    (regs.ack),
  .idle_o     (idle_o),
  .fl_dis     (reg_flush_dis),
  .fl_reg_wr  (reg_flush_wr),
  .fl_reg_done(reg_flush_done),
  .fl_busy    (u_regs.fl_busy),
  .clk_en     (clk_en)
);

bind idl_ite_filter idl_ite_filter_chk #(
  .RETIRE_WIDTH(RETIRE_WIDTH),
  .NW          (NW)
) u_idl_ite_filter_chk (.*);

bind idl_ite_recbuf idl_ite_recbuf_chk #(
  .NW   (NW),
  .DEPTH(DEPTH),
  .CNT_W(CNT_W)
) u_idl_ite_recbuf_chk (.*);

bind idl_addr_comp idl_addr_comp_chk #(.DICT_ENTRIES(DICT_ENTRIES)) u_idl_addr_comp_chk (.*);

bind idl_ite_enc idl_ite_enc_chk u_idl_ite_enc_chk (.*);
