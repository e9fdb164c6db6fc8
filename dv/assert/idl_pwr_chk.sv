// idl_pwr_chk: bound checker of idl_pwr, the sequencing of the power and clock controller
//   (doc/pwr.rst, Assertions). A core is quiesced while its QACCEPTn register is low.
// Checks (trace always-on part): a flush request only for an input with no flush pending and
//   for one cycle; core_q_off_o the inverse of the core QACCEPTn registers, high exactly in
//   Q_STOPPED and Q_EXIT, and no usable funnel input of a core marked off; a flush made again
//   only in the cycle after the subsystem's started Q_REQUEST had every flush of the request
//   completed, none pending or requested, the idle of every source whose input is usable and
//   is not a quiesced core's, and the funnel not empty, only for an input whose funnel_tail
//   was set in that cycle and never for a quiesced core, requested in its cycle; under those
//   conditions, with a tail set and the request still open, exactly the inputs with a tail are
//   flushed again; the stop decided only with the funnel empty and those sources idle; a core
//   accepts only with its flush completed, the grant and its isolation returned; no core
//   preparation while the subsystem's is started, and the reverse; the subsystem accepts only
//   after its stop decision with the system acknowledge and every running core's gate; a
//   core's gate request is high in Q_STOPPED; the power-up acknowledge only while the
//   subsystem is awake, no stop decided with the power-up request held.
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
  input logic [NS-1:0]         done_q,        // current preparation's flush completed (reg.)
  input logic [NS-1:0]         refl_q,        // input flushed again for a partial word
  input logic                  funnel_empty,  // funnel empty
  input logic [NS-1:0]         funnel_tail,   // funnel: input k written behind its marker
  input logic [NS-1:0]         funnel_usable, // funnel: a flush of input k returns a marker
  input logic [NC-1:0]         core_qaccept_no,  // core QACCEPTn registers
  input logic [NC-1:0]         core_q_off_o,  // to the funnel: core i quiesced
  input logic [NC-1:0]         core_idle_s,   // core idle, synchronized
  input logic [NUM_TAPS-1:0]   tap_idle_s,    // tap idle, synchronized
  input logic                  sys_src_idle_s,  // system source idle, synchronized
  input pwr_qstate_e [NCH-1:0] ch_state,      // channel states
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

  // Flush again (doc/pwr.rst, Subsystem quiesce, Start and Usable inputs). A core is quiesced
  // while its QACCEPTn register is low (Q_STOPPED and Q_EXIT): its input is neither flushed
  // for the subsystem nor flushed again, and the funnel counts it as not usable.
  logic [NC-1:0] core_run;     // core channel not quiesced (QACCEPTn register high)
  logic [NS-1:0] need;         // input must be flushed for the subsystem
  logic [NS-1:0] wait_src;     // source waited for: input usable and not a quiesced core's
  logic [NS-1:0] src_idle_k;   // idle of the source of each input, synchronized
  logic          sys_open;     // subsystem request started, in Q_REQUEST, no stop decided
  logic          src_idle;     // every source waited for is idle
  logic          all_flushed;  // every flush of this request completed, none pending or made
  logic          refl_cond;    // the conditions of a flush made again

  assign core_run    = core_qaccept_no;
  assign need        = {{(NS - NC) {1'b1}}, core_run};
  assign wait_src    = funnel_usable & {{(NS - NC) {1'b1}}, core_run};
  assign src_idle_k  = {sys_src_idle_s, tap_idle_s, core_idle_s};
  assign sys_open    = ch_started[NC] && (ch_state[NC] == Q_REQUEST) && !sys_stop_q;
  assign src_idle    = (src_idle_k & wait_src) == wait_src;
  assign all_flushed = (&(done_q | ~need)) && (pend_q == '0) && (flush_req_o == '0);
  assign refl_cond   = sys_open && src_idle && all_flushed && !funnel_empty;

  // core_q_off (doc/pwr.rst, Interface): the QACCEPTn register low, which the Q-channel table
  // gives for Q_STOPPED and Q_EXIT only.
  a_qoff_inv: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    core_q_off_o == ~core_qaccept_no)
    else $error("idl_pwr_chk: core_q_off %h is not the inverse of QACCEPTn %h",
                core_q_off_o, core_qaccept_no);

  for (genvar i = 0; i < NC; i++) begin : g_qoff
    a_qoff_state: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
      core_q_off_o[i] == ((ch_state[i] == Q_STOPPED) || (ch_state[i] == Q_EXIT)))
      else $error("idl_pwr_chk: core %0d marked off outside Q_STOPPED and Q_EXIT", i);
  end

  // The funnel and the controller agree on usable inputs: a quiesced core's input is not.
  a_usable_off: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    (funnel_usable[NC-1:0] & ~core_run) == '0)
    else $error("idl_pwr_chk: funnel reports a quiesced core's input usable");

  // The flush made again pads a partial word that a source wrote behind its marker: the stop
  // decision would otherwise wait for ever.
  a_reflush_cond: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    (refl_q != '0) |-> $past(refl_cond))
    else $error("idl_pwr_chk: flush made again without its conditions (flushes, idle, empty)");

  // No loop: an input is flushed again only after the funnel took bytes of it behind its last
  // marker (funnel_tail, whose set and clear rules idl_funnel_pwr_chk checks); a flush's own
  // marker clears it, so a flush made again needs a write behind the previous marker.
  a_reflush_tail: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    (refl_q != '0) |-> ((refl_q & ~$past(funnel_tail)) == '0))
    else $error("idl_pwr_chk: flush made again for an input with no tail in the funnel");

  // Never a quiesced core: its clock is gated, and its own quiesce flushed it.
  a_reflush_core: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    (refl_q[NC-1:0] != '0) |-> ((refl_q[NC-1:0] & ~$past(core_run)) == '0))
    else $error("idl_pwr_chk: flush made again for a quiesced core");

  // Under the conditions, with a tail set for some input, the next cycle flushes exactly the
  // inputs with a tail again, unless the request ended at that edge.
  a_reflush_all: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    ($past(refl_cond && (funnel_tail != '0)) && ch_started[NC] &&
     (ch_state[NC] == Q_REQUEST)) |-> (refl_q == $past(funnel_tail)))
    else $error("idl_pwr_chk: inputs with a tail not flushed again under the conditions");

  a_reflush_req: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    (flush_req_o & refl_q) == refl_q)
    else $error("idl_pwr_chk: flush made again but not requested from the funnel");

  a_stop_empty: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    $rose(sys_stop_q) |-> $past(funnel_empty))
    else $error("idl_pwr_chk: stop decided with the funnel not empty");

  // The stop decision waits for the source of every usable input that is not a quiesced
  // core's, and only for those (the others cannot drain until their input is usable again).
  a_stop_idle: assert property (@(posedge trace_clk_i) disable iff (!trace_rst_ni)
    $rose(sys_stop_q) |-> $past(src_idle))
    else $error("idl_pwr_chk: stop decided with the source of a usable input busy");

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
