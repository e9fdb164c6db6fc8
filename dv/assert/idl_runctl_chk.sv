// idl_runctl_chk: bound checker of idl_runctl (per-core run control), through bind_ctm.sv.
// Checks (core domain): the halt request is held until rc_halted_i and released in the next
//   cycle, and never raised while the core is halted; the resume request likewise with
//   rc_running_i, raised only while the core is halted; never both requests; rc_step_o only
//   with the resume request; at most one run-control event offered per cycle (one-hot), only
//   while every event synchronizer is free; the state machine and the request registers
//   agree; with the invasive debug enable low no halt or resume request rises (an open one
//   completes); the step's retired count changes only while the step flag is set or at the
//   edge that sets it (a plain resume keeps it). (System domain): a command only while the
//   crossing is free, never RC_CMD_NONE.
module idl_runctl_chk
  import idl_ctm_pkg::*;
(
  input logic             clk_i,            // core clock
  input logic             rst_ni,           // core reset
  input logic             rc_halt_req_o,    // halt request
  input logic             rc_halted_i,      // core halted
  input logic             rc_resume_req_o,  // resume request
  input logic             rc_running_i,     // core running
  input logic             rc_step_o,        // single step
  input rc_state_e        state_q,          // handshake state
  input logic             dbgen,            // invasive debug enable, synchronized
  input logic             step_q,           // step flag
  input logic [STEP_RET_W-1:0] step_ret_q,  // retirements counted in the current or last step
  input logic [2:0]       ev_send,          // events offered to the synchronizers
  input logic [2:0]       ev_busy,          // event synchronizers busy
  input logic             sys_clk_i,        // system clock
  input logic             sys_rst_ni,       // system reset
  input logic             cmd_valid_i,      // command request
  input rc_cmd_e          cmd_i,            // command
  input logic             cmd_busy_o        // command crossing busy
);

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_halt_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rc_halt_req_o && !rc_halted_i) |=> rc_halt_req_o)
    else $error("idl_runctl_chk: halt request dropped before the core halted");

  a_halt_released: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rc_halt_req_o && rc_halted_i) |=> !rc_halt_req_o)
    else $error("idl_runctl_chk: halt request not released after the core halted");

  a_halt_not_while_halted: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!rc_halt_req_o && rc_halted_i) |=> !rc_halt_req_o)
    else $error("idl_runctl_chk: halt request raised while the core is halted");

  a_resume_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rc_resume_req_o && !rc_running_i) |=> rc_resume_req_o)
    else $error("idl_runctl_chk: resume request dropped before the core ran");

  a_resume_released: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rc_resume_req_o && rc_running_i) |=> !rc_resume_req_o)
    else $error("idl_runctl_chk: resume request not released after the core ran");

  a_resume_only_halted: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!rc_resume_req_o && !rc_halted_i) |=> !rc_resume_req_o)
    else $error("idl_runctl_chk: resume request raised while the core is not halted");

  a_not_both: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rc_halt_req_o && rc_resume_req_o))
    else $error("idl_runctl_chk: halt and resume requests both high");

  a_step_with_resume: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rc_step_o |-> rc_resume_req_o)
    else $error("idl_runctl_chk: rc_step_o without the resume request");

  a_state_halt: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rc_halt_req_o == (state_q == RC_ST_HALT))
    else $error("idl_runctl_chk: halt request and state disagree");

  a_state_resume: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rc_resume_req_o == (state_q == RC_ST_RESUME))
    else $error("idl_runctl_chk: resume request and state disagree");

  a_dbgen_no_halt: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!dbgen && !rc_halt_req_o) |=> !rc_halt_req_o)
    else $error("idl_runctl_chk: halt request raised with invasive debug disabled");

  a_dbgen_no_resume: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!dbgen && !rc_resume_req_o) |=> !rc_resume_req_o)
    else $error("idl_runctl_chk: resume request raised with invasive debug disabled");

  // doc/ctm.rst, Status: step_ret changes only while the step flag is set (the step's resume
  // clears it at the edge that sets the flag; the last cycle with the flag set counts).
  a_step_ret_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!$past(step_q) && !step_q) |-> $stable(step_ret_q))
    else $error("idl_runctl_chk: STEP_RET changed outside a step");

  a_ev_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(ev_send))
    else $error("idl_runctl_chk: more than one run-control event offered in a cycle");

  a_ev_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ev_send != '0) |-> (ev_busy == '0))
    else $error("idl_runctl_chk: run-control event offered while a synchronizer is busy");

  a_cmd_free: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    cmd_valid_i |-> !cmd_busy_o)
    else $error("idl_runctl_chk: command while the crossing is busy");

  a_cmd_known: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    cmd_valid_i |-> (cmd_i != RC_CMD_NONE))
    else $error("idl_runctl_chk: empty command sent");
  // verilog_format: on

endmodule
