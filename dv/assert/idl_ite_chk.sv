// idl_ite_chk: bound checker of idl_ite (unit top), connected through bind_ite.sv.
// Checks: the message link holds valid and every field stable until ready; a message has
//   at most MSG_BYTES payload bytes, and an empty one is a flush marker; flush.done pulses
//   only while a flush requested on the interface is outstanding, and never twice without a
//   new request; idle_o is low while a message is offered; the register bus acks only a
//   request, for one cycle. Register flushes (ITE_FLUSH, clearing EN): the pipeline clock
//   runs while one is in progress; ITE_FLUSH[0] reads 1 from the cycle after the request of
//   a disable and falls only after a completion; the flush entry of a disable is written
//   within DIS_BOUND cycles in which the message link is not held by the packetizer.
module idl_ite_chk
  import idl_pkg::*;
#(
  parameter int unsigned RETIRE_WIDTH = 2  // slots per cycle
) (
  input logic                   clk_i,        // ungated core clock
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
  input logic                   idle_o,       // idle output
  input logic                   fl_dis,       // pulse: EN cleared, flush with SYNC requested
  input logic                   fl_reg_wr,    // pulse: a register flush entry was written
  input logic                   fl_reg_done,  // pulse: a register flush completed
  input logic                   fl_busy,      // ITE_FLUSH[0] as read
  input logic                   clk_en        // pipeline clock gate enable
);

  // Entries held ahead of the flush of a disable, in the worst case: the OVERFLOW marker
  // needs NW = RETIRE_WIDTH + 1 entries popped, each of up to three records, behind the
  // three records in stages 2 to 4; stage 4 spends at most three unblocked cycles on a
  // record (close the open message, hand it over, load the next message). The bound adds
  // margin over that count, 9 * (NW + 1).
  localparam int unsigned NW = RETIRE_WIDTH + 1;
  localparam int unsigned DIS_BOUND = 16 * (NW + 1);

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
  else $error("idl_ite_chk: message withdrawn or changed before ready");

  a_msg_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    msg_valid |-> (msg_nbytes <= MSG_LEN_W'(MSG_BYTES)))
  else $error("idl_ite_chk: message longer than MSG_BYTES");

  a_msg_empty_is_marker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (msg_valid && (msg_nbytes == '0)) |-> (msg_flush && (msg_mtype == PKT_INST)))
  else $error("idl_ite_chk: empty message that is not a flush marker");

  a_msg_type :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    msg_valid |-> (msg_mtype inside {PKT_SYNC, PKT_INST, PKT_OVERFLOW}))
  else $error("idl_ite_chk: packet type not of an instruction source");

  a_done_after_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_done |-> (fl_open_q != 0))
  else $error("idl_ite_chk: flush.done without an outstanding flush.req");

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_done |=> !flush_done)
  else $error("idl_ite_chk: flush.done longer than one cycle");

  a_idle_means_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !msg_valid)
  else $error("idl_ite_chk: idle_o high while a message is offered");

  a_ack_needs_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_ack |-> reg_req)
  else $error("idl_ite_chk: register ack without a request");

  // Flush of a disable: cycles in which it waits for its entry while the message link is not
  // held (no message offered, or one accepted).
  logic        dis_open_q;
  int unsigned dis_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dis_open_q <= 1'b0;
      dis_wait_q <= 0;
    end else if ((fl_dis || dis_open_q) && !fl_reg_wr) begin
      dis_open_q <= 1'b1;
      dis_wait_q <= dis_wait_q + 32'(!(msg_valid && !msg_ready));
    end else begin
      dis_open_q <= 1'b0;
      dis_wait_q <= 0;
    end
  end

  a_dis_entry_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dis_wait_q <= DIS_BOUND)
  else $error("idl_ite_chk: flush entry of a disable not written within the bound");

  a_dis_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fl_dis |=> fl_busy)
  else $error("idl_ite_chk: ITE_FLUSH[0] reads 0 after a disable requested a flush");

  a_busy_falls_at_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(fl_busy) |-> $past(fl_reg_done))
  else $error("idl_ite_chk: ITE_FLUSH[0] fell without a flush completion");

  a_busy_clock_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fl_busy || fl_dis) |-> clk_en)
  else $error("idl_ite_chk: pipeline clock gated while a register flush is in progress");

  a_ack_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_ack |=> !reg_ack)
  else $error("idl_ite_chk: register ack longer than one cycle");

endmodule
