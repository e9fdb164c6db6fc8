// rc_if: one core's run-control pins between idl_dts (rc_halt_req_o, rc_resume_req_o,
// rc_step_o: registers of the core domain) and the core model rc_core_model (rc_halted_i,
// rc_running_i), with a checker of the pin protocol of doc/ctm.rst (Run control of one core),
// sampled at the rising edge of the core clock, the values the core sees:
// * halt: the request rises only when the core was not halted in the cycle before; it is
//   held while halted is low and falls in the cycle after the first cycle with halted high;
// * resume: the request rises only when the core was halted in the cycle before; it is held
//   while running is low and falls in the cycle after the first cycle with running high;
// * halt and resume are never requested together; step is high only with a resume request
//   and does not change while that request is held;
// * the core side: halted and running are never both high.
// rst_n is the subsystem's reset input: while it is low the rules are off and the history is
// cleared (a reset may withdraw an open request; the core model completes what it started).
interface rc_if (
  input logic clk,   // core clock
  input logic rst_n  // subsystem reset input, active low
);
  logic halt_req;    // block: halt request
  logic halted;      // core: halted
  logic resume_req;  // block: resume request
  logic running;     // core: running
  logic step;        // block: with resume_req, execute one instruction, then halt

  logic halt_req_q;    // the samples of the previous edge
  logic resume_req_q;
  logic step_q;
  logic halted_q;
  logic valid_q;       // the previous edge was out of reset

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_req_q   <= 1'b0;
      resume_req_q <= 1'b0;
      step_q       <= 1'b0;
      halted_q     <= 1'b0;
      valid_q      <= 1'b0;
    end else begin
      halt_req_q   <= halt_req;
      resume_req_q <= resume_req;
      step_q       <= step;
      halted_q     <= halted;
      valid_q      <= 1'b1;
    end
  end

  // verilog_format: off
  a_halt_rise: assert property (@(posedge clk) disable iff (!rst_n)
    valid_q && !halt_req_q && halt_req |-> !halted_q)
    else $error("rc_if: halt request rose while the core was halted");

  a_halt_held: assert property (@(posedge clk) disable iff (!rst_n)
    halt_req && !halted |=> halt_req)
    else $error("rc_if: halt request fell before the core reported halted");

  a_halt_release: assert property (@(posedge clk) disable iff (!rst_n)
    halt_req && halted |=> !halt_req)
    else $error("rc_if: halt request still high in the cycle after halted");

  a_resume_rise: assert property (@(posedge clk) disable iff (!rst_n)
    valid_q && !resume_req_q && resume_req |-> halted_q)
    else $error("rc_if: resume request rose while the core was not halted");

  a_resume_held: assert property (@(posedge clk) disable iff (!rst_n)
    resume_req && !running |=> resume_req)
    else $error("rc_if: resume request fell before the core reported running");

  a_resume_release: assert property (@(posedge clk) disable iff (!rst_n)
    resume_req && running |=> !resume_req)
    else $error("rc_if: resume request still high in the cycle after running");

  a_exclusive: assert property (@(posedge clk) disable iff (!rst_n)
    !(halt_req && resume_req))
    else $error("rc_if: halt and resume requested together");

  a_step_with_resume: assert property (@(posedge clk) disable iff (!rst_n)
    step |-> resume_req)
    else $error("rc_if: step high without a resume request");

  a_step_stable: assert property (@(posedge clk) disable iff (!rst_n)
    valid_q && resume_req_q && resume_req |-> step == step_q)
    else $error("rc_if: step changed while the resume request was held");

  a_core_pins: assert property (@(posedge clk)
    !(halted && running))
    else $error("rc_if: the core model drives halted and running together");
  // verilog_format: on
endinterface
