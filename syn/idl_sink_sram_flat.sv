// idl_sink_sram_flat: flat-port synthesis top of idl_sink_sram for the per-unit timing run
//   (make synth-unit). The flow cannot take interface ports at the top, so this module
//   carries every interface signal of idl_sink_sram to a port of its own and holds no logic.
// Function: wiring only; idl_sink_sram's function, latency and handshakes apply unchanged.
// Latency: none added. Handshakes: in_* is valid/ready; flush_req_o and flush_done_i are
//   pulses; the reg_* ports are the idl_reg_if device side.
module idl_sink_sram_flat
  import idl_pkg::*;
#(
  parameter  int unsigned W          = 64,                 // word width (FUNNEL_W)
  parameter  int unsigned SINK_BYTES = 32768,              // SRAM size in bytes
  localparam int unsigned NB_W       = $clog2(W / 8) + 1   // byte count width
) (
  // clock and reset (trace domain)
  input  logic                   clk_i,         // trace clock
  input  logic                   rst_ni,        // synchronous reset
  // words from the funnel
  input  logic                   in_valid_i,    // word offered
  output logic                   in_ready_o,    // word taken
  input  logic [W-1:0]           in_data_i,     // word bytes
  input  logic [NB_W-1:0]        in_nbytes_i,   // valid bytes (unused)
  input  logic                   in_eop_i,      // last word of a packet (unused)
  input  logic                   in_marker_i,   // flush marker (unused)
  // trigger
  input  logic                   trig_i,        // trigger pulse
  // register frame
  input  logic                   reg_req_i,     // access request
  input  logic                   reg_we_i,      // write access
  input  logic [FRAME_OFS_W-1:0] reg_addr_i,    // byte offset
  input  logic [REG_DATA_W-1:0]  reg_wdata_i,   // write data
  input  logic [REG_STRB_W-1:0]  reg_wstrb_i,   // write strobes
  output logic                   reg_ack_o,     // completion pulse
  output logic [REG_DATA_W-1:0]  reg_rdata_o,   // read data
  output logic                   reg_err_o,     // error response
  // flush of every source
  output logic                   flush_req_o,   // pulse
  input  logic                   flush_done_i,  // pulse
  // status
  output logic                   thresh_o,      // fill at or above the threshold
  output logic                   idle_o         // nothing buffered or in progress
);

  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) in ();
  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();

  assign in.valid   = in_valid_i;
  assign in_ready_o = in.ready;
  assign in.data    = in_data_i;
  assign in.nbytes  = in_nbytes_i;
  assign in.eop     = in_eop_i;
  assign in.marker  = in_marker_i;

  assign regs.req    = reg_req_i;
  assign regs.we     = reg_we_i;
  assign regs.addr   = reg_addr_i;
  assign regs.wdata  = reg_wdata_i;
  assign regs.wstrb  = reg_wstrb_i;
  assign reg_ack_o   = regs.ack;
  assign reg_rdata_o = regs.rdata;
  assign reg_err_o   = regs.err;

  idl_sink_sram #(
    .W         (W),
    .SINK_BYTES(SINK_BYTES)
  ) u_sink_sram (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in          (in),
    .trig_i      (trig_i),
    .regs        (regs),
    .flush_req_o (flush_req_o),
    .flush_done_i(flush_done_i),
    .thresh_o    (thresh_o),
    .idle_o      (idle_o)
  );

endmodule
