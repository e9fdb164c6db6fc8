// idl_axi_tracker_flat: flat-port synthesis top of the tap capture register and the
//   outstanding tracker for the per-unit timing run (make synth-unit UNIT=axi_tracker). The
//   flow cannot take interface ports at the top, so this module carries the tap's signals
//   and the events to ports of their own and holds no logic of its own; the capture register
//   is included so that the tracker's inputs come from registers as in idl_tap_trace.
// Function: wiring only; idl_axi_capture and idl_axi_tracker apply unchanged.
// Latency: capture 1 cycle, tracker TRK_LAT. Handshakes: none (passive tap, no ready).
module idl_axi_tracker_flat
  import idl_pkg::*;
#(
  parameter int unsigned MAX_OUTSTANDING = 16,  // reads and writes outstanding, 1..16
  localparam int unsigned TXN_W = $bits(axi_txn_t),
  localparam int unsigned ENT_W = 16,  // idl_axi_evt_if TRK_ENT_MAX
  localparam int unsigned ORD_W = 8    // idl_axi_evt_if TRK_CNT_W
) (
  // clock and reset
  input  logic                   clk_i,             // system clock
  input  logic                   rst_ni,            // synchronous reset
  input  logic                   en_i,              // capture and tracking enabled
  // tap: write address channel
  input  logic                   awvalid_i,         // valid
  input  logic                   awready_i,         // ready
  input  logic [TXN_W-1:0]       aw_i,              // payload as axi_txn_t
  // tap: write data channel
  input  logic                   wvalid_i,          // valid
  input  logic                   wready_i,          // ready
  input  logic [AXI_DATA_W-1:0]  wdata_i,           // data
  input  logic [AXI_STRB_W-1:0]  wstrb_i,           // strobes
  input  logic                   wlast_i,           // last beat
  // tap: write response channel
  input  logic                   bvalid_i,          // valid
  input  logic                   bready_i,          // ready
  input  logic [AXI_ID_W-1:0]    bid_i,             // ID
  input  logic [AXI_RESP_W-1:0]  bresp_i,           // response
  // tap: read address channel
  input  logic                   arvalid_i,         // valid
  input  logic                   arready_i,         // ready
  input  logic [TXN_W-1:0]       ar_i,              // payload as axi_txn_t
  // tap: read data channel
  input  logic                   rvalid_i,          // valid
  input  logic                   rready_i,          // ready
  input  logic [AXI_ID_W-1:0]    rid_i,             // ID
  input  logic [AXI_DATA_W-1:0]  rdata_i,           // data
  input  logic [AXI_RESP_W-1:0]  rresp_i,           // response
  input  logic                   rlast_i,           // last beat
  // read events
  output logic                   rd_start_valid_o,  // AR handshake
  output logic [TXN_W-1:0]       rd_start_txn_o,    // its payload
  output logic                   rd_start_trk_o,    // tracked
  output logic                   rd_done_valid_o,   // last R beat of a tracked read
  output logic [TXN_W-1:0]       rd_done_txn_o,     // payload recorded at the start
  output logic [TXN_BYTES_W-1:0] rd_done_bytes_o,   // bytes read
  output logic [AXI_RESP_W-1:0]  rd_done_resp_o,    // burst response
  output logic [TXN_LAT_W-1:0]   rd_done_lat_o,     // latency
  output logic                   rd_orphan_o,       // orphan R beat
  output logic                   rd_preen_o,        // pre-enable R beat
  output logic [TXN_OCC_W-1:0]   rd_occ_o,          // outstanding reads
  output logic                   rd_open_o,         // a read burst partly delivered
  // write events
  output logic                   wr_start_valid_o,  // AW handshake
  output logic [TXN_W-1:0]       wr_start_txn_o,    // its payload
  output logic                   wr_start_trk_o,    // tracked
  output logic                   wr_done_valid_o,   // B of a tracked write
  output logic [TXN_W-1:0]       wr_done_txn_o,     // payload recorded at the start
  output logic [TXN_BYTES_W-1:0] wr_done_bytes_o,   // strobe bits set
  output logic [AXI_RESP_W-1:0]  wr_done_resp_o,    // B response
  output logic [TXN_LAT_W-1:0]   wr_done_lat_o,     // latency
  output logic                   wr_done_early_o,   // B before the last data beat
  output logic                   wr_orphan_o,       // orphan B
  output logic                   wr_preen_o,        // pre-enable B
  output logic [TXN_OCC_W-1:0]   wr_occ_o,          // outstanding writes
  output logic                   wr_open_o,         // a write burst partly delivered
  // address-filter outputs (doc/filter.rst, Pipeline and tracker additions)
  output logic [ENT_W-1:0]          rd_start_idx_o,    // entry of a tracked AR, one-hot
  output logic [ENT_W-1:0]          rd_own_o,          // entry of the R beat, or zero
  output logic [ENT_W-1:0]          wr_start_idx_o,    // entry of a tracked AW, one-hot
  output logic [ENT_W-1:0]          wr_own_o,          // entry of the B, or zero
  output logic [ORD_W-1:0]          wr_aw_wait_o,      // AWs waiting for their burst
  output logic [ORD_W-1:0]          wr_w_ahead_o,      // bursts ahead of their AW
  output logic                   wr_w_prog_o,       // burst in progress, no AW waiting
  // status
  output logic                   err_o,             // orphan or early write response pulse
  // pre-enable classification (BTE_SETTLE)
  input  logic                   preen_en_i,        // classification enabled
  input  logic [SETTLE_W-1:0]    settle_i           // settle window, cycles
);

  idl_axi_if tap ();
  idl_axi_if cap ();
  idl_axi_evt_if evt ();

  axi_txn_t aw;
  axi_txn_t ar;
  logic     cap_en;

  assign aw          = axi_txn_t'(aw_i);
  assign ar          = axi_txn_t'(ar_i);
  assign tap.awvalid = awvalid_i;
  assign tap.awready = awready_i;
  assign tap.awid    = aw.id;
  assign tap.awaddr  = aw.addr;
  assign tap.awlen   = aw.len;
  assign tap.awsize  = aw.size;
  assign tap.awburst = aw.burst;
  assign tap.awlock  = aw.lock;
  assign tap.awcache = aw.cache;
  assign tap.awprot  = aw.prot;
  assign tap.awqos   = aw.qos;
  assign tap.wvalid  = wvalid_i;
  assign tap.wready  = wready_i;
  assign tap.wdata   = wdata_i;
  assign tap.wstrb   = wstrb_i;
  assign tap.wlast   = wlast_i;
  assign tap.bvalid  = bvalid_i;
  assign tap.bready  = bready_i;
  assign tap.bid     = bid_i;
  assign tap.bresp   = bresp_i;
  assign tap.arvalid = arvalid_i;
  assign tap.arready = arready_i;
  assign tap.arid    = ar.id;
  assign tap.araddr  = ar.addr;
  assign tap.arlen   = ar.len;
  assign tap.arsize  = ar.size;
  assign tap.arburst = ar.burst;
  assign tap.arlock  = ar.lock;
  assign tap.arcache = ar.cache;
  assign tap.arprot  = ar.prot;
  assign tap.arqos   = ar.qos;
  assign tap.rvalid  = rvalid_i;
  assign tap.rready  = rready_i;
  assign tap.rid     = rid_i;
  assign tap.rdata   = rdata_i;
  assign tap.rresp   = rresp_i;
  assign tap.rlast   = rlast_i;

  idl_axi_capture u_capture (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (en_i),
    .en_o  (cap_en),
    .tap   (tap),
    .cap   (cap)
  );

  idl_axi_tracker #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_tracker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (cap_en),
    .preen_en_i(preen_en_i),
    .settle_i  (settle_i),
    .cap   (cap),
    .evt   (evt),
    .err_o (err_o)
  );

  assign rd_start_valid_o = evt.rd_start_valid;
  assign rd_start_txn_o   = evt.rd_start_txn;
  assign rd_start_trk_o   = evt.rd_start_tracked;
  assign rd_done_valid_o  = evt.rd_done_valid;
  assign rd_done_txn_o    = evt.rd_done_txn;
  assign rd_done_bytes_o  = evt.rd_done_bytes;
  assign rd_done_resp_o   = evt.rd_done_resp;
  assign rd_done_lat_o    = evt.rd_done_lat;
  assign rd_orphan_o      = evt.rd_orphan;
  assign rd_preen_o       = evt.rd_preen;
  assign rd_occ_o         = evt.rd_occ;
  assign rd_open_o        = evt.rd_burst_open;
  assign wr_start_valid_o = evt.wr_start_valid;
  assign wr_start_txn_o   = evt.wr_start_txn;
  assign wr_start_trk_o   = evt.wr_start_tracked;
  assign wr_done_valid_o  = evt.wr_done_valid;
  assign wr_done_txn_o    = evt.wr_done_txn;
  assign wr_done_bytes_o  = evt.wr_done_bytes;
  assign wr_done_resp_o   = evt.wr_done_resp;
  assign wr_done_lat_o    = evt.wr_done_lat;
  assign wr_done_early_o  = evt.wr_done_early;
  assign wr_orphan_o      = evt.wr_orphan;
  assign wr_preen_o       = evt.wr_preen;
  assign wr_occ_o         = evt.wr_occ;
  assign wr_open_o        = evt.wr_burst_open;
  assign rd_start_idx_o   = evt.rd_start_idx;
  assign rd_own_o         = evt.rd_own;
  assign wr_start_idx_o   = evt.wr_start_idx;
  assign wr_own_o         = evt.wr_own;
  assign wr_aw_wait_o     = evt.wr_aw_wait;
  assign wr_w_ahead_o     = evt.wr_w_ahead;
  assign wr_w_prog_o      = evt.wr_w_prog;

endmodule
