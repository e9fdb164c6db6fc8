// idl_qch_chk: bound checker of idl_pwr_qch, the device side of one Q-Channel
//   (doc/pwr.rst, Q-Channel state machine and Assertions).
// Checks: QACCEPTn low and QDENY high never together; QACCEPTn falls only after the
//   synchronized QREQn was low and only with the accept condition of a started preparation;
//   it rises only after QREQn was high; QDENY rises only in response to a request and falls
//   only after QREQn rose; the output registers agree with the state; Q_STOPPED is left only
//   through Q_EXIT; Q_REQUEST is entered only from Q_RUN with QREQn low; deny, accept and
//   start never together.
module idl_qch_chk
  import idl_pwr_pkg::*;
(
  input logic        clk_i,        // trace clock
  input logic        rst_ni,       // reset
  input logic        qreq_ni,      // synchronized QREQn
  input logic        accept_i,     // accept condition
  input pwr_qstate_e state_q,      // state
  input logic        started_q,    // preparation started
  input logic        start_o,      // start in this cycle
  input logic        accept_o,     // accept in this cycle
  input logic        deny_o,       // deny in this cycle
  input logic        qaccept_no,   // QACCEPTn
  input logic        qdeny_o       // QDENY
);

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_not_both: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(!qaccept_no && qdeny_o))
    else $error("idl_qch_chk: QACCEPTn low and QDENY high together");

  a_accept_on_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(qaccept_no) |-> $past(!qreq_ni && started_q && accept_i))
    else $error("idl_qch_chk: QACCEPTn fell without a request and its accept condition");

  a_exit_on_rise: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(qaccept_no) |-> $past(qreq_ni))
    else $error("idl_qch_chk: QACCEPTn rose while QREQn was low");

  a_deny_on_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(qdeny_o) |-> $past(!qreq_ni))
    else $error("idl_qch_chk: QDENY rose without a request");

  a_deny_end: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(qdeny_o) |-> $past(qreq_ni))
    else $error("idl_qch_chk: QDENY fell while QREQn was low");

  a_outputs: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (qaccept_no == !(state_q inside {Q_STOPPED, Q_EXIT})) && (qdeny_o == (state_q == Q_DENIED)))
    else $error("idl_qch_chk: output registers disagree with the state");

  a_stopped_exit: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == Q_STOPPED) |=> (state_q inside {Q_STOPPED, Q_EXIT}))
    else $error("idl_qch_chk: Q_STOPPED left other than through Q_EXIT");

  a_request_entry: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((state_q != Q_REQUEST) ##1 (state_q == Q_REQUEST)) |-> $past(state_q == Q_RUN && !qreq_ni))
    else $error("idl_qch_chk: Q_REQUEST entered other than from Q_RUN with QREQn low");

  a_one_decision: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({start_o, accept_o, deny_o}))
    else $error("idl_qch_chk: start, accept and deny in one cycle");

  a_started_in_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    started_q |-> (state_q == Q_REQUEST))
    else $error("idl_qch_chk: started outside Q_REQUEST");
  // verilog_format: on

endmodule
