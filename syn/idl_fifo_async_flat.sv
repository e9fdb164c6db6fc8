// idl_fifo_async_flat: synthesis top of idl_fifo_async for the per-unit timing run (make
//   synth-unit), with the word width and depth of the packetizer-to-funnel FIFO in
//   idl_src_link: W = FUNNEL_W + byte count + eop + marker, DEPTH 16 at FUNNEL_W 64 and 32
//   at FUNNEL_W 32 (the same formulas; keep them in step with idl_src_link).
// Function: wiring only; idl_fifo_async's function, latency and handshakes apply unchanged.
// Latency: none added. Handshakes: valid/ready on both sides; write side in the core clock,
//   read side in the trace clock.
module idl_fifo_async_flat #(
  parameter  int unsigned FUNNEL_W = 64,                              // funnel word width
  localparam int unsigned NB_W     = $clog2(FUNNEL_W / 8) + 1,        // byte count width
  localparam int unsigned W        = FUNNEL_W + NB_W + 2,             // FIFO word width
  localparam int unsigned DEPTH    = (FUNNEL_W == 64) ? 16 : 32,      // FIFO words
  localparam int unsigned CNT_W    = $clog2(DEPTH) + 1                // count width
) (
  // write domain (core clock)
  input  logic             wr_clk_i,    // write clock
  input  logic             wr_rst_ni,   // write synchronous reset
  input  logic             wr_valid_i,  // word offered
  output logic             wr_ready_o,  // space for a word
  input  logic [W-1:0]     wr_data_i,   // word
  output logic [CNT_W-1:0] wr_count_o,  // words held, write-side view
  // read domain (trace clock)
  input  logic             rd_clk_i,    // read clock
  input  logic             rd_rst_ni,   // read synchronous reset
  output logic             rd_valid_o,  // word available
  input  logic             rd_ready_i,  // word taken
  output logic [W-1:0]     rd_data_o,   // oldest word
  output logic [CNT_W-1:0] rd_count_o   // words held, read-side view
);

  if (FUNNEL_W != 32 && FUNNEL_W != 64) begin : g_param_check
    $error("idl_fifo_async_flat: FUNNEL_W must be 32 or 64");
  end

  idl_fifo_async #(
    .W    (W),
    .DEPTH(DEPTH)
  ) u_fifo (
    .wr_clk_i  (wr_clk_i),
    .wr_rst_ni (wr_rst_ni),
    .wr_valid_i(wr_valid_i),
    .wr_ready_o(wr_ready_o),
    .wr_data_i (wr_data_i),
    .wr_count_o(wr_count_o),
    .rd_clk_i  (rd_clk_i),
    .rd_rst_ni (rd_rst_ni),
    .rd_valid_o(rd_valid_o),
    .rd_ready_i(rd_ready_i),
    .rd_data_o (rd_data_o),
    .rd_count_o(rd_count_o)
  );

endmodule
