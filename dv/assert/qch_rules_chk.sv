// qch_rules_chk: the Q-Channel rules of the low-power interface on both sides of one channel,
// sampled on a free-running clock at least as fast as the slower side's (the signals cross
// clock domains: each side answers the other only through a synchronizer, so every legal
// transition changes one signal between two samples).
// States from {QREQn, QACCEPTn, QDENY}: Q_RUN 110, Q_REQUEST 010, Q_STOPPED 000, Q_EXIT 100,
// Q_DENIED 011, Q_CONTINUE 111; QACCEPTn low with QDENY high is illegal.
// Controller: QREQn falls only in Q_RUN, rises only in Q_STOPPED or Q_DENIED.
// Device: QACCEPTn falls only in Q_REQUEST and rises only in Q_EXIT; QDENY rises only in
//   Q_REQUEST and falls only in Q_CONTINUE. At most one of the three changes per sample.
// Out of reset the channel is in Q_RUN or Q_STOPPED; no signal is unknown.
// Bounds (0: not checked): the device leaves Q_REQUEST within MAX_REQUEST samples (it
//   accepts or denies, the design's time-out included), Q_EXIT and Q_CONTINUE within MAX_EXIT.
// rst_ni: the checker is idle while low and for the first sample after it (no $past of a
//   reset cycle is used).
module qch_rules_chk #(
  parameter string       NAME        = "qch",  // channel name in messages
  parameter int unsigned MAX_REQUEST = 0,      // samples in Q_REQUEST (0: unbounded)
  parameter int unsigned MAX_EXIT    = 4096    // samples in Q_EXIT or Q_CONTINUE
) (
  input logic clk_i,      // sampling clock (free-running)
  input logic rst_ni,     // reset of both sides, active low
  input logic qreq_n,     // controller: quiesce request, active low
  input logic qaccept_n,  // device: accept, active low
  input logic qdeny,      // device: deny
  input logic qactive     // device: active
);

  logic        past_ok_q;   // the previous sample was out of reset
  logic [31:0] req_cnt_q;   // samples in Q_REQUEST
  logic [31:0] exit_cnt_q;  // samples in Q_EXIT or Q_CONTINUE
  logic        in_request;
  logic        in_exit;

  assign in_request = !qreq_n && qaccept_n && !qdeny;
  assign in_exit    = qreq_n && ((!qaccept_n && !qdeny) || (qaccept_n && qdeny));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      past_ok_q <= 1'b0;
    end else begin
      past_ok_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !in_request) begin
      req_cnt_q <= '0;
    end else if (req_cnt_q != '1) begin
      req_cnt_q <= req_cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !in_exit) begin
      exit_cnt_q <= '0;
    end else if (exit_cnt_q != '1) begin
      exit_cnt_q <= exit_cnt_q + 1'b1;
    end
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({qreq_n, qaccept_n, qdeny, qactive}))
    else $error("qch_rules_chk %s: unknown value on QREQn %b QACCEPTn %b QDENY %b QACTIVE %b",
                NAME, qreq_n, qaccept_n, qdeny, qactive);

  a_accept_deny: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(!qaccept_n && qdeny))
    else $error("qch_rules_chk %s: QACCEPTn low and QDENY high", NAME);

  a_reset_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !past_ok_q |-> (!qdeny && (qreq_n == qaccept_n)))
    else $error("qch_rules_chk %s: out of reset neither in Q_RUN nor in Q_STOPPED", NAME);

  a_req_fall: assert property (@(posedge clk_i) disable iff (!rst_ni || !past_ok_q)
    $fell(qreq_n) |-> ($past(qaccept_n) && !$past(qdeny)))
    else $error("qch_rules_chk %s: QREQn fell outside Q_RUN", NAME);

  a_req_rise: assert property (@(posedge clk_i) disable iff (!rst_ni || !past_ok_q)
    $rose(qreq_n) |-> ($past(qaccept_n) == $past(qdeny)))
    else $error("qch_rules_chk %s: QREQn rose outside Q_STOPPED and Q_DENIED", NAME);

  a_accept_fall: assert property (@(posedge clk_i) disable iff (!rst_ni || !past_ok_q)
    $fell(qaccept_n) |-> (!$past(qreq_n) && !$past(qdeny)))
    else $error("qch_rules_chk %s: QACCEPTn fell outside Q_REQUEST", NAME);

  a_accept_rise: assert property (@(posedge clk_i) disable iff (!rst_ni || !past_ok_q)
    $rose(qaccept_n) |-> ($past(qreq_n) && !$past(qdeny)))
    else $error("qch_rules_chk %s: QACCEPTn rose outside Q_EXIT", NAME);

  a_deny_rise: assert property (@(posedge clk_i) disable iff (!rst_ni || !past_ok_q)
    $rose(qdeny) |-> (!$past(qreq_n) && $past(qaccept_n)))
    else $error("qch_rules_chk %s: QDENY rose outside Q_REQUEST", NAME);

  a_deny_fall: assert property (@(posedge clk_i) disable iff (!rst_ni || !past_ok_q)
    $fell(qdeny) |-> ($past(qreq_n) && $past(qaccept_n)))
    else $error("qch_rules_chk %s: QDENY fell outside Q_CONTINUE", NAME);

  a_one_change: assert property (@(posedge clk_i) disable iff (!rst_ni || !past_ok_q)
    $countones({$changed(qreq_n), $changed(qaccept_n), $changed(qdeny)}) <= 1)
    else $error("qch_rules_chk %s: two of QREQn, QACCEPTn, QDENY changed at once", NAME);

  a_request_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (MAX_REQUEST == 0) || (req_cnt_q < MAX_REQUEST))
    else $error("qch_rules_chk %s: Q_REQUEST for %0d samples", NAME, req_cnt_q);

  a_exit_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (MAX_EXIT == 0) || (exit_cnt_q < MAX_EXIT))
    else $error("qch_rules_chk %s: Q_EXIT or Q_CONTINUE for %0d samples", NAME, exit_cnt_q);

  c_accept: cover property (@(posedge clk_i) disable iff (!rst_ni || !past_ok_q)
    $fell(qaccept_n));
  c_deny: cover property (@(posedge clk_i) disable iff (!rst_ni || !past_ok_q)
    $rose(qdeny));
  c_wake: cover property (@(posedge clk_i) disable iff (!rst_ni || !past_ok_q)
    (!qreq_n && !qaccept_n && qactive));
  c_active_in_run: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (qreq_n && qaccept_n && qactive));
  // verilog_format: on

endmodule
