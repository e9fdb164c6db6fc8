// idl_sync_pulse_chk: bound checker of idl_sync_pulse.
// Checks (source domain): no src_pulse_i while src_busy_o; busy is high the cycle after an
//   accepted pulse. (Destination domain): dst_pulse_o never high two cycles in a row.
// Cross-domain: events delivered never exceed events accepted and at most one is in flight;
//   while src_busy_o is low every accepted event has been delivered; an accepted event is
//   delivered within 3 destination edges out of reset, and src_busy_o falls within 2 source
//   edges of the delivery (counted on each side; comparing the counters of the other domain
//   is safe in simulation only).
module idl_sync_pulse_chk (
  input logic src_clk_i,    // source clock
  input logic src_rst_ni,   // source reset
  input logic src_pulse_i,  // event in
  input logic src_busy_o,   // busy
  input logic dst_clk_i,    // destination clock
  input logic dst_rst_ni,   // destination reset
  input logic dst_pulse_o   // event out
);

  int unsigned src_events_q;  // accepted events since source reset
  int unsigned dst_events_q;  // delivered events since destination reset

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_events_q <= 0;
    end else if (src_pulse_i && !src_busy_o) begin
      src_events_q <= src_events_q + 1;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_events_q <= 0;
    end else if (dst_pulse_o) begin
      dst_events_q <= dst_events_q + 1;
    end
  end

  int unsigned delivered;       // delivered, the current pulse included
  int unsigned dst_wait_q;      // destination edges out of reset with an event in flight
  int unsigned dst_wait_id_q;   // the event they were counted for (its number)
  int unsigned src_wait_q;      // source edges with src_busy_o after the delivery

  assign delivered = dst_events_q + 32'(dst_pulse_o);

  always_ff @(posedge dst_clk_i) begin
    if (src_events_q == delivered) begin
      dst_wait_q <= 0;
    end else if (dst_wait_id_q != src_events_q) begin
      dst_wait_id_q <= src_events_q;
      dst_wait_q    <= 32'(dst_rst_ni);
    end else if (dst_rst_ni) begin
      dst_wait_q <= dst_wait_q + 1;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_rst_ni && src_busy_o && src_events_q == delivered) begin
      src_wait_q <= src_wait_q + 1;
    end else begin
      src_wait_q <= 0;
    end
  end

  // A side reset alone while the other runs (not supported by the cell; the register bridge
  // recovers from it on its own) leaves the two sides' counts apart: the cross-domain checks
  // below are off from such a reset until both sides are in reset together again.
  logic src_rst_seen_q;  // src_rst_ni at the previous source edge
  logic dst_rst_seen_q;  // dst_rst_ni at the previous destination edge
  logic src_lone_q;      // the source entered reset while the destination ran
  logic dst_lone_q;      // the destination entered reset while the source ran
  logic lone_rst;

  always_ff @(posedge src_clk_i) begin
    src_rst_seen_q <= src_rst_ni;
    if (!src_rst_ni && !dst_rst_ni) begin
      src_lone_q <= 1'b0;
    end else if (src_rst_seen_q && !src_rst_ni && dst_rst_ni) begin
      src_lone_q <= 1'b1;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    dst_rst_seen_q <= dst_rst_ni;
    if (!src_rst_ni && !dst_rst_ni) begin
      dst_lone_q <= 1'b0;
    end else if (dst_rst_seen_q && !dst_rst_ni && src_rst_ni) begin
      dst_lone_q <= 1'b1;
    end
  end

  assign lone_rst = src_lone_q || dst_lone_q;

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_no_pulse_while_busy: assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    src_pulse_i |-> !src_busy_o)
    else $error("idl_sync_pulse_chk: src_pulse_i while src_busy_o");

  a_busy_after_pulse: assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    (src_pulse_i && !src_busy_o) |=> src_busy_o)
    else $error("idl_sync_pulse_chk: src_busy_o not high after a pulse");

  a_dst_single_cycle: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_pulse_o |=> !dst_pulse_o)
    else $error("idl_sync_pulse_chk: dst_pulse_o high two cycles in a row");

  a_no_extra_event: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni
                                                                      || !src_rst_ni)
    dst_events_q <= src_events_q)
    else $error("idl_sync_pulse_chk: more events delivered than accepted");

  a_one_in_flight: assert property (@(posedge dst_clk_i)
    disable iff (!dst_rst_ni || !src_rst_ni || lone_rst)
    src_events_q <= delivered + 1)
    else $error("idl_sync_pulse_chk: more than one event in flight");

  a_idle_delivered: assert property (@(posedge src_clk_i)
    disable iff (!src_rst_ni || !dst_rst_ni || lone_rst)
    !src_busy_o |-> src_events_q == delivered)
    else $error("idl_sync_pulse_chk: src_busy_o low with an event not delivered");

  a_dst_latency: assert property (@(posedge dst_clk_i)
    disable iff (!dst_rst_ni || !src_rst_ni || lone_rst)
    dst_wait_q <= 3)
    else $error("idl_sync_pulse_chk: event not delivered within 3 destination edges");

  a_busy_latency: assert property (@(posedge src_clk_i)
    disable iff (!src_rst_ni || !dst_rst_ni || lone_rst)
    src_wait_q <= 2)
    else $error("idl_sync_pulse_chk: src_busy_o high 2 source edges after the delivery");
  // verilog_format: on

endmodule
