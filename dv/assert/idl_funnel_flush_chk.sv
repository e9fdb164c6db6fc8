// idl_funnel_flush_chk: concurrent assertions for idl_funnel_flush, bound by bind_trace.sv.
// Checks the flush protocol towards the sources: a request pulse lasts one cycle; no second
//   pulse to a source before its marker came back (marker_done_i); src_flush_sync_o is
//   stable from the cycle of the pulse until the marker returns; a power-controller done
//   pulse only answers an open power request; sink_flush_done_o is a single pulse.
module idl_funnel_flush_chk #(
  parameter int unsigned NUM_SOURCES = 9
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic [NUM_SOURCES-1:0] pwr_req_i,
  input logic [NUM_SOURCES-1:0] pwr_done_o,
  input logic                   sink_done_o,
  input logic [NUM_SOURCES-1:0] src_flush_req_o,
  input logic [NUM_SOURCES-1:0] src_flush_sync_o,
  input logic [NUM_SOURCES-1:0] marker_done_i
);
  logic [NUM_SOURCES-1:0] open_q;      // pulse sent, marker not yet back
  logic [NUM_SOURCES-1:0] pwr_open_q;  // power request not yet answered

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

  for (genvar k = 0; k < NUM_SOURCES; k++) begin : g_src
    a_req_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_flush_req_o[k] |=> !src_flush_req_o[k])
    else $error("idl_funnel_flush_chk: request %0d longer than one cycle", k);

    a_no_second :
    assert property (@(posedge clk_i) disable iff (!rst_ni) src_flush_req_o[k] |-> !open_q[k])
    else $error("idl_funnel_flush_chk: second request %0d before its marker", k);

    a_sync_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_q[k] && !$past(
      marker_done_i[k]
    ) |-> $stable(
      src_flush_sync_o[k]
    ))
    else $error("idl_funnel_flush_chk: SYNC level %0d changed during the flush", k);

    a_pwr_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pwr_done_o[k] |-> pwr_open_q[k] || pwr_req_i[k])
    else $error("idl_funnel_flush_chk: power done %0d without a request", k);
  end

endmodule
