// rc_if: one core's run-control pins between idl_dts (rc_halt_req_o, rc_resume_req_o,
// rc_step_o, outputs of the core domain) and the core model rc_core_model (rc_halted_i,
// rc_running_i), with a checker of the handshake rules on the block's outputs, sampled at the
// rising edge of the core clock (the values the core sees):
// * a halt request is held until the core reports halted, a resume request until it reports
//   running (four-phase: request, acknowledge, request released, acknowledge released);
// * halt and resume are never requested together; step is high only with a resume request
//   and stable while it is held;
// * once the acknowledge has come the request falls within REL_MAX cycles;
// * a request does not rise again while the acknowledge of the same request is still high
//   after its release (halt: the core is still halted; resume: it is still running).
// rst_n is the subsystem's reset input: while it is low the rules are off and the history
// is cleared (a reset may withdraw an open request). retiring is high in a core cycle with a
// valid retirement slot; the core model checks that none comes while it reports halted.
interface rc_if #(
  parameter int unsigned REL_MAX = 8  // cycles from the acknowledge to the request's release
) (
  input logic clk,   // core clock
  input logic rst_n  // subsystem reset input, active low
);
  logic halt_req;    // block: halt request
  logic halted;      // core: halted
  logic resume_req;  // block: resume request
  logic running;     // core: running
  logic step;        // block: with resume_req, execute one instruction, then halt
  logic retiring;    // a retirement slot of this core is valid in this cycle

  logic        halt_rel_q;    // halt request released, core still halted
  logic        resume_rel_q;  // resume request released, core still running
  int unsigned halt_ack_q;    // cycles the halt request stayed high after halted
  int unsigned resume_ack_q;  // cycles the resume request stayed high after running
  logic        halt_req_q;    // halt_req at the previous edge
  logic        resume_req_q;  // resume_req at the previous edge
  logic        step_q;        // step at the previous edge
  logic        valid_q;       // the previous edge was out of reset

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_rel_q   <= 1'b0;
      resume_rel_q <= 1'b0;
      halt_ack_q   <= 0;
      resume_ack_q <= 0;
      halt_req_q   <= 1'b0;
      resume_req_q <= 1'b0;
      step_q       <= 1'b0;
      valid_q      <= 1'b0;
    end else begin
      halt_req_q   <= halt_req;
      resume_req_q <= resume_req;
      step_q       <= step;
      valid_q      <= 1'b1;
      if (halt_req_q && !halt_req && halted) halt_rel_q <= 1'b1;
      else if (!halted) halt_rel_q <= 1'b0;
      if (resume_req_q && !resume_req && running) resume_rel_q <= 1'b1;
      else if (!running) resume_rel_q <= 1'b0;
      halt_ack_q   <= (halt_req && halted) ? halt_ack_q + 1 : 0;
      resume_ack_q <= (resume_req && running) ? resume_ack_q + 1 : 0;
    end
  end

  // verilog_format: off
  a_halt_held: assert property (@(posedge clk) disable iff (!rst_n)
    valid_q && halt_req_q && !halt_req |-> halted)
    else $error("rc_if: halt request released before the core reported halted");

  a_resume_held: assert property (@(posedge clk) disable iff (!rst_n)
    valid_q && resume_req_q && !resume_req |-> running)
    else $error("rc_if: resume request released before the core reported running");

  a_exclusive: assert property (@(posedge clk) disable iff (!rst_n)
    !(halt_req && resume_req))
    else $error("rc_if: halt and resume requested together");

  a_step_with_resume: assert property (@(posedge clk) disable iff (!rst_n)
    step |-> resume_req)
    else $error("rc_if: step without a resume request");

  a_step_stable: assert property (@(posedge clk) disable iff (!rst_n)
    valid_q && resume_req_q && resume_req |-> step == step_q)
    else $error("rc_if: step changed while the resume request was held");

  a_halt_release: assert property (@(posedge clk) disable iff (!rst_n)
    halt_ack_q <= REL_MAX)
    else $error("rc_if: halt request held %0d cycles after halted", halt_ack_q);

  a_resume_release: assert property (@(posedge clk) disable iff (!rst_n)
    resume_ack_q <= REL_MAX)
    else $error("rc_if: resume request held %0d cycles after running", resume_ack_q);

  a_halt_four_phase: assert property (@(posedge clk) disable iff (!rst_n)
    valid_q && !halt_req_q && halt_req |-> !halt_rel_q)
    else $error("rc_if: halt requested again while the core is still halted from the last");

  a_resume_four_phase: assert property (@(posedge clk) disable iff (!rst_n)
    valid_q && !resume_req_q && resume_req |-> !resume_rel_q)
    else $error("rc_if: resume requested again while the core still runs from the last");
  // verilog_format: on
endinterface
