// idl_tap_dom: the system-domain block of one AXI tap (flat ports, a layout unit of its own).
// Function: idl_tap_trace (capture, tracker, bus trace encoder, performance monitor, source
//   link into the trace domain) on the tap's flat pins, rebuilt here as an idl_axi_if. The
//   encoder's frame 20 + j and the monitor's frame 24 + j arrive flat from the register
//   fabric and are rebuilt as idl_reg_if devices.
// Clocks: clk_i (sys_gclk) for everything but the source link's FIFO read side, which runs
//   on trace_clk_i; the crossings are inside idl_src_link (common cells).
// Latency: as in idl_tap_trace.
// Handshakes: bte_reg_* and pmu_reg_* are idl_reg_if devices (req held until the ack pulse);
//   fifo_valid_o / fifo_ready_i valid/ready on the trace clock; the tap has no handshake of
//   its own (it observes).
module idl_tap_dom
  import idl_pkg::*;
#(
  parameter int unsigned  MAX_OUTSTANDING = 16,                 // tracker entries per direction
  parameter int unsigned  DICT_ENTRIES    = 16,                 // bus control dictionary entries
  parameter int unsigned  W               = 64,                 // funnel word width (FUNNEL_W)
  parameter int unsigned  HIST_BINS       = 16,                 // monitor histogram bins
  localparam int unsigned NB_W            = $clog2(W / 8) + 1   // byte count width of a word
) (
  // system domain
  input  logic                             clk_i,               // system clock (root-gated)
  input  logic                             rst_ni,              // system synchronous reset
  input  logic                             scan_en_i,           // DFT: clock gates open
  input  logic                             cg_force_i,          // power policy: gate open
  // passive AXI4 tap (system domain): write address channel
  input  logic                             tap_awvalid_i,       // valid
  input  logic                             tap_awready_i,       // ready
  input  logic [AXI_ID_W-1:0]              tap_awid_i,          // ID
  input  logic [AXI_ADDR_W-1:0]            tap_awaddr_i,        // address
  input  logic [AXI_LEN_W-1:0]             tap_awlen_i,         // burst length
  input  logic [AXI_SIZE_W-1:0]            tap_awsize_i,        // beat size
  input  logic [AXI_BURST_W-1:0]           tap_awburst_i,       // burst type
  input  logic                             tap_awlock_i,        // exclusive
  input  logic [AXI_CACHE_W-1:0]           tap_awcache_i,       // cache attributes
  input  logic [AXI_PROT_W-1:0]            tap_awprot_i,        // protection
  input  logic [AXI_QOS_W-1:0]             tap_awqos_i,         // quality of service
  // passive AXI4 tap (system domain): write data channel
  input  logic                             tap_wvalid_i,        // valid
  input  logic                             tap_wready_i,        // ready
  input  logic [AXI_DATA_W-1:0]            tap_wdata_i,         // data
  input  logic [AXI_STRB_W-1:0]            tap_wstrb_i,         // strobes
  input  logic                             tap_wlast_i,         // last beat
  // passive AXI4 tap (system domain): write response channel
  input  logic                             tap_bvalid_i,        // valid
  input  logic                             tap_bready_i,        // ready
  input  logic [AXI_ID_W-1:0]              tap_bid_i,           // ID
  input  logic [AXI_RESP_W-1:0]            tap_bresp_i,         // response
  // passive AXI4 tap (system domain): read address channel
  input  logic                             tap_arvalid_i,       // valid
  input  logic                             tap_arready_i,       // ready
  input  logic [AXI_ID_W-1:0]              tap_arid_i,          // ID
  input  logic [AXI_ADDR_W-1:0]            tap_araddr_i,        // address
  input  logic [AXI_LEN_W-1:0]             tap_arlen_i,         // burst length
  input  logic [AXI_SIZE_W-1:0]            tap_arsize_i,        // beat size
  input  logic [AXI_BURST_W-1:0]           tap_arburst_i,       // burst type
  input  logic                             tap_arlock_i,        // exclusive
  input  logic [AXI_CACHE_W-1:0]           tap_arcache_i,       // cache attributes
  input  logic [AXI_PROT_W-1:0]            tap_arprot_i,        // protection
  input  logic [AXI_QOS_W-1:0]             tap_arqos_i,         // quality of service
  // passive AXI4 tap (system domain): read data channel
  input  logic                             tap_rvalid_i,        // valid
  input  logic                             tap_rready_i,        // ready
  input  logic [AXI_ID_W-1:0]              tap_rid_i,           // ID
  input  logic [AXI_DATA_W-1:0]            tap_rdata_i,         // data
  input  logic [AXI_RESP_W-1:0]            tap_rresp_i,         // response
  input  logic                             tap_rlast_i,         // last beat
  // register frame 20 + j of the bus trace encoder (system domain, device side)
  input  logic                             bte_reg_req_i,       // access request
  input  logic                             bte_reg_we_i,        // write
  input  logic [FRAME_OFS_W-1:0]           bte_reg_addr_i,      // byte offset in the frame
  input  logic [REG_DATA_W-1:0]            bte_reg_wdata_i,     // write data
  input  logic [REG_STRB_W-1:0]            bte_reg_wstrb_i,     // write strobes
  output logic                             bte_reg_ack_o,       // completion pulse
  output logic [REG_DATA_W-1:0]            bte_reg_rdata_o,     // read data, with the ack
  output logic                             bte_reg_err_o,       // error, with the ack
  // register frame 24 + j of the performance monitor (system domain, device side)
  input  logic                             pmu_reg_req_i,       // access request
  input  logic                             pmu_reg_we_i,        // write
  input  logic [FRAME_OFS_W-1:0]           pmu_reg_addr_i,      // byte offset in the frame
  input  logic [REG_DATA_W-1:0]            pmu_reg_wdata_i,     // write data
  input  logic [REG_STRB_W-1:0]            pmu_reg_wstrb_i,     // write strobes
  output logic                             pmu_reg_ack_o,       // completion pulse
  output logic [REG_DATA_W-1:0]            pmu_reg_rdata_o,     // read data, with the ack
  output logic                             pmu_reg_err_o,       // error, with the ack
  // timestamp, events and status (system domain)
  input  logic [TS_W-1:0]                  ts_i,                // system-domain timestamp
  output logic                             err_tap_o,           // pulse: orphan response
  output logic [NUM_WIN-1:0]               mon_win_hit_o,       // pulse: handshake in window
  output logic                             mon_lat_over_o,      // pulse: latency over threshold
  output logic                             mon_cnt_ovf_o,       // pulse: a counter overflowed
  output logic                             idle_o,              // encoder, packetizer, monitor
  // trace domain: flush and the source link's FIFO read side
  input  logic                             trace_clk_i,         // trace clock (root-gated)
  input  logic                             trace_rst_ni,        // trace synchronous reset
  input  logic                             flush_req_i,         // pulse: flush this source
  input  logic                             flush_sync_i,        // with SYNC, with the pulse
  output logic                             flush_sync_busy_o,   // SYNC flush in flight
  output logic                             fifo_valid_o,        // word for the funnel
  input  logic                             fifo_ready_i,        // funnel takes it
  output logic [W-1:0]                     fifo_data_o,         // word bytes
  output logic [NB_W-1:0]                  fifo_nbytes_o,       // valid bytes
  output logic                             fifo_eop_o,          // last word of a packet
  output logic                             fifo_marker_o        // flush marker
);

  idl_axi_if tap_if ();
  idl_axi_evt_if tap_evt ();
  idl_reg_if #(.AW(FRAME_OFS_W)) bte_regs ();
  idl_reg_if #(.AW(FRAME_OFS_W)) pmu_regs ();

  // ---- tap pins ------------------------------------------------------------------------
  assign tap_if.awvalid = tap_awvalid_i;
  assign tap_if.awready = tap_awready_i;
  assign tap_if.awid    = tap_awid_i;
  assign tap_if.awaddr  = tap_awaddr_i;
  assign tap_if.awlen   = tap_awlen_i;
  assign tap_if.awsize  = tap_awsize_i;
  assign tap_if.awburst = tap_awburst_i;
  assign tap_if.awlock  = tap_awlock_i;
  assign tap_if.awcache = tap_awcache_i;
  assign tap_if.awprot  = tap_awprot_i;
  assign tap_if.awqos   = tap_awqos_i;
  assign tap_if.wvalid  = tap_wvalid_i;
  assign tap_if.wready  = tap_wready_i;
  assign tap_if.wdata   = tap_wdata_i;
  assign tap_if.wstrb   = tap_wstrb_i;
  assign tap_if.wlast   = tap_wlast_i;
  assign tap_if.bvalid  = tap_bvalid_i;
  assign tap_if.bready  = tap_bready_i;
  assign tap_if.bid     = tap_bid_i;
  assign tap_if.bresp   = tap_bresp_i;
  assign tap_if.arvalid = tap_arvalid_i;
  assign tap_if.arready = tap_arready_i;
  assign tap_if.arid    = tap_arid_i;
  assign tap_if.araddr  = tap_araddr_i;
  assign tap_if.arlen   = tap_arlen_i;
  assign tap_if.arsize  = tap_arsize_i;
  assign tap_if.arburst = tap_arburst_i;
  assign tap_if.arlock  = tap_arlock_i;
  assign tap_if.arcache = tap_arcache_i;
  assign tap_if.arprot  = tap_arprot_i;
  assign tap_if.arqos   = tap_arqos_i;
  assign tap_if.rvalid  = tap_rvalid_i;
  assign tap_if.rready  = tap_rready_i;
  assign tap_if.rid     = tap_rid_i;
  assign tap_if.rdata   = tap_rdata_i;
  assign tap_if.rresp   = tap_rresp_i;
  assign tap_if.rlast   = tap_rlast_i;

  // ---- register frames -----------------------------------------------------------------
  assign bte_regs.req    = bte_reg_req_i;
  assign bte_regs.we     = bte_reg_we_i;
  assign bte_regs.addr   = bte_reg_addr_i;
  assign bte_regs.wdata  = bte_reg_wdata_i;
  assign bte_regs.wstrb  = bte_reg_wstrb_i;
  assign bte_reg_ack_o   = bte_regs.ack;
  assign bte_reg_rdata_o = bte_regs.rdata;
  assign bte_reg_err_o   = bte_regs.err;
  assign pmu_regs.req    = pmu_reg_req_i;
  assign pmu_regs.we     = pmu_reg_we_i;
  assign pmu_regs.addr   = pmu_reg_addr_i;
  assign pmu_regs.wdata  = pmu_reg_wdata_i;
  assign pmu_regs.wstrb  = pmu_reg_wstrb_i;
  assign pmu_reg_ack_o   = pmu_regs.ack;
  assign pmu_reg_rdata_o = pmu_regs.rdata;
  assign pmu_reg_err_o   = pmu_regs.err;

  // ---- bus trace -----------------------------------------------------------------------
  idl_tap_trace #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (DICT_ENTRIES),
    .W              (W),
    .HIST_BINS      (HIST_BINS)
  ) u_tap_trace (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .scan_en_i        (scan_en_i),
    .cg_force_i       (cg_force_i),
    .tap              (tap_if),
    .regs             (bte_regs),
    .pmu_regs         (pmu_regs),
    .ts_i             (ts_i),
    .evt_o            (tap_evt),
    .err_tap_o        (err_tap_o),
    .mon_win_hit_o    (mon_win_hit_o),
    .mon_lat_over_o   (mon_lat_over_o),
    .mon_cnt_ovf_o    (mon_cnt_ovf_o),
    .idle_o           (idle_o),
    .trace_clk_i      (trace_clk_i),
    .trace_rst_ni     (trace_rst_ni),
    .flush_req_i      (flush_req_i),
    .flush_sync_i     (flush_sync_i),
    .flush_sync_busy_o(flush_sync_busy_o),
    .fifo_valid_o     (fifo_valid_o),
    .fifo_ready_i     (fifo_ready_i),
    .fifo_data_o      (fifo_data_o),
    .fifo_nbytes_o    (fifo_nbytes_o),
    .fifo_eop_o       (fifo_eop_o),
    .fifo_marker_o    (fifo_marker_o)
  );

  // The monitor inside idl_tap_trace takes the events; this copy has no other user.
  logic unused_evt;
  assign unused_evt = ^{tap_evt.rd_start_valid, tap_evt.rd_start_txn,
                        tap_evt.rd_start_tracked, tap_evt.rd_done_valid, tap_evt.rd_done_txn,
                        tap_evt.rd_done_bytes, tap_evt.rd_done_resp, tap_evt.rd_done_lat,
                        tap_evt.rd_orphan, tap_evt.rd_occ, tap_evt.rd_burst_open,
                        tap_evt.wr_start_valid, tap_evt.wr_start_txn,
                        tap_evt.wr_start_tracked, tap_evt.wr_done_valid, tap_evt.wr_done_txn,
                        tap_evt.wr_done_bytes, tap_evt.wr_done_resp, tap_evt.wr_done_lat,
                        tap_evt.wr_orphan, tap_evt.wr_occ, tap_evt.wr_burst_open};

endmodule
