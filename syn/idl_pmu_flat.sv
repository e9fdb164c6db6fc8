// idl_pmu_flat: flat-port synthesis top of the performance monitor for the per-unit timing
//   run (make synth-unit UNIT=pmu). The flow cannot take interface ports at the top, so this
//   module carries the tracker events and the register port to ports of their own and
//   holds no logic.
// Function: wiring only; idl_pmu's function, latency and handshakes apply unchanged.
// Latency: none added. Handshakes: the reg_* ports are the idl_reg_if device side.
module idl_pmu_flat
  import idl_pkg::*;
#(
  parameter int unsigned HIST_BINS = 16,  // histogram bins per direction, 2..16
  localparam int unsigned TXN_W = $bits(axi_txn_t)
) (
  // clock and reset
  input  logic                   clk_i,             // system clock
  input  logic                   rst_ni,            // synchronous reset
  // tracker events
  input  logic                   rd_start_valid_i,  // AR handshake
  input  logic [TXN_W-1:0]       rd_start_txn_i,    // its payload
  input  logic                   rd_start_trk_i,    // tracked
  input  logic                   rd_done_valid_i,   // read done
  input  logic [TXN_W-1:0]       rd_done_txn_i,     // its payload
  input  logic [TXN_BYTES_W-1:0] rd_done_bytes_i,   // bytes read
  input  logic [AXI_RESP_W-1:0]  rd_done_resp_i,    // response
  input  logic [TXN_LAT_W-1:0]   rd_done_lat_i,     // latency
  input  logic                   rd_orphan_i,       // orphan R beat
  input  logic [TXN_OCC_W-1:0]   rd_occ_i,          // outstanding reads
  input  logic                   rd_open_i,         // read burst partly delivered
  input  logic                   wr_start_valid_i,  // AW handshake
  input  logic [TXN_W-1:0]       wr_start_txn_i,    // its payload
  input  logic                   wr_start_trk_i,    // tracked
  input  logic                   wr_done_valid_i,   // write done
  input  logic [TXN_W-1:0]       wr_done_txn_i,     // its payload
  input  logic [TXN_BYTES_W-1:0] wr_done_bytes_i,   // bytes written
  input  logic [AXI_RESP_W-1:0]  wr_done_resp_i,    // response
  input  logic [TXN_LAT_W-1:0]   wr_done_lat_i,     // latency
  input  logic                   wr_orphan_i,       // orphan B
  input  logic [TXN_OCC_W-1:0]   wr_occ_i,          // outstanding writes
  input  logic                   wr_open_i,         // write burst partly delivered
  // registers (frame offsets)
  input  logic                   reg_req_i,         // access request
  input  logic                   reg_we_i,          // write access
  input  logic [FRAME_OFS_W-1:0] reg_addr_i,        // byte offset
  input  logic [REG_DATA_W-1:0]  reg_wdata_i,       // write data
  input  logic [REG_STRB_W-1:0]  reg_wstrb_i,       // write strobes
  output logic                   reg_ack_o,         // completion pulse
  output logic [REG_DATA_W-1:0]  reg_rdata_o,       // read data
  output logic                   reg_err_o,         // error response
  // events out
  output logic [NUM_WIN-1:0]     win_hit_o,         // window hit pulses
  output logic                   lat_over_o,        // latency above threshold
  output logic                   cnt_ovf_o,         // counter overflow
  output logic                   idle_o             // idle
);

  idl_axi_evt_if evt ();
  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();

  assign evt.rd_start_valid   = rd_start_valid_i;
  assign evt.rd_start_txn     = axi_txn_t'(rd_start_txn_i);
  assign evt.rd_start_tracked = rd_start_trk_i;
  assign evt.rd_done_valid    = rd_done_valid_i;
  assign evt.rd_done_txn      = axi_txn_t'(rd_done_txn_i);
  assign evt.rd_done_bytes    = rd_done_bytes_i;
  assign evt.rd_done_resp     = rd_done_resp_i;
  assign evt.rd_done_lat      = rd_done_lat_i;
  assign evt.rd_orphan        = rd_orphan_i;
  assign evt.rd_occ           = rd_occ_i;
  assign evt.rd_burst_open    = rd_open_i;
  assign evt.wr_start_valid   = wr_start_valid_i;
  assign evt.wr_start_txn     = axi_txn_t'(wr_start_txn_i);
  assign evt.wr_start_tracked = wr_start_trk_i;
  assign evt.wr_done_valid    = wr_done_valid_i;
  assign evt.wr_done_txn      = axi_txn_t'(wr_done_txn_i);
  assign evt.wr_done_bytes    = wr_done_bytes_i;
  assign evt.wr_done_resp     = wr_done_resp_i;
  assign evt.wr_done_lat      = wr_done_lat_i;
  assign evt.wr_orphan        = wr_orphan_i;
  assign evt.wr_occ           = wr_occ_i;
  assign evt.wr_burst_open    = wr_open_i;

  assign regs.req    = reg_req_i;
  assign regs.we     = reg_we_i;
  assign regs.addr   = reg_addr_i;
  assign regs.wdata  = reg_wdata_i;
  assign regs.wstrb  = reg_wstrb_i;
  assign reg_ack_o   = regs.ack;
  assign reg_rdata_o = regs.rdata;
  assign reg_err_o   = regs.err;

  idl_pmu #(
    .HIST_BINS(HIST_BINS)
  ) u_pmu (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .evt       (evt),
    .niden_i   (1'b1),  // non-invasive debug enabled (doc/auth.rst)
    .regs      (regs),
    .win_hit_o (win_hit_o),
    .lat_over_o(lat_over_o),
    .cnt_ovf_o (cnt_ovf_o),
    .idle_o    (idle_o)
  );

endmodule
