// idl_pwr_sys_chk: bound checker of idl_pwr_sys, the system always-on part of the power and
//   clock controller (doc/pwr.rst, Subsystem quiesce, System stop). The stop acknowledge and
//   the outstanding count are checked by idl_pwr_chk.
// Checks: the acknowledge is held only while the stop was requested; the system gate is closed
//   only with no AXI write issued or outstanding and, with an APB select, only after the
//   acknowledge; PENABLE reaches the slave only for a select that was taken at an edge with
//   the gate enabled; a core is reported quiesced to the hub only while it is requested.
module idl_pwr_sys_chk #(
  parameter int unsigned NUM_CORES = 4  // cores
) (
  input logic                 sys_clk_i,       // system clock
  input logic                 sys_rst_ni,      // system reset
  input logic                 stop_s,          // stop request, synchronized
  input logic                 sys_ack_q,       // acknowledge
  input logic                 sys_en,          // system root gate enable
  input logic                 axi_busy,        // AXI write issued or outstanding
  input logic                 apb_psel_i,      // APB select
  input logic                 apb_penable_i,   // APB enable from the pin
  input logic                 apb_penable_o,   // APB enable to the slave
  input logic                 apb_sel_seen_q,  // select taken by the slave
  input logic [NUM_CORES-1:0] q_req_o,         // hub: quiesce wanted
  input logic [NUM_CORES-1:0] q_active_o       // hub: core quiesced
);

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_ack_held: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    sys_ack_q |-> $past(stop_s))
    else $error("idl_pwr_sys_chk: acknowledge held without the stop request");

  a_gate_closed_idle: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    !sys_en |-> (!axi_busy && (!apb_psel_i || sys_ack_q)))
    else $error("idl_pwr_sys_chk: system gate closed with an access open");

  a_sel_seen: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    $rose(apb_sel_seen_q) |-> $past(apb_psel_i && sys_en))
    else $error("idl_pwr_sys_chk: APB select marked taken at an edge the slave did not see");

  a_penable: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    apb_penable_o |-> (apb_penable_i && apb_sel_seen_q))
    else $error("idl_pwr_sys_chk: PENABLE passed for a select the slave did not take");

  a_active_req: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    (q_active_o & ~q_req_o) == '0)
    else $error("idl_pwr_sys_chk: core reported quiesced without its request");
  // verilog_format: on

endmodule
