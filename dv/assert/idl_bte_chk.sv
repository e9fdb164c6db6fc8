// idl_bte_chk: bound checker of idl_bte (unit top), connected through bind_bte.sv.
// Checks: the message link holds valid and every field stable until ready; a message has a
//   bus source's type and the payload length of that type (SYNC 1, OVERFLOW 2, MODE 1, BUS
//   1 to MSG_BYTES, or an empty flush-flagged BUS marker); flush.done pulses only while an
//   interface flush is outstanding; idle_o is low while a message is offered; the register
//   bus acks only a request, for one cycle. Buffer: the count never exceeds BUF_DEPTH, a pop
//   only with an entry offered, a restart cycle always fits, and nothing is written while an
//   overflow is open except the restart cycle. One-hot: both dictionary hit vectors and the
//   message builder's control step. Clock gate: open whenever the capture shows activity, an
//   action is pending or anything is buffered; the groups fit GRP_MAXB, the open message
//   MSG_BYTES.
module idl_bte_chk
  import idl_pkg::*;
  import idl_bte_pkg::*;
#(
  parameter int unsigned DICT_ENTRIES = 16  // dictionary entries
) (
  input logic                    clk_i,        // ungated system clock
  input logic                    rst_ni,       // reset
  input logic                    msg_valid,    // msg.valid
  input logic                    msg_ready,    // msg.ready
  input pkt_type_e               msg_mtype,    // msg.mtype
  input logic [MSG_LEN_W-1:0]    msg_nbytes,   // msg.nbytes
  input logic [MSG_BYTES*8-1:0]  msg_payload,  // msg.payload
  input logic [TS_W-1:0]         msg_ts,       // msg.ts
  input logic                    msg_flush,    // msg.flush
  input logic                    flush_req,    // flush.req
  input logic                    flush_done,   // flush.done
  input logic                    reg_req,      // regs.req
  input logic                    reg_ack,      // regs.ack
  input logic                    idle_o,       // idle output
  input logic                    clk_en,       // pipeline clock gate enable
  input logic                    front_busy,   // capture activity or pending action
  input logic                    buf_empty,    // entry buffer empty
  input logic [BUF_CNT_W-1:0]    buf_cnt,      // entry buffer count
  input logic                    buf_head_v,   // an entry is offered
  input logic                    buf_pop,      // the head entry is taken
  input logic                    buf_wr,       // a cycle is written
  input logic                    buf_restart,  // the offered cycle is the restart cycle
  input logic                    buf_ovf,      // overflow open
  input logic [BUF_CNT_W-1:0]    buf_n_ent,    // entries of the offered cycle
  input logic [BUF_CNT_W-1:0]    buf_free,     // free entries
  input logic [GLEN_W-1:0]       grp_a_len,    // group A length
  input logic [GLEN_W-1:0]       grp_b_len,    // group B length
  input logic                    g_act,        // group registers hold a cycle
  input logic [MSG_LEN_W-1:0]    open_used,    // bytes in the open message
  input logic [4:0]              st_now,       // control step of this cycle
  input logic [DICT_ENTRIES-1:0] hv_aw,        // AW dictionary hit vector (C2)
  input logic [DICT_ENTRIES-1:0] hv_ar         // AR dictionary hit vector (C2)
);

  int unsigned fl_open_q;  // interface flush requests not yet answered

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fl_open_q <= 0;
    end else begin
      fl_open_q <= fl_open_q + 32'(flush_req) - 32'(flush_done && (fl_open_q != 0));
    end
  end

  a_msg_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (msg_valid && !msg_ready) |=> (msg_valid && $stable(
    msg_mtype
  ) && $stable(
    msg_nbytes
  ) && $stable(
    msg_payload
  ) && $stable(
    msg_ts
  ) && $stable(
    msg_flush
  )))
  else $error("idl_bte_chk: message withdrawn or changed before ready");

  a_msg_type_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    msg_valid |-> (((msg_mtype == PKT_SYNC) && (msg_nbytes == MSG_LEN_W'(1))) ||
                   ((msg_mtype == PKT_MODE) && (msg_nbytes == MSG_LEN_W'(1))) ||
                   ((msg_mtype == PKT_OVERFLOW) && (msg_nbytes == MSG_LEN_W'(OVF_BYTES))) ||
                   ((msg_mtype == PKT_BUS) && (msg_nbytes <= MSG_LEN_W'(MSG_BYTES)) &&
                    ((msg_nbytes != '0) || msg_flush))))
  else $error("idl_bte_chk: message type or length not of a bus source");

  a_mode_msg_no_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (msg_valid && (msg_mtype == PKT_MODE)) |-> !msg_flush)
  else $error("idl_bte_chk: PKT_MODE flagged flush");

  a_flush_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_done |-> (fl_open_q != 0))
  else $error("idl_bte_chk: flush.done without an outstanding interface flush");

  a_flush_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_done |=> !flush_done)
  else $error("idl_bte_chk: flush.done longer than one cycle");

  a_idle_msg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_valid |-> !idle_o)
  else $error("idl_bte_chk: idle while a message is offered");

  a_reg_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_ack |-> (reg_req && $past(reg_req)))
  else $error("idl_bte_chk: register ack without a request");

  a_reg_ack_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_ack |=> !reg_ack)
  else $error("idl_bte_chk: register ack longer than one cycle");

  // ---- buffer ----------------------------------------------------------------------------
  a_buf_cnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_cnt <= BUF_CNT_W'(BUF_DEPTH))
  else $error("idl_bte_chk: entry buffer count beyond its depth");

  a_buf_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_pop |-> buf_head_v)
  else $error("idl_bte_chk: pop of an empty entry buffer");

  a_buf_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_wr |-> (buf_n_ent <= buf_free))
  else $error("idl_bte_chk: entries written beyond the free space");

  a_buf_restart_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_restart |-> buf_ovf && buf_wr)
  else $error("idl_bte_chk: restart cycle outside an overflow or dropped");

  a_buf_no_write_in_ovf :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (buf_ovf && buf_wr) |-> buf_restart)
  else $error("idl_bte_chk: cycle written while an overflow is open");

  a_grp_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    g_act |-> ((grp_a_len <= GLEN_W'(GRP_MAXB)) && (grp_b_len <= GLEN_W'(GRP_MAXB))))
  else $error("idl_bte_chk: group longer than GRP_MAXB");

  a_open_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_used <= MSG_LEN_W'(MSG_BYTES))
  else $error("idl_bte_chk: open message longer than MSG_BYTES");

  // ---- one-hot selects --------------------------------------------------------------------
  a_onehot_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hv_aw))
  else $error("idl_bte_chk: AW dictionary hit vector not one-hot");

  a_onehot_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hv_ar))
  else $error("idl_bte_chk: AR dictionary hit vector not one-hot");

  a_onehot_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(st_now))
  else $error("idl_bte_chk: more than one control step in a cycle");

  // ---- clock gate ------------------------------------------------------------------------
  a_gate_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (front_busy || !buf_empty || buf_ovf || msg_valid) |-> clk_en)
  else $error("idl_bte_chk: pipeline clock gated with activity, a pending action or data");

endmodule
