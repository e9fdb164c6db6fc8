// idl_sys_src_chk: bound checker of idl_sys_src, through bind_trig.sv.
// Checks: the message link holds valid and every field stable until ready; a message has
//   at most four payload bytes and an empty one is a flush; the message offered is one-hot
//   among the head entry's remaining messages; the queue is written only when it has room
//   and never in a cycle whose events are dropped; flush.done pulses only while a flush
//   request is outstanding; a flush request is answered within FLUSH_BOUND cycles in which
//   the packetizer takes every message offered; the register bus acks only a request.
module idl_sys_src_chk
  import idl_pkg::*;
  import idl_sys_src_pkg::*;
#(
  parameter int unsigned NM = 12  // messages of one entry (SM_NUM)
) (
  input logic                   clk_i,        // system clock
  input logic                   rst_ni,       // reset
  input logic                   msg_valid,    // msg.valid
  input logic                   msg_ready,    // msg.ready
  input pkt_type_e              msg_mtype,    // msg.mtype
  input logic [MSG_LEN_W-1:0]   msg_nbytes,   // msg.nbytes
  input logic [MSG_BYTES*8-1:0] msg_payload,  // msg.payload
  input logic [TS_W-1:0]        msg_ts,       // msg.ts
  input logic                   msg_flush,    // msg.flush
  input logic                   flush_req,    // flush.req
  input logic                   flush_done,   // flush.done
  input logic                   reg_req,      // regs.req
  input logic                   reg_ack,      // regs.ack
  input logic [NM-1:0]          rem,          // remaining messages of the head entry
  input logic [NM-1:0]          pick,         // message offered
  input logic                   q_in_valid,   // queue write
  input logic                   q_in_ready,   // queue room
  input logic                   drop_now,     // this cycle's events are dropped
  input logic                   drop_q,       // dropping: the OVERFLOW entry is due
  input logic                   flush_pend_q  // a flush waits to be queued
);

  // Entries ahead of a flush: the full queue of SQ_DEPTH entries of up to NM messages each,
  // plus the flush's own entry; one message per cycle when the packetizer takes them.
  localparam int unsigned FLUSH_BOUND = (SQ_DEPTH + 2) * NM + 8;

  int unsigned fl_open_q;  // flush requests not yet answered
  int unsigned fl_wait_q;  // cycles waited since the last answer, while one is open
  logic        fl_new;     // a request that does not join one waiting to be queued

  assign fl_new = flush_req && !flush_pend_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fl_open_q <= 0;
      fl_wait_q <= 0;
    end else begin
      fl_open_q <= fl_open_q + 32'(fl_new) - 32'(flush_done && (fl_open_q != 0));
      if (flush_done || fl_open_q == 0) begin
        fl_wait_q <= 0;
      end else if (!(msg_valid && !msg_ready)) begin
        fl_wait_q <= fl_wait_q + 1;
      end
    end
  end

  // verilog_format: off
  a_msg_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (msg_valid && !msg_ready) |=> (msg_valid && $stable(msg_mtype) && $stable(msg_nbytes)
                                   && $stable(msg_payload) && $stable(msg_ts)
                                   && $stable(msg_flush)))
    else $error("idl_sys_src_chk: message withdrawn or changed before ready");

  a_msg_len: assert property (@(posedge clk_i) disable iff (!rst_ni)
    msg_valid |-> (msg_nbytes <= MSG_LEN_W'(STIM_BYTES)))
    else $error("idl_sys_src_chk: message longer than four bytes");

  a_msg_empty_is_flush: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (msg_valid && (msg_nbytes == '0)) |-> msg_flush)
    else $error("idl_sys_src_chk: empty message that is not a flush");

  a_pick_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    msg_valid |-> ($onehot(pick) && ((pick & ~rem) == '0)))
    else $error("idl_sys_src_chk: offered message not one of the remaining ones");

  a_queue_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    q_in_valid |-> q_in_ready)
    else $error("idl_sys_src_chk: queue written while full");

  a_drop_or_write: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (q_in_valid && drop_now) |-> drop_q)
    else $error("idl_sys_src_chk: an event entry written in a cycle whose events drop");

  a_done_needs_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_done |-> (fl_open_q != 0))
    else $error("idl_sys_src_chk: flush.done without a request");

  a_flush_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    fl_wait_q <= FLUSH_BOUND)
    else $error("idl_sys_src_chk: flush not answered within %0d cycles", FLUSH_BOUND);

  a_ack_only_on_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_ack |-> reg_req)
    else $error("idl_sys_src_chk: ack without a request");
  // verilog_format: on

endmodule
