// bind_bte: binds the bus trace encoder's checker (bound by module name).
// Compilation-unit scope, no module: compile after rtl/bte/bte.f and
// dv/assert/idl_bte_chk.sv.

bind idl_bte idl_bte_chk #(
  .DICT_ENTRIES(DICT_ENTRIES)
) u_idl_bte_chk (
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
  .clk_en     (clk_en),
  .front_busy (front_busy),
  .buf_empty  (buf_empty),
  .buf_cnt    (u_buf.cnt_q),
  .buf_head_v (head_v),
  .buf_pop    (pop),
  .buf_wr     (u_buf.wr),
  .buf_restart(u_buf.restart),
  .buf_ovf    (ovf_open),
  .buf_n_ent  (u_buf.n_ent),
  .buf_free   (u_buf.free),
  .grp_a_len  (g_a.len),
  .grp_b_len  (g_b.len),
  .g_act      (g_act),
  .open_used  (u_msg.used_q),
  .st_now     (u_msg.st_now),
  .hv_aw      (u_coder.u_dict_aw.c2_hv_q),
  .hv_ar      (u_coder.u_dict_ar.c2_hv_q)
);
