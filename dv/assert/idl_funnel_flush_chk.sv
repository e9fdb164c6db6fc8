// idl_funnel_flush_chk: concurrent assertions for the flush protocol of idl_funnel (doc/funnel.rst,
//   Flush protocol), bound to idl_funnel by bind_trace.sv; it reads the funnel's flush ports,
//   the FUN_FLUSH request of its register block and the enables in force.
// Usable: FUN_CTRL.EN, FUN_SRC_EN[k] and SRC_PRESENT[k] set and, for a core's input,
//   pwr_core_off_i[k] low, in the cycle of the request. In flush: from the pulse until the
//   marker returns (marker_done), that cycle included.
// Checks: a request pulse lasts one cycle; no second pulse to a source before its marker came
//   back; src_flush_sync_o is stable from the cycle of the pulse until the marker returns; a
//   power done only answers an open power request; sink_flush_done_o is a single pulse. For an
//   input not in flush: a request (FUN_FLUSH naming it, a sink flush while it is usable, or a
//   power request) pulses it in the next cycle when it is usable; when it is not usable no
//   pulse follows in the next cycle (a_off_no_pulse for a core marked off, a_disabled_no_pulse
//   for an input disabled or absent), and a power request is done in the next cycle.
module idl_funnel_flush_chk #(
  parameter  int unsigned                NUM_CORES   = 4,
  parameter  int unsigned                NUM_TAPS    = 4,
  parameter  logic [NUM_CORES+NUM_TAPS:0] SRC_PRESENT = '1,
  localparam int unsigned                NUM_SOURCES = NUM_CORES + NUM_TAPS + 1
) (
  input logic                   clk_i,             // trace clock
  input logic                   rst_ni,            // synchronous reset
  input logic                   en,                // FUN_CTRL.EN in force
  input logic [NUM_SOURCES-1:0] src_en,            // FUN_SRC_EN in force
  input logic [NUM_CORES-1:0]   core_off,          // pwr_core_off_i: core i's channel quiesced
  input logic                   reg_req,           // FUN_FLUSH written
  input logic [NUM_SOURCES-1:0] reg_mask,          // inputs named by the write
  input logic                   sink_req_i,        // sink_flush_req_i
  input logic                   sink_done_o,       // sink_flush_done_o
  input logic [NUM_SOURCES-1:0] pwr_req_i,         // pwr_flush_req_i
  input logic [NUM_SOURCES-1:0] pwr_done_o,        // pwr_flush_done_o
  input logic [NUM_SOURCES-1:0] src_flush_req_o,   // pulses to the sources
  input logic [NUM_SOURCES-1:0] src_flush_sync_o,  // SYNC levels to the sources
  input logic [NUM_SOURCES-1:0] marker_done_i      // the input's flush marker written out
);
  logic [NUM_SOURCES-1:0] open_q;      // pulse sent, marker not yet back
  logic [NUM_SOURCES-1:0] pwr_open_q;  // power request not yet answered
  logic [NUM_SOURCES-1:0] in_flush;    // from the pulse until the marker's cycle
  logic [NUM_SOURCES-1:0] off_src;     // the input is a core marked off
  logic [NUM_SOURCES-1:0] enabled;     // enabled and present
  logic [NUM_SOURCES-1:0] usable;      // a flush of the input returns a marker
  logic [NUM_SOURCES-1:0] rq;          // a request for the input in this cycle

  assign in_flush = open_q | src_flush_req_o;
  assign off_src  = {{(NUM_SOURCES - NUM_CORES) {1'b0}}, core_off};
  assign enabled  = {NUM_SOURCES{en}} & src_en & SRC_PRESENT;
  assign usable   = enabled & ~off_src;
  // The sink flush covers every usable input.
  assign rq       = ({NUM_SOURCES{reg_req}} & reg_mask) | ({NUM_SOURCES{sink_req_i}} & usable) |
                    pwr_req_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q     <= '0;
      pwr_open_q <= '0;
    end else begin
      open_q     <= (open_q | src_flush_req_o) & ~(marker_done_i & open_q);
      pwr_open_q <= (pwr_open_q | pwr_req_i) & ~pwr_done_o;
    end
  end

  a_sink_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sink_done_o |=> !sink_done_o)
  else $error("idl_funnel_flush_chk: sink done longer than one cycle");

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  for (genvar k = 0; k < NUM_SOURCES; k++) begin : g_src
    a_req_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_flush_req_o[k] |=> !src_flush_req_o[k])
      else $error("idl_funnel_flush_chk: request %0d longer than one cycle", k);

    a_no_second: assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_flush_req_o[k] |-> !open_q[k])
      else $error("idl_funnel_flush_chk: second request %0d before its marker", k);

    a_sync_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q[k] && !$past(marker_done_i[k]) |-> $stable(src_flush_sync_o[k]))
      else $error("idl_funnel_flush_chk: SYNC level %0d changed during the flush", k);

    a_pwr_done: assert property (@(posedge clk_i) disable iff (!rst_ni)
      pwr_done_o[k] |-> pwr_open_q[k] || pwr_req_i[k])
      else $error("idl_funnel_flush_chk: power done %0d without a request", k);

    // Idle input, request: the pulse is high in the next cycle.
    a_idle_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !in_flush[k] && usable[k] && rq[k] |=> src_flush_req_o[k])
      else $error("idl_funnel_flush_chk: request for usable input %0d not in flush: no pulse",
                  k);

    // Not usable and not in flush: completes at once, with no pulse to the source.
    a_disabled_no_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !in_flush[k] && !enabled[k] |=> !src_flush_req_o[k])
      else $error("idl_funnel_flush_chk: pulse to input %0d, disabled or absent, not in flush",
                  k);

    a_pwr_at_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !in_flush[k] && !usable[k] && pwr_req_i[k] |=> pwr_done_o[k])
      else $error("idl_funnel_flush_chk: power request for input %0d, not usable: no done %s",
                  k, "in the next cycle");
  end

  for (genvar i = 0; i < NUM_CORES; i++) begin : g_core
    a_off_no_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !in_flush[i] && core_off[i] |=> !src_flush_req_o[i])
      else $error("idl_funnel_flush_chk: pulse to core %0d, marked off in the request's cycle",
                  i);
  end
  // verilog_format: on

endmodule
