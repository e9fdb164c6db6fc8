// idl_funnel_flat: flat-port synthesis top of idl_funnel for the per-unit timing run (make
//   synth-unit). The flow cannot take interface ports at the top, so this module carries
//   every interface signal of idl_funnel to a port of its own and holds no logic. Every
//   input is built (SRC_PRESENT all ones), so no input logic is removed as constant.
// Function: wiring only; idl_funnel's function, latency and handshakes apply unchanged.
// Latency: none added. Handshakes: in_* (one link per source) and out_* are valid/ready;
//   the flush requests and completions are pulses; the reg_* ports are the idl_reg_if
//   device side.
module idl_funnel_flat
  import idl_pkg::*;
#(
  parameter  int unsigned NUM_CORES   = 4,                          // instruction sources
  parameter  int unsigned NUM_TAPS    = 4,                          // bus sources
  parameter  int unsigned W           = 64,                         // word width (FUNNEL_W)
  localparam int unsigned NUM_SOURCES = NUM_CORES + NUM_TAPS + 1,   // funnel inputs
  localparam int unsigned NB_W        = $clog2(W / 8) + 1           // byte count width
) (
  // clock and reset (trace domain)
  input  logic                                  clk_i,              // trace clock
  input  logic                                  rst_ni,             // synchronous reset
  // inputs from the FIFOs' read sides, one link per source
  input  logic [NUM_SOURCES-1:0]                in_valid_i,         // word offered
  output logic [NUM_SOURCES-1:0]                in_ready_o,         // word taken
  input  logic [NUM_SOURCES-1:0][W-1:0]         in_data_i,          // word bytes
  input  logic [NUM_SOURCES-1:0][NB_W-1:0]      in_nbytes_i,        // valid bytes
  input  logic [NUM_SOURCES-1:0]                in_eop_i,           // last word of a packet
  input  logic [NUM_SOURCES-1:0]                in_marker_i,        // flush marker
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
  // flush towards the sources
  output logic [NUM_SOURCES-1:0]                src_flush_req_o,    // pulses
  output logic [NUM_SOURCES-1:0]                src_flush_sync_o,   // levels
  // flush from the on-chip sink
  input  logic                                  sink_flush_req_i,   // pulse
  output logic                                  sink_flush_done_o,  // pulse
  // flush from the power controller
  input  logic [NUM_SOURCES-1:0]                pwr_flush_req_i,    // pulses
  output logic [NUM_SOURCES-1:0]                pwr_flush_done_o,   // pulses
  // status
  output logic                                  empty_o,            // nothing held
  input  logic [NUM_CORES-1:0]                  pwr_core_off_i,     // core quiesced
  output logic                                  pwr_empty_o,        // nothing to take
  output logic [NUM_SOURCES-1:0]                pwr_tail_o,         // input needs a flush
  output logic [NUM_SOURCES-1:0]                pwr_usable_o        // a flush returns a marker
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

  assign in.valid   = in_valid_i;
  assign in_ready_o = in.ready;
  assign in.data    = in_data_i;
  assign in.nbytes  = in_nbytes_i;
  assign in.eop     = in_eop_i;
  assign in.marker  = in_marker_i;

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
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .in               (in),
    .out              (out),
    .regs             (regs),
    .src_flush_req_o  (src_flush_req_o),
    .src_flush_sync_o (src_flush_sync_o),
    .sink_flush_req_i (sink_flush_req_i),
    .sink_flush_done_o(sink_flush_done_o),
    .pwr_flush_req_i  (pwr_flush_req_i),
    .pwr_flush_done_o (pwr_flush_done_o),
    .empty_o          (empty_o),
    .pwr_core_off_i   (pwr_core_off_i),
    .pwr_empty_o      (pwr_empty_o),
    .pwr_tail_o       (pwr_tail_o),
    .pwr_usable_o     (pwr_usable_o)
  );

endmodule
