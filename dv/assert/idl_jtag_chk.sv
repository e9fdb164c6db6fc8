// idl_jtag_chk: bound checker of idl_dap and its TAP (doc/jtag.rst, Assertions).
// TCK domain: the TAP state is known and follows the IEEE 1149.1 transition table with the
//   sampled TMS; tdo_oe_o is high exactly while the state (as the falling edge saw it) is
//   Shift-DR or Shift-IR, and low in reset; an operation is issued only with none pending and
//   no sticky error; it is handed to the crossing only while pending, not yet handed and the
//   cell not busy. System domain: bus.req is held with a stable command until bus.ack and
//   drops after it; a request arrives only while no access is open; it becomes a bus access
//   with EN high and the authentication check passed, a refusal with EN low, a locked answer
//   with EN high and the check failed (the check itself: idl_dap_lock_chk); each answer to
//   the cell answers one request.
module idl_jtag_chk
  import idl_pkg::*;
  import idl_jtag_pkg::*;
(
  // TCK domain
  input logic                  tck_i,        // test clock
  input logic                  tck_rst_ni,   // TRST*, synchronized
  input logic                  tms_i,        // test mode select
  input logic [3:0]            state_q,      // TAP state
  input logic                  tdo_oe_o,     // TDO enable
  input logic                  issue,        // operation issued at Update-DR
  input logic                  pend_q,       // operation pending
  input logic                  sent_q,       // operation handed to the cell
  input logic                  err_q,        // sticky error
  input logic                  src_req,      // hand-over to the cell
  input logic                  src_busy,     // cell busy
  // system domain
  input logic                  sys_clk_i,    // system clock
  input logic                  sys_rst_ni,   // system reset
  input logic                  dap_en_i,     // DAP_CTRL.EN
  input logic                  dst_req,      // request from the cell (pulse)
  input logic                  dst_rsp,      // answer to the cell (pulse)
  input logic                  refuse_q,     // refusal answer
  input logic                  locked_q,     // locked answer (authentication)
  input logic                  allow,        // the request passes the authentication check
  input logic                  bus_req,      // register bus request
  input logic                  bus_we,       // command
  input logic [APB_ADDR_W-1:0] bus_addr,
  input logic [REG_DATA_W-1:0] bus_wdata,
  input logic                  bus_ack       // register bus acknowledge
);

  // IEEE 1149.1 state diagram, written from the standard's table (doc/jtag.rst).
  function automatic logic [3:0] tap_next(input logic [3:0] s, input logic tms);
    unique case (tap_state_e'(s))
      TAP_RESET:      return tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       return tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  return tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   return tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   return tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   return tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  return tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  return tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   return tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   return tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   return tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      default:        return tms ? TAP_SELECT_DR : TAP_IDLE;  // Update-IR
    endcase
  endfunction

  logic shift_state;
  assign shift_state = (state_q == TAP_SHIFT_DR) || (state_q == TAP_SHIFT_IR);

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_state_known: assert property (@(posedge tck_i) disable iff (!tck_rst_ni)
    !$isunknown(state_q))
    else $error("idl_jtag_chk: TAP state unknown");

  a_state_next: assert property (@(posedge tck_i) disable iff (!tck_rst_ni)
    1'b1 |=> (state_q == tap_next($past(state_q), $past(tms_i))))
    else $error("idl_jtag_chk: TAP state %h does not follow the transition table", state_q);

  a_reset_state: assert property (@(posedge tck_i)
    !tck_rst_ni |=> (state_q == TAP_RESET))
    else $error("idl_jtag_chk: TAP not in Test-Logic-Reset after TRST");

  // tdo_oe_o is registered on the falling edge from the state of the half period before; at
  // the next rising edge it must match the state the falling edge saw, which is still state_q.
  a_tdo_oe_shift: assert property (@(posedge tck_i) disable iff (!tck_rst_ni)
    tdo_oe_o == shift_state)
    else $error("idl_jtag_chk: TDO enable %0b in state %h", tdo_oe_o, state_q);

  a_tdo_oe_reset: assert property (@(posedge tck_i)
    !tck_rst_ni |-> !tdo_oe_o)
    else $error("idl_jtag_chk: TDO enabled during TRST");

  a_issue_idle: assert property (@(posedge tck_i) disable iff (!tck_rst_ni)
    issue |-> (!pend_q && !err_q))
    else $error("idl_jtag_chk: operation issued while BUSY or ERROR");

  a_sent_pending: assert property (@(posedge tck_i) disable iff (!tck_rst_ni)
    sent_q |-> pend_q)
    else $error("idl_jtag_chk: operation handed to the cell without one pending");

  a_src_req: assert property (@(posedge tck_i) disable iff (!tck_rst_ni)
    src_req |-> (pend_q && !sent_q && !src_busy))
    else $error("idl_jtag_chk: hand-over to a busy cell or of no operation");

  a_bus_hold: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    (bus_req && !bus_ack) |=> (bus_req && $stable({bus_we, bus_addr, bus_wdata})))
    else $error("idl_jtag_chk: bus.req dropped or command changed before bus.ack");

  a_bus_drop: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    (bus_req && bus_ack) |=> !bus_req)
    else $error("idl_jtag_chk: bus.req high in the cycle after bus.ack");

  a_dst_req_idle: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    dst_req |-> (!bus_req && !refuse_q && !locked_q))
    else $error("idl_jtag_chk: request from the cell while an access is open");

  a_dst_req_bus: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    (dst_req && dap_en_i && allow) |=> (bus_req && !refuse_q && !locked_q))
    else $error("idl_jtag_chk: enabled request did not start a bus access");

  a_dst_req_locked: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    (dst_req && dap_en_i && !allow) |=> (locked_q && !refuse_q && !bus_req))
    else $error("idl_jtag_chk: request failing the authentication check not answered locked");

  a_dst_req_refuse: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    (dst_req && !dap_en_i) |=> (refuse_q && !locked_q && !bus_req))
    else $error("idl_jtag_chk: disabled request not refused");

  a_dst_rsp_answers: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    dst_rsp |-> ((bus_req && bus_ack) || refuse_q || locked_q))
    else $error("idl_jtag_chk: answer to the cell without a completed access");
  // verilog_format: on

endmodule
