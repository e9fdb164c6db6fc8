// idl_ctm_chk: bound checker of idl_ctm (cross-trigger hub, system domain), through
// bind_ctm.sv.
// Checks: the register bus acks only a request, for one cycle; per core, grant and deny are
//   never both high and each is high only while the quiesce request is (or was in the
//   previous cycle); a grant is given only when no run-control command was pending, in the
//   crossing or open and no event arrived in the deciding cycle; no command is sent while the
//   grant is high or the crossing is busy, and none is empty; wake only while granted and
//   quiesced with a halt held; at most one of halt, resume and step pending for a core
//   besides a held halt (resume and step are exclusive); halt and resume groups are
//   symmetric; the busy output is a register of the OR of every core's busy and events of
//   the previous cycle, so it is high in every cycle after one in which a core was busy; with
//   the invasive debug enable low no command is sent and nothing stays pending.
module idl_ctm_chk
  import idl_ctm_pkg::*;
#(
  parameter int unsigned NC = 4  // cores
) (
  input logic                  clk_i,           // system clock
  input logic                  rst_ni,          // system reset
  input logic                  reg_req,         // regs.req
  input logic                  reg_ack,         // regs.ack
  input logic [NC-1:0]         pwr_q_req_i,     // quiesce requests
  input logic [NC-1:0]         pwr_q_active_i,  // cores quiesced
  input logic [NC-1:0]         grant_q,         // grants
  input logic [NC-1:0]         deny_q,          // denies
  input logic [NC-1:0]         wake_o,          // wake requests
  input logic [NC-1:0]         busy_now,        // run control busy or an event this cycle
  input logic [NC-1:0]         rc_busy,         // run control busy per core
  input logic                  busy_o,          // busy on any core
  input logic [NC-1:0]         cmd_valid_o,     // commands sent
  input rc_cmd_e [NC-1:0]      cmd_o,           // command payloads
  input logic [NC-1:0]         cmd_busy_i,      // crossings busy
  input logic [NC-1:0]         halt_pend_q,     // halt pending
  input logic [NC-1:0]         res_pend_q,      // resume pending
  input logic [NC-1:0]         step_pend_q,     // step pending
  input logic [NC-1:0][NC-1:0] same_h,          // halt groups
  input logic [NC-1:0][NC-1:0] same_r,          // resume groups
  input logic                  dbgen            // invasive debug enable, synchronized
);

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_ack_only_on_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_ack |-> reg_req)
    else $error("idl_ctm_chk: ack without a request");

  a_ack_one_cycle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_ack |=> !reg_ack)
    else $error("idl_ctm_chk: ack longer than one cycle");

  a_dbgen_no_cmd: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !dbgen |-> (cmd_valid_o == '0))
    else $error("idl_ctm_chk: command sent with invasive debug disabled");

  a_dbgen_no_pend: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !dbgen |=> ((halt_pend_q | res_pend_q | step_pend_q) == '0))
    else $error("idl_ctm_chk: request kept with invasive debug disabled");

  a_busy_reg: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni) |-> (busy_o == $past(busy_now != '0)))
    else $error("idl_ctm_chk: busy output is not the registered OR of the cores");

  a_busy_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ($past(rst_ni) && $past(rc_busy != '0) && (rc_busy != '0)) |-> busy_o)
    else $error("idl_ctm_chk: busy output low while a core stayed busy");

  for (genvar i = 0; i < NC; i++) begin : g_core
    a_grant_deny_excl: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(grant_q[i] && deny_q[i]))
      else $error("idl_ctm_chk: core %0d quiesce granted and denied", i);

    a_answer_needs_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_q[i] || deny_q[i]) |-> $past(pwr_q_req_i[i]))
      else $error("idl_ctm_chk: core %0d grant or deny without a request", i);

    a_grant_when_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_q[i] && !$past(grant_q[i])) |-> !$past(busy_now[i]))
      else $error("idl_ctm_chk: core %0d quiesce granted while run control was busy", i);

    a_deny_when_busy: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (deny_q[i] && !$past(deny_q[i])) |-> $past(busy_now[i]))
      else $error("idl_ctm_chk: core %0d quiesce denied while run control was free", i);

    a_no_cmd_granted: assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_q[i] |-> !cmd_valid_o[i])
      else $error("idl_ctm_chk: core %0d command sent while its quiesce is granted", i);

    a_cmd_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o[i] |-> !cmd_busy_i[i])
      else $error("idl_ctm_chk: core %0d command while its crossing is busy", i);

    a_cmd_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o[i] |-> (cmd_o[i] != RC_CMD_NONE))
      else $error("idl_ctm_chk: core %0d empty command", i);

    a_wake_rule: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_o[i] |-> (grant_q[i] && pwr_q_active_i[i] && halt_pend_q[i]))
      else $error("idl_ctm_chk: core %0d wake without a held halt of a quiesced core", i);

    a_res_step_excl: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(res_pend_q[i] && step_pend_q[i]))
      else $error("idl_ctm_chk: core %0d resume and step both pending", i);

    for (genvar m = 0; m < NC; m++) begin : g_pair
      a_groups_symmetric: assert property (@(posedge clk_i) disable iff (!rst_ni)
        (same_h[i][m] == same_h[m][i]) && (same_r[i][m] == same_r[m][i]))
        else $error("idl_ctm_chk: groups of cores %0d and %0d not symmetric", i, m);
    end
  end
  // verilog_format: on

endmodule
