// idl_ite_enc_chk: bound checker of idl_ite_enc (reads its internal registers).
// Checks: the repeat history equals a shadow built from the records taken (HITs since the
//   message opened or its last non-HIT record, at most four) and exists only in an open
//   message; a run is open only in an open message, with at least its period of records in
//   the history and a count below its limit; a HIT joins the run only when it equals the
//   history entry one period back, is written as a HIT only when it equals no entry, and a
//   run opened by a HIT has the smallest matching period; the open message with its written
//   run always fits in MSG_BYTES; the message register is loaded only while empty; a flush
//   completion pulses only after a flush-flagged message was accepted.
module idl_ite_enc_chk
  import idl_pkg::*;
  import idl_ite_pkg::*;
(
  input logic                                clk_i,             // gated clock
  input logic                                rst_ni,            // reset
  input logic                                open_q,            // message open
  input logic [MSG_LEN_W-1:0]                used_q,            // its bytes
  input logic [REP_HIST-1:0]                 hist_v_q,          // history valid bits
  input logic [REP_HIST-1:0][HIT_IDX_W-1:0]  hist_idx_q,        // history HIT indices
  input logic [REP_PER_W-1:0]                run_per_q,         // open run: period - 1
  input logic [REP_RUN_W-1:0]                run_cnt_q,         // open run: count, 0 none
  input logic [1:0]                          rl,                // written run bytes
  input logic                                outv_q,            // message register full
  input logic                                do_close,          // load from the open message
  input logic                                do_direct,         // load a direct message
  input logic                                do_count,          // HIT joins the run
  input logic                                do_append,         // record appended
  input logic                                do_start,          // record opens a message
  input logic                                msg_ready_i,       // packetizer ready
  input logic                                msg_flush_o,       // message flush flag
  input logic                                flush_done_o,      // interface flush completed
  input logic                                flush_reg_done_o,  // register flush completed
  /* verilator lint_off UNUSEDSIGNAL */ // only the kind and the HIT fields are checked
  input ite_enc_t                            in_i,              // record from stage 3
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                                in_take_o          // record taken
);

  localparam int unsigned RUN_W = REP_RUN_W;

  // ---------------------------------------------------------------------------------------
  // Shadow history, from the records taken and the closes only
  // ---------------------------------------------------------------------------------------
  logic [REP_HIST-1:0]                sh_v_q;
  logic [REP_HIST-1:0][HIT_IDX_W-1:0] sh_idx_q;
  logic                               inst_take;  // a PKT_INST record taken

  assign inst_take = in_take_o && (in_i.kind == ENC_INST);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sh_v_q <= '0;
    end else if (inst_take && !in_i.is_hit) begin
      sh_v_q <= '0;
    end else if (inst_take && do_start) begin
      sh_v_q      <= {{(REP_HIST - 1) {1'b0}}, 1'b1};
      sh_idx_q[0] <= in_i.hit_idx;
    end else if (inst_take) begin
      sh_v_q   <= {sh_v_q[REP_HIST-2:0], 1'b1};
      sh_idx_q <= {sh_idx_q[REP_HIST-2:0], in_i.hit_idx};
    end else if (do_close) begin
      sh_v_q <= '0;
    end
  end

  // compares of the offered record against the history, and the smallest matching period
  logic [REP_HIST-1:0]  eq;
  logic [REP_PER_W-1:0] first_eq;

  always_comb begin
    first_eq = '0;
    for (int k = 0; k < REP_HIST; k++) begin
      eq[k] = hist_v_q[k] && (hist_idx_q[k] == in_i.hit_idx);
    end
    for (int k = REP_HIST - 1; k >= 0; k--) begin
      if (eq[k]) begin
        first_eq = REP_PER_W'(k);
      end
    end
  end

  // largest count of the open run's period
  logic [RUN_W-1:0] run_max;

  assign run_max = (run_per_q == '0) ? RUN_W'(IREC_REPEAT_LONG_MAX) : RUN_W'(IREC_SEQREP_MAX);

  a_hist_shadow_v :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hist_v_q == sh_v_q)
  else $error("idl_ite_enc_chk: repeat history valid bits differ from the records taken");

  for (genvar k = 0; k < REP_HIST; k++) begin : g_hist
    a_hist_shadow_idx :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_v_q[k] |-> (hist_idx_q[k] == sh_idx_q[k]))
    else $error("idl_ite_enc_chk: repeat history entry %0d differs from the HITs taken", k);
  end

  a_hist_in_msg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hist_v_q != '0) |-> open_q)
  else $error("idl_ite_enc_chk: repeat history outside an open message");

  a_run_in_msg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (run_cnt_q != '0) |-> open_q)
  else $error("idl_ite_enc_chk: repeat run open outside an open message");

  a_run_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (run_cnt_q != '0) |-> hist_v_q[run_per_q])
  else $error("idl_ite_enc_chk: repeat run with fewer history records than its period");

  a_run_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (run_cnt_q != '0) |-> (run_cnt_q < run_max))
  else $error("idl_ite_enc_chk: repeat run open at or past its count limit");

  a_join_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_count |-> (in_i.is_hit && (run_cnt_q != '0) && eq[run_per_q]))
  else $error("idl_ite_enc_chk: a HIT joined the run without equal history one period back");

  a_join_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_take_o && in_i.is_hit && (run_cnt_q != '0) && eq[run_per_q] && !do_close) |-> do_count)
  else $error("idl_ite_enc_chk: a HIT equal to the history one period back left the run");

  a_open_smallest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (do_append && in_i.is_hit && (eq != '0)) |=> ((run_cnt_q == RUN_W'(1)) && (run_per_q == $past(
    first_eq
  ))))
  else $error("idl_ite_enc_chk: a HIT in the history did not open a run of the smallest period");

  a_written_unmatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (do_append && in_i.is_hit && (eq == '0)) |=> (run_cnt_q == '0))
  else $error("idl_ite_enc_chk: a HIT outside the history opened a run");

  a_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q |-> ((MSG_LEN_W + 1)'(used_q) + (MSG_LEN_W + 1)'(rl) <= (MSG_LEN_W + 1)'(MSG_BYTES)))
  else $error("idl_ite_enc_chk: open message and its written run exceed MSG_BYTES");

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
