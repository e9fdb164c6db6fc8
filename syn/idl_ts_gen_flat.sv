// idl_ts_gen_flat: flat-port synthesis top of the timestamp generator with the cross-die link
//   for the per-unit timing run (make synth-unit UNIT=ts_gen). The flow cannot take
//   interface ports at the top, so this module carries the register port to ports of its
//   own and holds no logic.
// Function: wiring only; idl_ts_gen's function, latency and handshakes apply unchanged.
// Latency: none added. Handshakes: the reg_* ports are the idl_reg_if device side.
module idl_ts_gen_flat
  import idl_pkg::*;
#(
  parameter int unsigned TS_LINK = 1  // cross-die link
) (
  // clock and reset
  input  logic                   clk_i,          // trace clock
  input  logic                   rst_ni,         // synchronous reset
  // registers (frame offsets)
  input  logic                   reg_req_i,      // access request
  input  logic                   reg_we_i,       // write access
  input  logic [FRAME_OFS_W-1:0] reg_addr_i,     // byte offset
  input  logic [REG_DATA_W-1:0]  reg_wdata_i,    // write data
  input  logic [REG_STRB_W-1:0]  reg_wstrb_i,    // write strobes
  output logic                   reg_ack_o,      // completion pulse
  output logic [REG_DATA_W-1:0]  reg_rdata_o,    // read data
  output logic                   reg_err_o,      // error response
  // control
  input  logic                   stop_i,         // hold the count
  input  logic                   wake_i,         // wake, one cycle
  // timestamp
  output logic [TS_W-1:0]        ts_o,           // binary count
  output logic [TS_W-1:0]        ts_gray_o,      // Gray register
  output logic                   ts_jump_o,      // jump flag
  // link
  output logic                   link_strobe_o,  // leader strobe
  output logic                   link_data_o,    // leader data
  input  logic                   link_strobe_i,  // follower strobe
  input  logic                   link_data_i,    // follower data
  output logic                   lock_loss_o     // lock-loss toggle
);

  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();

  assign regs.req    = reg_req_i;
  assign regs.we     = reg_we_i;
  assign regs.addr   = reg_addr_i;
  assign regs.wdata  = reg_wdata_i;
  assign regs.wstrb  = reg_wstrb_i;
  assign reg_ack_o   = regs.ack;
  assign reg_rdata_o = regs.rdata;
  assign reg_err_o   = regs.err;

  idl_ts_gen #(
    .TS_LINK(TS_LINK)
  ) u_ts_gen (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .regs         (regs),
    .stop_i       (stop_i),
    .wake_i       (wake_i),
    .ts_o         (ts_o),
    .ts_gray_o    (ts_gray_o),
    .ts_jump_o    (ts_jump_o),
    .link_strobe_o(link_strobe_o),
    .link_data_o  (link_data_o),
    .link_strobe_i(link_strobe_i),
    .link_data_i  (link_data_i),
    .lock_loss_o  (lock_loss_o)
  );

endmodule
