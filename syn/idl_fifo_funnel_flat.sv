// idl_fifo_funnel_flat: synthesis top of the trace-domain input of the block for the per-unit
//   timing run (make synth-unit): one idl_fifo_async per funnel input (word width and depth
//   as in idl_src_link) with its read side on idl_funnel, so that the paths from the FIFO
//   read registers through the funnel's arbitration back to the FIFO read pointers, and from
//   the FIFO storage through the funnel's input multiplexer, are timed as assembled. Every
//   input is built (SRC_PRESENT all ones). All write sides share one core clock port.
// Function: wiring only; the units' function, latency and handshakes apply unchanged.
// Latency: none added. Handshakes: wr_* valid/ready per source (core clock); out_* valid/
//   ready (trace clock); flush pulses and the reg_* ports as on idl_funnel.
module idl_fifo_funnel_flat
  import idl_pkg::*;
#(
  parameter  int unsigned NUM_CORES   = 4,                          // instruction sources
  parameter  int unsigned NUM_TAPS    = 4,                          // bus sources
  parameter  int unsigned W           = 64,                         // word width (FUNNEL_W)
  localparam int unsigned NUM_SOURCES = NUM_CORES + NUM_TAPS + 1,   // funnel inputs
  localparam int unsigned NB_W        = $clog2(W / 8) + 1,          // byte count width
  localparam int unsigned FIFO_W      = W + NB_W + 2,               // {data, nbytes, eop, marker}
  localparam int unsigned FIFO_DEPTH  = (W == 64) ? 16 : 32,        // as in idl_src_link
  localparam int unsigned CNT_W       = $clog2(FIFO_DEPTH) + 1      // FIFO count width
) (
  // clocks and resets
  input  logic                                  core_clk_i,         // write clock
  input  logic                                  core_rst_ni,        // write reset
  input  logic                                  trace_clk_i,        // read and funnel clock
  input  logic                                  trace_rst_ni,       // trace reset
  // FIFO write sides, one per source
  input  logic [NUM_SOURCES-1:0]                wr_valid_i,         // word offered
  output logic [NUM_SOURCES-1:0]                wr_ready_o,         // space for a word
  input  logic [NUM_SOURCES-1:0][FIFO_W-1:0]    wr_data_i,          // {data, nbytes, eop, marker}
  output logic [NUM_SOURCES-1:0][CNT_W-1:0]     wr_count_o,         // write-side count
  // output stream to the sinks
  output logic                                  out_valid_o,        // word offered
  input  logic                                  out_ready_i,        // word taken
  output logic [W-1:0]                          out_data_o,         // word bytes
  output logic [NB_W-1:0]                       out_nbytes_o,       // valid bytes
  output logic                                  out_eop_o,          // always 0
  output logic                                  out_marker_o,       // always 0
  // register frame
  input  logic                                  reg_req_i,          // access request
  input  logic                                  reg_we_i,           // write access
  input  logic [FRAME_OFS_W-1:0]                reg_addr_i,         // byte offset
  input  logic [REG_DATA_W-1:0]                 reg_wdata_i,        // write data
  input  logic [REG_STRB_W-1:0]                 reg_wstrb_i,        // write strobes
  output logic                                  reg_ack_o,          // completion pulse
  output logic [REG_DATA_W-1:0]                 reg_rdata_o,        // read data
  output logic                                  reg_err_o,          // error response
  // flush
  output logic [NUM_SOURCES-1:0]                src_flush_req_o,    // pulses
  output logic [NUM_SOURCES-1:0]                src_flush_sync_o,   // levels
  input  logic                                  sink_flush_req_i,   // pulse
  output logic                                  sink_flush_done_o,  // pulse
  input  logic [NUM_SOURCES-1:0]                pwr_flush_req_i,    // pulses
  output logic [NUM_SOURCES-1:0]                pwr_flush_done_o,   // pulses
  // status
  output logic                                  empty_o             // nothing held
);

  idl_word_if #(
    .W        (W),
    .NUM_LINKS(NUM_SOURCES)
  ) in ();
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) out ();
  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();

  for (genvar k = 0; k < NUM_SOURCES; k++) begin : g_src
    logic [FIFO_W-1:0] rd_data;
    logic [CNT_W-1:0]  rd_count;
    idl_fifo_async #(
      .W    (FIFO_W),
      .DEPTH(FIFO_DEPTH)
    ) u_fifo (
      .wr_clk_i  (core_clk_i),
      .wr_rst_ni (core_rst_ni),
      .wr_valid_i(wr_valid_i[k]),
      .wr_ready_o(wr_ready_o[k]),
      .wr_data_i (wr_data_i[k]),
      .wr_count_o(wr_count_o[k]),
      .rd_clk_i  (trace_clk_i),
      .rd_rst_ni (trace_rst_ni),
      .rd_valid_o(in.valid[k]),
      .rd_ready_i(in.ready[k]),
      .rd_data_o (rd_data),
      .rd_count_o(rd_count)
    );
    assign {in.data[k], in.nbytes[k], in.eop[k], in.marker[k]} = rd_data;
    logic unused_count;
    assign unused_count = ^rd_count;
  end

  assign out_valid_o  = out.valid;
  assign out.ready    = out_ready_i;
  assign out_data_o   = out.data;
  assign out_nbytes_o = out.nbytes;
  assign out_eop_o    = out.eop;
  assign out_marker_o = out.marker;

  assign regs.req    = reg_req_i;
  assign regs.we     = reg_we_i;
  assign regs.addr   = reg_addr_i;
  assign regs.wdata  = reg_wdata_i;
  assign regs.wstrb  = reg_wstrb_i;
  assign reg_ack_o   = regs.ack;
  assign reg_rdata_o = regs.rdata;
  assign reg_err_o   = regs.err;

  idl_funnel #(
    .NUM_CORES  (NUM_CORES),
    .NUM_TAPS   (NUM_TAPS),
    .W          (W),
    .SRC_PRESENT('1)
  ) u_funnel (
    .clk_i            (trace_clk_i),
    .rst_ni           (trace_rst_ni),
    .in               (in),
    .out              (out),
    .regs             (regs),
    .src_flush_req_o  (src_flush_req_o),
    .src_flush_sync_o (src_flush_sync_o),
    .sink_flush_req_i (sink_flush_req_i),
    .sink_flush_done_o(sink_flush_done_o),
    .pwr_flush_req_i  (pwr_flush_req_i),
    .pwr_flush_done_o (pwr_flush_done_o),
    .empty_o          (empty_o)
  );

endmodule
