// idl_pwr_wake: the Q-Channel QACTIVE outputs of the power and clock controller (doc/pwr.rst,
//   Wake and QACTIVE). No clock: QACTIVE must rise while every clock of the block is stopped.
// Function: sys_qactive_o is the OR of the subsystem busy hint, the debugger's power-up
//   request and each wake source enabled in PWR_WAKE_EN (TAP activity, a core's halted input
//   or Q-Channel request changed against its reference, APB select); core_qactive_o[i] is
//   the OR of the hub's wake of core i and the core's busy hint.
// Latency: none (combinational); the receiving controller synchronizes QACTIVE.
// Handshakes: none. QACTIVE has no role in the handshake: a glitch can at most cause a
//   spurious wake. Every term that matters while stopped is a level held until the exit (the
//   references are frozen in Q_STOPPED by the trace part).
// Crossings: the inputs come from the trace, system, TCK and core domains and from pins; the
//   output is asynchronous by the protocol. wake_en_i is quasi-static (PWR_WAKE_EN).
// State: none.
module idl_pwr_wake
  import idl_pwr_pkg::*;
#(
  parameter int unsigned NUM_CORES = 4  // cores
) (
  // busy hints and references (trace registers)
  input  logic                 sys_busy_i,      // subsystem busy hint
  input  logic [NUM_CORES-1:0] core_busy_i,     // core busy hints
  input  logic [NUM_CORES-1:0] halted_ref_i,    // halted as last seen awake
  input  logic [NUM_CORES-1:0] qreq_ref_i,      // core QREQn as last seen awake
  // wake sources
  input  logic                 dap_pwrup_i,     // power-up request (TCK register)
  input  logic                 jtag_active_i,   // debug-access activity (TCK register)
  input  logic [NUM_CORES-1:0] halted_iso_i,    // core halted, isolated (core domains)
  input  logic [NUM_CORES-1:0] core_qreq_ni,    // core Q-Channel requests (pins)
  input  logic                 apb_psel_i,      // APB select (pin)
  input  logic [NUM_CORES-1:0] wake_i,          // hub: halt held for quiesced core i
  input  logic [WAKE_W-1:0]    wake_en_i,       // PWR_WAKE_EN (frame 7)
  // QACTIVE
  output logic                 sys_qactive_o,   // subsystem active
  output logic [NUM_CORES-1:0] core_qactive_o   // core active
);

  // The power-up request is not masked: its acknowledge needs the subsystem awake.
  assign sys_qactive_o = sys_busy_i || dap_pwrup_i ||
                         (wake_en_i[WAKE_TAP] && jtag_active_i) ||
                         (wake_en_i[WAKE_HALTED] && |(halted_iso_i ^ halted_ref_i)) ||
                         (wake_en_i[WAKE_QREQ] && |(core_qreq_ni ^ qreq_ref_i)) ||
                         (wake_en_i[WAKE_APB] && apb_psel_i);
  assign core_qactive_o = wake_i | core_busy_i;

endmodule
