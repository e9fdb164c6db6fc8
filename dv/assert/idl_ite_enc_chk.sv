// idl_ite_enc_chk: bound checker of idl_ite_enc (reads its internal registers).
// Checks: a pending REPEAT count exists only while a HIT run is open in an open message
//   (a REPEAT never follows a non-HIT record); the open message with its pending REPEAT
//   always fits in MSG_BYTES; the message register is loaded only while empty; a flush
//   completion pulses only after a flush-flagged message was accepted.
module idl_ite_enc_chk
  import idl_pkg::*;
  import idl_ite_pkg::*;
(
  input logic                 clk_i,        // gated clock
  input logic                 rst_ni,       // reset
  input logic                 open_q,       // message open
  input logic [MSG_LEN_W-1:0] used_q,       // its bytes
  input logic                 run_q,        // HIT run open
  input logic [13:0]          run_cnt_q,    // pending repeats
  input logic [1:0]           rl,           // pending REPEAT bytes
  input logic                 outv_q,       // message register full
  input logic                 do_close,     // load from the open message
  input logic                 do_direct,    // load a direct message
  input logic                 msg_ready_i,  // packetizer ready
  input logic                 msg_flush_o,  // message flush flag
  input logic                 flush_done_o, // interface flush completed
  input logic                 flush_reg_done_o,  // register flush completed
  /* verilator lint_off UNUSEDSIGNAL */ // only the kind and the HIT flag are checked
  input ite_enc_t             in_i,         // record from stage 3
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                 in_take_o,    // record taken
  input logic                 ident         // record is a HIT equal to the open run
);

  // Shadow of "the last record placed in the open message is a HIT", kept from the records
  // taken: a REPEAT may only extend such a record.
  logic last_hit_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_hit_q <= 1'b0;
    end else if (in_take_o && (in_i.kind == ENC_INST)) begin
      last_hit_q <= in_i.is_hit && !(ident && (run_cnt_q == 14'd8191));
    end else if (do_close) begin
      last_hit_q <= 1'b0;
    end
  end

  a_run_is_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |-> last_hit_q)
  else $error("idl_ite_enc_chk: REPEAT run open after a record that is not a HIT");

  a_repeat_after_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (run_cnt_q != '0) |-> (run_q && open_q))
  else $error("idl_ite_enc_chk: REPEAT pending without an open HIT run");

  a_repeat_grows_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((run_cnt_q != '0) && (run_cnt_q != $past(
    run_cnt_q
  ))) |-> $past(
    run_q
  ))
  else $error("idl_ite_enc_chk: REPEAT count grew after a non-HIT record");

  a_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q |-> ((MSG_LEN_W + 1)'(used_q) + (MSG_LEN_W + 1)'(rl) <= (MSG_LEN_W + 1)'(MSG_BYTES)))
  else $error("idl_ite_enc_chk: open message and pending REPEAT exceed MSG_BYTES");

  a_load_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (do_close || do_direct) |-> !outv_q)
  else $error("idl_ite_enc_chk: message register loaded while full");

  a_one_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(do_close && do_direct))
  else $error("idl_ite_enc_chk: two messages loaded in one cycle");

  a_done_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (flush_done_o || flush_reg_done_o) |-> $past(
    outv_q && msg_ready_i && msg_flush_o
  ))
  else $error("idl_ite_enc_chk: flush completion without an accepted flush message");

endmodule
