// idl_pwr_chk: bound checker of idl_pwr, the sequencing of the power and clock controller
//   (doc/pwr.rst, Assertions).
// Checks (trace always-on part): a flush request only for an input with no flush pending and
//   for one cycle; a core accepts only with its flush completed, the grant and its isolation
//   returned; no core preparation while the subsystem's is started, and the reverse; the
//   subsystem accepts only after its stop decision with the system acknowledge and every
//   running core's gate returned; a core's gate request is high while it is in Q_STOPPED;
//   the power-up acknowledge only while the subsystem is awake, no stop decided with the
//   power-up request held.
//   (system always-on part): the acknowledge sets only at an edge before which no APB select
//   and no AXI write was seen, and while it is high no write is issued or outstanding; the
//   outstanding count stays within 0 to 4 and never underflows; the system gate closes only
//   on the stop request.
module idl_pwr_chk
  import idl_pwr_pkg::*;
#(
  parameter int unsigned NUM_CORES = 4,  // cores
  parameter int unsigned NUM_TAPS  = 4,  // taps
  localparam int unsigned NC       = NUM_CORES,
  localparam int unsigned NCH      = NUM_CORES + 1,
  localparam int unsigned NS       = NUM_CORES + NUM_TAPS + 1
) (
  // trace always-on part
  input logic                  trace_clk_i,   // trace clock
  input logic                  trace_rst_ni,  // trace reset
  input logic [NS-1:0]         flush_req_o,   // flush requests
  input logic [NS-1:0]         pend_q,        // flush pending per input
  input logic [NS-1:0]         flushed,       // current preparation's flush completed
  input logic [NCH-1:0]        ch_accept,     // channel accepts in this cycle
  input logic [NCH-1:0]        ch_started,    // channel preparation started
  input logic [NCH-1:0]        ch_stopped,    // channel in Q_STOPPED
  input logic [NC-1:0]         grant_s,       // hub grant, synchronized
  input logic [NC-1:0]         iso_core_ack,  // core isolation returned
  input logic [NC-1:0]         gate_off_q,    // core root gate requests
  input logic                  sys_stop_q,    // subsystem stop decided
  input logic                  sys_ack_s,     // system acknowledge, synchronized
  input logic                  sys_gates_done,  // running cores returned their gate
  input logic                  pwrup_s,       // power-up request, synchronized
  input logic                  pwrup_ack_q,   // power-up acknowledge
  // system always-on part
  input logic                  sys_clk_i,     // system clock
  input logic                  sys_rst_ni,    // system reset
  input logic                  stop_s,        // stop request, synchronized
  input logic                  sys_ack_q,     // acknowledge
  input logic                  sys_en,        // system root gate enable
  input logic                  axi_busy,      // AXI write issued or outstanding
  input logic [OUTST_W-1:0]    outst_q,       // outstanding writes
  input logic                  apb_psel_i,    // APB select
  input logic                  m_awvalid_i,   // AWVALID
  input logic                  m_awready_i,   // AWREADY
  input logic                  m_wvalid_i,    // WVALID
  input logic                  m_bvalid_i,    // BVALID
  input logic                  m_bready_i     // BREADY
);

  localparam int unsigned MAX_OUTST = 4;  // bursts the memory sink keeps outstanding

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_flush_not_pending: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    (flush_req_o & pend_q) == '0)
    else $error("idl_pwr_chk: flush request for an input with a flush pending");

  a_flush_pulse: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    (flush_req_o != '0) |=> ((flush_req_o & $past(flush_req_o)) == '0))
    else $error("idl_pwr_chk: flush request longer than one cycle");

  for (genvar i = 0; i < NC; i++) begin : g_core
    a_core_accept: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
      ch_accept[i] |-> (flushed[i] && grant_s[i] && iso_core_ack[i]))
      else $error("idl_pwr_chk: core %0d accepted without flush, grant or isolation", i);

    a_core_gate: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
      ch_stopped[i] |-> gate_off_q[i])
      else $error("idl_pwr_chk: core %0d in Q_STOPPED without its gate request", i);
  end

  a_exclusive: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    !(ch_started[NC] && (ch_started[NC-1:0] != '0)))
    else $error("idl_pwr_chk: a core and the subsystem prepare at the same time");

  a_sys_accept: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    ch_accept[NC] |-> (sys_stop_q && sys_ack_s && sys_gates_done))
    else $error("idl_pwr_chk: subsystem accepted before its stop was acknowledged");

  a_ack_set: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    $rose(sys_ack_q) |-> $past(stop_s && !axi_busy && !apb_psel_i))
    else $error("idl_pwr_chk: system stop acknowledged with APB or AXI busy");

  a_ack_idle: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    sys_ack_q |-> (!m_awvalid_i && !m_wvalid_i && outst_q == '0))
    else $error("idl_pwr_chk: AXI write activity while the system clock is stopped");

  a_outst_range: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    outst_q <= OUTST_W'(MAX_OUTST))
    else $error("idl_pwr_chk: more than four writes outstanding");

  // A response with nothing outstanding is the slave's protocol error (the memory sink reports
  // it): the count must not wrap below zero.
  a_outst_underflow: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    (m_bvalid_i && m_bready_i && (outst_q == '0) && !(m_awvalid_i && m_awready_i)) |=>
    (outst_q == '0))
    else $error("idl_pwr_chk: a response with nothing outstanding changed the count");

  a_pwrup_ack: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    pwrup_ack_q |-> ($past(pwrup_s) && !sys_stop_q && !sys_ack_s && !ch_stopped[NC]))
    else $error("idl_pwr_chk: power-up acknowledge while the subsystem may be stopped");

  a_pwrup_no_stop: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    $past(pwrup_s) |-> !$rose(sys_stop_q))
    else $error("idl_pwr_chk: stop decided with the power-up request held");

  a_gate_on_stop: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    !sys_en |-> stop_s)
    else $error("idl_pwr_chk: system gate closed without a stop request");
  // verilog_format: on

endmodule
