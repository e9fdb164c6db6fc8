// idl_sync_pulse_chk: bound checker of idl_sync_pulse.
// Checks (source domain): no src_pulse_i while src_busy_o; busy is high the cycle after an
//   accepted pulse. (Destination domain): dst_pulse_o never high two cycles in a row.
// Cross-domain: events delivered never exceed events accepted (counted on each side; the
//   comparison is made in the destination domain on the counters, which is safe in
//   simulation only).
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
  // verilog_format: on

endmodule
