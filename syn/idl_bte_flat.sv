// idl_bte_flat: flat-port synthesis top of idl_bte for the per-unit timing run (make
//   synth-unit UNIT=bte). The flow cannot take interface ports at the top, so this module
//   carries every interface signal of idl_bte (capture copy, tracker events, messages, flush,
//   registers) to a port of its own and holds no logic.
// Function: wiring only; idl_bte's function, latency and handshakes apply unchanged.
// Latency: none added. Handshakes: msg is valid/ready; flush_req_i is a pulse answered by
//   flush_done_o; the reg_* ports are the idl_reg_if device side; cap_* and evt_* have no
//   ready.
module idl_bte_flat
  import idl_pkg::*;
#(
  parameter int unsigned MAX_OUTSTANDING = 16,  // tracker entries per direction
  parameter int unsigned DICT_ENTRIES    = 16,  // control dictionary entries
  localparam int unsigned ENT_W = 16,  // idl_axi_evt_if TRK_ENT_MAX
  localparam int unsigned ORD_W = 8    // idl_axi_evt_if TRK_CNT_W
) (
  // clock, reset, DFT
  input  logic                   clk_i,             // system clock
  input  logic                   rst_ni,            // synchronous reset
  input  logic                   scan_en_i,         // DFT: clock gate open
  input  logic                   cg_force_i,        // power policy: gate open
  // capture register copy of the tap
  input  logic                   cap_awvalid_i,
  input  logic                   cap_awready_i,
  input  axi_txn_t               cap_aw_i,          // AW payload
  input  logic                   cap_wvalid_i,
  input  logic                   cap_wready_i,
  input  logic [AXI_DATA_W-1:0]  cap_wdata_i,
  input  logic [AXI_STRB_W-1:0]  cap_wstrb_i,
  input  logic                   cap_wlast_i,
  input  logic                   cap_bvalid_i,
  input  logic                   cap_bready_i,
  input  logic [AXI_ID_W-1:0]    cap_bid_i,
  input  logic [AXI_RESP_W-1:0]  cap_bresp_i,
  input  logic                   cap_arvalid_i,
  input  logic                   cap_arready_i,
  input  axi_txn_t               cap_ar_i,          // AR payload
  input  logic                   cap_rvalid_i,
  input  logic                   cap_rready_i,
  input  logic [AXI_ID_W-1:0]    cap_rid_i,
  input  logic [AXI_DATA_W-1:0]  cap_rdata_i,
  input  logic [AXI_RESP_W-1:0]  cap_rresp_i,
  input  logic                   cap_rlast_i,
  input  logic                   cap_en_i,          // capture enabled, aligned with cap
  output logic                   cap_en_o,          // the encoder needs the capture
  output logic [SETTLE_W-1:0]    settle_o,          // BTE_SETTLE.CYCLES (to the tracker)
  output logic                   preen_en_o,        // BTE_SETTLE.PREEN (to the tracker)
  // tracker events
  input  logic                   evt_rd_start_valid_i,
  input  axi_txn_t               evt_rd_start_txn_i,
  input  logic                   evt_rd_start_tracked_i,
  input  logic                   evt_rd_done_valid_i,
  input  axi_txn_t               evt_rd_done_txn_i,
  input  logic [TXN_BYTES_W-1:0] evt_rd_done_bytes_i,
  input  logic [AXI_RESP_W-1:0]  evt_rd_done_resp_i,
  input  logic [TXN_LAT_W-1:0]   evt_rd_done_lat_i,
  input  logic                   evt_rd_orphan_i,
  input  logic                   evt_rd_preen_i,
  input  logic [TXN_OCC_W-1:0]   evt_rd_occ_i,
  input  logic                   evt_rd_burst_open_i,
  input  logic                   evt_wr_start_valid_i,
  input  axi_txn_t               evt_wr_start_txn_i,
  input  logic                   evt_wr_start_tracked_i,
  input  logic                   evt_wr_done_valid_i,
  input  axi_txn_t               evt_wr_done_txn_i,
  input  logic [TXN_BYTES_W-1:0] evt_wr_done_bytes_i,
  input  logic [AXI_RESP_W-1:0]  evt_wr_done_resp_i,
  input  logic [TXN_LAT_W-1:0]   evt_wr_done_lat_i,
  input  logic                   evt_wr_done_early_i,
  input  logic                   evt_wr_orphan_i,
  input  logic                   evt_wr_preen_i,
  input  logic [TXN_OCC_W-1:0]   evt_wr_occ_i,
  input  logic                   evt_wr_burst_open_i,
  input  logic [ENT_W-1:0]          evt_rd_start_idx_i,  // address-filter outputs
  input  logic [ENT_W-1:0]          evt_rd_own_i,
  input  logic [ENT_W-1:0]          evt_wr_start_idx_i,
  input  logic [ENT_W-1:0]          evt_wr_own_i,
  input  logic [ORD_W-1:0]          evt_wr_aw_wait_i,
  input  logic [ORD_W-1:0]          evt_wr_w_ahead_i,
  input  logic                   evt_wr_w_prog_i,
  // timestamp
  input  logic [TS_W-1:0]        ts_i,              // binary timestamp
  // messages to the packetizer
  output logic                   msg_valid_o,       // message offered
  input  logic                   msg_ready_i,       // message taken
  output logic [3:0]             msg_mtype_o,       // packet type
  output logic [MSG_LEN_W-1:0]   msg_nbytes_o,      // payload length
  output logic [MSG_BYTES*8-1:0] msg_payload_o,     // payload bytes
  output logic [TS_W-1:0]        msg_ts_o,          // first-record timestamp
  output logic                   msg_flush_o,       // last message of a flush
  // flush
  input  logic                   flush_req_i,       // request pulse
  input  logic                   flush_sync_i,      // flush with SYNC
  output logic                   flush_done_o,      // completion pulse
  // registers (frame offsets)
  input  logic                   reg_req_i,         // access request
  input  logic                   reg_we_i,          // write access
  input  logic [FRAME_OFS_W-1:0] reg_addr_i,        // byte offset
  input  logic [REG_DATA_W-1:0]  reg_wdata_i,       // write data
  input  logic [REG_STRB_W-1:0]  reg_wstrb_i,       // byte strobes
  output logic                   reg_ack_o,         // completion pulse
  output logic [REG_DATA_W-1:0]  reg_rdata_o,       // read data
  output logic                   reg_err_o,         // error response
  // non-invasive debug gate
  input  logic                   trace_allow_i,     // tracing allowed
  // power
  output logic                   idle_o             // nothing active or buffered
);

  idl_axi_if cap ();
  idl_axi_evt_if evt ();
  idl_msg_if msg ();
  idl_flush_if flush ();
  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();

  assign cap.awvalid = cap_awvalid_i;
  assign cap.awready = cap_awready_i;
  assign cap.awid    = cap_aw_i.id;
  assign cap.awaddr  = cap_aw_i.addr;
  assign cap.awlen   = cap_aw_i.len;
  assign cap.awsize  = cap_aw_i.size;
  assign cap.awburst = cap_aw_i.burst;
  assign cap.awlock  = cap_aw_i.lock;
  assign cap.awcache = cap_aw_i.cache;
  assign cap.awprot  = cap_aw_i.prot;
  assign cap.awqos   = cap_aw_i.qos;
  assign cap.wvalid  = cap_wvalid_i;
  assign cap.wready  = cap_wready_i;
  assign cap.wdata   = cap_wdata_i;
  assign cap.wstrb   = cap_wstrb_i;
  assign cap.wlast   = cap_wlast_i;
  assign cap.bvalid  = cap_bvalid_i;
  assign cap.bready  = cap_bready_i;
  assign cap.bid     = cap_bid_i;
  assign cap.bresp   = cap_bresp_i;
  assign cap.arvalid = cap_arvalid_i;
  assign cap.arready = cap_arready_i;
  assign cap.arid    = cap_ar_i.id;
  assign cap.araddr  = cap_ar_i.addr;
  assign cap.arlen   = cap_ar_i.len;
  assign cap.arsize  = cap_ar_i.size;
  assign cap.arburst = cap_ar_i.burst;
  assign cap.arlock  = cap_ar_i.lock;
  assign cap.arcache = cap_ar_i.cache;
  assign cap.arprot  = cap_ar_i.prot;
  assign cap.arqos   = cap_ar_i.qos;
  assign cap.rvalid  = cap_rvalid_i;
  assign cap.rready  = cap_rready_i;
  assign cap.rid     = cap_rid_i;
  assign cap.rdata   = cap_rdata_i;
  assign cap.rresp   = cap_rresp_i;
  assign cap.rlast   = cap_rlast_i;

  assign evt.rd_start_valid   = evt_rd_start_valid_i;
  assign evt.rd_start_txn     = evt_rd_start_txn_i;
  assign evt.rd_start_tracked = evt_rd_start_tracked_i;
  assign evt.rd_done_valid    = evt_rd_done_valid_i;
  assign evt.rd_done_txn      = evt_rd_done_txn_i;
  assign evt.rd_done_bytes    = evt_rd_done_bytes_i;
  assign evt.rd_done_resp     = evt_rd_done_resp_i;
  assign evt.rd_done_lat      = evt_rd_done_lat_i;
  assign evt.rd_orphan        = evt_rd_orphan_i;
  assign evt.rd_preen         = evt_rd_preen_i;
  assign evt.rd_occ           = evt_rd_occ_i;
  assign evt.rd_burst_open    = evt_rd_burst_open_i;
  assign evt.wr_start_valid   = evt_wr_start_valid_i;
  assign evt.wr_start_txn     = evt_wr_start_txn_i;
  assign evt.wr_start_tracked = evt_wr_start_tracked_i;
  assign evt.wr_done_valid    = evt_wr_done_valid_i;
  assign evt.wr_done_txn      = evt_wr_done_txn_i;
  assign evt.wr_done_bytes    = evt_wr_done_bytes_i;
  assign evt.wr_done_resp     = evt_wr_done_resp_i;
  assign evt.wr_done_lat      = evt_wr_done_lat_i;
  assign evt.wr_done_early    = evt_wr_done_early_i;
  assign evt.wr_orphan        = evt_wr_orphan_i;
  assign evt.wr_preen         = evt_wr_preen_i;
  assign evt.wr_occ           = evt_wr_occ_i;
  assign evt.wr_burst_open    = evt_wr_burst_open_i;
  assign evt.rd_start_idx     = evt_rd_start_idx_i;
  assign evt.rd_own           = evt_rd_own_i;
  assign evt.wr_start_idx     = evt_wr_start_idx_i;
  assign evt.wr_own           = evt_wr_own_i;
  assign evt.wr_aw_wait       = evt_wr_aw_wait_i;
  assign evt.wr_w_ahead       = evt_wr_w_ahead_i;
  assign evt.wr_w_prog        = evt_wr_w_prog_i;

  assign msg.ready  = msg_ready_i;
  assign flush.req  = flush_req_i;
  assign flush.sync = flush_sync_i;
  assign regs.req   = reg_req_i;
  assign regs.we    = reg_we_i;
  assign regs.addr  = reg_addr_i;
  assign regs.wdata = reg_wdata_i;
  assign regs.wstrb = reg_wstrb_i;

  idl_bte #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (DICT_ENTRIES)
  ) u_bte (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .scan_en_i (scan_en_i),
    .cg_force_i(cg_force_i),
    .cap       (cap),
    .cap_en_i  (cap_en_i),
    .cap_en_o  (cap_en_o),
    .settle_o  (settle_o),
    .preen_en_o(preen_en_o),
    .evt       (evt),
    .ts_i      (ts_i),
    .msg       (msg),
    .flush     (flush),
    .regs      (regs),
    .trace_allow_i(trace_allow_i),
    .idle_o    (idle_o)
  );

  assign msg_valid_o   = msg.valid;
  assign msg_mtype_o   = msg.mtype;
  assign msg_nbytes_o  = msg.nbytes;
  assign msg_payload_o = msg.payload;
  assign msg_ts_o      = msg.ts;
  assign msg_flush_o   = msg.flush;
  assign flush_done_o  = flush.done;
  assign reg_ack_o     = regs.ack;
  assign reg_rdata_o   = regs.rdata;
  assign reg_err_o     = regs.err;

endmodule
