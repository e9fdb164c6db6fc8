// idl_funnel_flush: flush controller of the funnel, one small state machine per input.
// Function: collects flush requests (FUN_FLUSH write, sink stop for every usable input,
//   power controller per input); at the edge that takes a request it sets src_flush_sync_o
//   (the SYNC choice) and src_flush_req_o together, so the flag is valid with the pulse (the
//   top samples it with the pulse) and stable until the marker returns, and waits until the
//   formatter reports that input's flush marker written out (marker_done_i). busy_o gives
//   the input priority in the arbiter from the pulse on. A flush the power controller asked
//   for also holds the intake (hold_o) from its pulse until its marker is taken, for at most
//   HOLD_MAX cycles: meanwhile the arbiter starts no packet of an input that is not in flush.
// A request for an input already in flush joins it when it asks for no SYNC or the flush
//   in progress has one; otherwise (and in the cycle in which the marker completes) it is
//   queued and started right after the current one, so a second pulse never reaches a source
//   before its marker came back.
// A request for an input that is disabled (FUN_CTRL.EN or FUN_SRC_EN low), absent
//   (SRC_PRESENT) or a quiesced core's (off_i) and not in flush completes at once.
// Latency: pulse 1 cycle after the request; pwr_done_o in the cycle of marker_done_i (an AND
//   of registers with it), or 1 cycle after a request that completes at once.
//   sink_flush_done_o pulses when every input flushed for the sink is done.
module idl_funnel_flush #(
  parameter int unsigned NUM_SOURCES = 9,  // funnel inputs
  // Inputs whose source is built; an absent input never returns a marker.
  parameter logic [NUM_SOURCES-1:0] SRC_PRESENT = '1
) (
  // clock and reset (trace domain)
  input  logic                   clk_i,             // trace clock
  input  logic                   rst_ni,            // synchronous reset, active low
  // configuration
  input  logic                   en_i,              // FUN_CTRL.EN
  input  logic [NUM_SOURCES-1:0] src_en_i,          // FUN_SRC_EN
  input  logic [NUM_SOURCES-1:0] off_i,             // source stopped: a quiesced core
  // requests by register
  input  logic                   reg_req_i,         // pulse: FUN_FLUSH written
  input  logic [NUM_SOURCES-1:0] reg_mask_i,        // inputs named by the write
  input  logic                   reg_sync_i,        // with SYNC
  // requests by the sink (all enabled inputs, with SYNC)
  input  logic                   sink_req_i,        // pulse
  output logic                   sink_done_o,       // pulse: all of them done
  // requests by the power controller (per input, with SYNC)
  input  logic [NUM_SOURCES-1:0] pwr_req_i,         // pulses
  output logic [NUM_SOURCES-1:0] pwr_done_o,        // pulses
  // to the sources (pulse synchronized by the top into each source domain)
  output logic [NUM_SOURCES-1:0] src_flush_req_o,   // one-cycle pulses
  output logic [NUM_SOURCES-1:0] src_flush_sync_o,  // SYNC, from before the pulse to marker
  // funnel datapath
  input  logic [NUM_SOURCES-1:0] marker_done_i,     // pulse: marker of input written out
  input  logic [NUM_SOURCES-1:0] marker_taken_i,    // the arbiter takes the input's marker
  output logic [NUM_SOURCES-1:0] busy_o,            // flush in progress (arbiter priority)
  output logic                   hold_o             // a power flush holds the intake
);

  // A power flush's hold of the intake ends with its marker taken, or after this many cycles
  // (a source that does not answer stalls the other inputs no longer than that).
  localparam int unsigned HOLD_W = 6;
  localparam logic [HOLD_W-1:0] HOLD_MAX = '1;

  typedef enum logic {
    FL_IDLE,  // no flush
    FL_WAIT   // pulse sent, waiting for the flush marker
  } fl_state_e;

  logic                   sink_active_q;  // a sink flush is in progress
  logic                   sink_active_d;
  logic                   sink_done_d;
  logic [NUM_SOURCES-1:0] own_sink;       // input still owes the sink flush
  logic [NUM_SOURCES-1:0] pwr_now_d;      // pulse: request completing at once
  logic [NUM_SOURCES-1:0] pwr_now_q;
  logic [NUM_SOURCES-1:0] pwr_mk;         // the marker of a power flush completes now
  logic [NUM_SOURCES-1:0] src_req_d;
  logic [NUM_SOURCES-1:0] src_req_q;
  logic [NUM_SOURCES-1:0] own_pwr_next;   // the flush in progress next cycle is the power's
  logic [NUM_SOURCES-1:0] hold_q;         // per input: its power flush holds the intake
  logic [NUM_SOURCES-1:0] hold_d;
  logic [NUM_SOURCES-1:0] hold_set;       // a power flush sends its pulse now
  logic [HOLD_W-1:0]      hold_cnt_q;     // cycles since the last hold started, saturating
  logic                   hold_end;       // the hold has lasted HOLD_MAX cycles

  if (NUM_SOURCES < 1) begin : g_param_check
    $error("idl_funnel_flush: NUM_SOURCES must be at least 1");
  end

  for (genvar k = 0; k < NUM_SOURCES; k++) begin : g_src
    fl_state_e state_q;
    fl_state_e state_d;
    logic      sync_q;        // flush in progress asks for SYNC
    logic      sync_d;
    logic      own_sink_q;    // requested by the sink
    logic      own_sink_d;
    logic      own_pwr_q;     // requested by the power controller
    logic      own_pwr_d;
    logic      pend_q;        // a further flush is queued
    logic      pend_d;
    logic      pend_sync_q;   // ... and asks for SYNC
    logic      pend_sync_d;
    logic      pend_sink_q;
    logic      pend_sink_d;
    logic      pend_pwr_q;
    logic      pend_pwr_d;
    logic      rq;            // any request this cycle
    logic      rq_sync;       // a request that asks for SYNC
    logic      rq_sink;
    logic      rq_pwr;
    logic      rq_join;       // the request joins the flush in progress
    logic      usable;        // enabled and its source running, so its marker will be read

    // A quiesced core's clock is gated until its channel leaves Q_EXIT: a pulse would not be
    // answered before then, and that core was flushed with SYNC by its own quiesce.
    assign usable  = en_i & src_en_i[k] & SRC_PRESENT[k] & ~off_i[k];
    assign rq_sink = sink_req_i & usable;
    assign rq_pwr  = pwr_req_i[k];
    assign rq      = (reg_req_i & reg_mask_i[k]) | rq_sink | rq_pwr;
    assign rq_sync = (reg_req_i & reg_mask_i[k] & reg_sync_i) | rq_sink | rq_pwr;
    // In the marker's cycle the flush in progress is complete: nothing joins it.
    assign rq_join = rq && (!rq_sync || sync_q) && !pend_q &&
                     !(state_q == FL_WAIT && marker_done_i[k]);

    always_comb begin
      state_d       = state_q;
      sync_d        = sync_q;
      own_sink_d    = own_sink_q;
      own_pwr_d     = own_pwr_q;
      pend_d        = pend_q;
      pend_sync_d   = pend_sync_q;
      pend_sink_d   = pend_sink_q;
      pend_pwr_d    = pend_pwr_q;
      pwr_now_d[k]  = 1'b0;
      pwr_mk[k]     = 1'b0;
      src_req_d[k]  = 1'b0;
      unique case (state_q)
        FL_IDLE: begin
          if (rq && usable) begin
            state_d      = FL_WAIT;
            src_req_d[k] = 1'b1;
            sync_d       = rq_sync;
            own_sink_d   = rq_sink;
            own_pwr_d    = rq_pwr;
          end else if (rq) begin
            pwr_now_d[k] = rq_pwr;
          end
        end
        FL_WAIT: begin
          // Join the flush in progress, or queue one behind it.
          if (rq_join) begin
            own_sink_d = own_sink_q | rq_sink;
            own_pwr_d  = own_pwr_q | rq_pwr;
          end else if (rq) begin
            pend_d      = 1'b1;
            pend_sync_d = pend_sync_q | rq_sync;
            pend_sink_d = pend_sink_q | rq_sink;
            pend_pwr_d  = pend_pwr_q | rq_pwr;
          end
          if (marker_done_i[k]) begin
            pwr_mk[k]  = own_pwr_q;
            own_sink_d = 1'b0;
            own_pwr_d  = 1'b0;
            state_d    = FL_IDLE;
            if (pend_d) begin
              state_d      = FL_WAIT;
              src_req_d[k] = 1'b1;
              sync_d       = pend_sync_d;
              own_sink_d  = pend_sink_d;
              own_pwr_d   = pend_pwr_d;
              pend_d      = 1'b0;
              pend_sync_d = 1'b0;
              pend_sink_d = 1'b0;
              pend_pwr_d  = 1'b0;
            end
          end
        end
        default: state_d = FL_IDLE;
      endcase
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        state_q     <= FL_IDLE;
        sync_q      <= 1'b0;
        own_sink_q  <= 1'b0;
        own_pwr_q   <= 1'b0;
        pend_q      <= 1'b0;
        pend_sync_q <= 1'b0;
        pend_sink_q <= 1'b0;
        pend_pwr_q  <= 1'b0;
      end else begin
        state_q     <= state_d;
        sync_q      <= sync_d;
        own_sink_q  <= own_sink_d;
        own_pwr_q   <= own_pwr_d;
        pend_q      <= pend_d;
        pend_sync_q <= pend_sync_d;
        pend_sink_q <= pend_sink_d;
        pend_pwr_q  <= pend_pwr_d;
      end
    end

    assign own_pwr_next[k]     = own_pwr_d;
    assign own_sink[k]         = own_sink_q | pend_sink_q;
    assign busy_o[k]           = (state_q != FL_IDLE);
    assign src_flush_sync_o[k] = sync_q;
  end

  // Sink flush: done once no input owes it; with no enabled input, done at once.
  always_comb begin
    sink_active_d = sink_active_q;
    sink_done_d   = 1'b0;
    if (sink_req_i) begin
      sink_active_d = 1'b1;
    end else if (sink_active_q && own_sink == '0) begin
      sink_active_d = 1'b0;
      sink_done_d   = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sink_active_q <= 1'b0;
      sink_done_o   <= 1'b0;
      pwr_now_q     <= '0;
      src_req_q     <= '0;
    end else begin
      sink_active_q <= sink_active_d;
      sink_done_o   <= sink_done_d;
      pwr_now_q     <= pwr_now_d;
      src_req_q     <= src_req_d;
    end
  end

  // Intake hold of power flushes: set with the pulse, cleared when the marker is taken (or
  // the flush completes), all cleared after HOLD_MAX cycles without a new one.
  assign hold_set = src_req_d & own_pwr_next;
  assign hold_end = (hold_cnt_q == HOLD_MAX);
  assign hold_d   = hold_set |
                    (hold_q & ~marker_taken_i & ~marker_done_i & {NUM_SOURCES{!hold_end}});

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q     <= '0;
      hold_cnt_q <= '0;
    end else begin
      hold_q <= hold_d;
      if (hold_set != '0) begin
        hold_cnt_q <= '0;
      end else if (hold_q != '0 && !hold_end) begin
        hold_cnt_q <= hold_cnt_q + 1'b1;
      end
    end
  end

  assign hold_o = (hold_q != '0);

  // A marker completion reaches the power controller in its own cycle: marker_done_i is the
  // formatter's pulse in the cycle the last word before the marker point leaves, and the
  // power controller takes the done at the edge that ends that cycle.
  assign pwr_done_o      = pwr_mk | pwr_now_q;
  assign src_flush_req_o = src_req_q;

endmodule
