// idl_msink_dom: the memory sink of idl_dts (flat ports, a layout unit of its own).
// Function: idl_sink_mem (frame 4): reads the replicator's words {marker, word} from the
//   read side of its dual-clock FIFO (in idl_trace_dom), packs them into 64-bit beats and
//   writes them with its AXI4 write master into a ring in system memory; its capture level
//   and stop pulse go back to the trace domain through the crossings there. Frame 4
//   arrives flat from the register fabric and is rebuilt as an idl_reg_if device.
// Clocks: clk_i is msink_gclk, the memory sink's idle gate (from sys_gclk, idl_pwr); its
//   reset is the system domain's.
// Latency: as in idl_sink_mem (doc/sink_mem.rst).
// Handshakes: fifo_valid_i / fifo_ready_o valid/ready; reg_* an idl_reg_if device (req held
//   until the ack pulse); AXI4 write master, reads never issued.
module idl_msink_dom
  import idl_pkg::*;
#(
  parameter int unsigned  W    = 64,                 // funnel word width (FUNNEL_W)
  localparam int unsigned NB_W = $clog2(W / 8) + 1   // byte count width of a word
) (
  // system domain, behind the memory sink's idle gate
  input  logic                          clk_i,               // msink_gclk
  input  logic                          rst_ni,              // system synchronous reset
  // FIFO read side (system domain)
  input  logic                          fifo_valid_i,        // word offered
  output logic                          fifo_ready_o,        // word taken
  input  logic [W-1:0]                  fifo_data_i,         // word bytes
  input  logic                          fifo_marker_i,       // flush marker
  // register frame 4 (system domain, device side)
  input  logic                          reg_req_i,           // access request
  input  logic                          reg_we_i,            // write
  input  logic [FRAME_OFS_W-1:0]        reg_addr_i,          // byte offset in the frame
  input  logic [REG_DATA_W-1:0]         reg_wdata_i,         // write data
  input  logic [REG_STRB_W-1:0]         reg_wstrb_i,         // write strobes
  output logic                          reg_ack_o,           // completion pulse
  output logic [REG_DATA_W-1:0]         reg_rdata_o,         // read data, with the ack
  output logic                          reg_err_o,           // error, with the ack
  // trigger, control and status (system domain)
  input  logic                          trig_i,              // pulse: trigger fired
  output logic                          flush_req_o,         // pulse: stop, flush with SYNC
  output logic                          capture_o,           // level: capture running
  output logic                          thresh_o,            // level: fill at threshold
  output logic                          err_o,               // pulse: first bus error
  output logic                          idle_o,              // nothing in flight
  output logic                          wake_o,              // idle gate: word, access, trigger
  // AXI4 master of the memory sink (system domain): write address channel
  output logic                          m_axi_awvalid_o,     // valid
  input  logic                          m_axi_awready_i,     // ready
  output logic [AXI_ID_W-1:0]           m_axi_awid_o,        // ID
  output logic [AXI_ADDR_W-1:0]         m_axi_awaddr_o,      // address
  output logic [AXI_LEN_W-1:0]          m_axi_awlen_o,       // burst length
  output logic [AXI_SIZE_W-1:0]         m_axi_awsize_o,      // beat size
  output logic [AXI_BURST_W-1:0]        m_axi_awburst_o,     // burst type
  output logic                          m_axi_awlock_o,      // exclusive
  output logic [AXI_CACHE_W-1:0]        m_axi_awcache_o,     // cache attributes
  output logic [AXI_PROT_W-1:0]         m_axi_awprot_o,      // protection
  output logic [AXI_QOS_W-1:0]          m_axi_awqos_o,       // quality of service
  // master: write data channel
  output logic                          m_axi_wvalid_o,      // valid
  input  logic                          m_axi_wready_i,      // ready
  output logic [AXI_DATA_W-1:0]         m_axi_wdata_o,       // data
  output logic [AXI_STRB_W-1:0]         m_axi_wstrb_o,       // strobes
  output logic                          m_axi_wlast_o,       // last beat
  // master: write response channel
  input  logic                          m_axi_bvalid_i,      // valid
  output logic                          m_axi_bready_o,      // ready
  input  logic [AXI_ID_W-1:0]           m_axi_bid_i,         // ID
  input  logic [AXI_RESP_W-1:0]         m_axi_bresp_i,       // response
  // master: read address channel (reads are never issued)
  output logic                          m_axi_arvalid_o,     // valid
  input  logic                          m_axi_arready_i,     // ready
  output logic [AXI_ID_W-1:0]           m_axi_arid_o,        // ID
  output logic [AXI_ADDR_W-1:0]         m_axi_araddr_o,      // address
  output logic [AXI_LEN_W-1:0]          m_axi_arlen_o,       // burst length
  output logic [AXI_SIZE_W-1:0]         m_axi_arsize_o,      // beat size
  output logic [AXI_BURST_W-1:0]        m_axi_arburst_o,     // burst type
  output logic                          m_axi_arlock_o,      // exclusive
  output logic [AXI_CACHE_W-1:0]        m_axi_arcache_o,     // cache attributes
  output logic [AXI_PROT_W-1:0]         m_axi_arprot_o,      // protection
  output logic [AXI_QOS_W-1:0]          m_axi_arqos_o,       // quality of service
  // master: read data channel
  input  logic                          m_axi_rvalid_i,      // valid
  output logic                          m_axi_rready_o,      // ready
  input  logic [AXI_ID_W-1:0]           m_axi_rid_i,         // ID
  input  logic [AXI_DATA_W-1:0]         m_axi_rdata_i,       // data
  input  logic [AXI_RESP_W-1:0]         m_axi_rresp_i,       // response
  input  logic                          m_axi_rlast_i        // last beat
);

  localparam logic [AXI_ID_W-1:0] MSINK_AXI_ID = '0;  // AWID of the memory sink

  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) msink_rx ();  // FIFO to the memory sink
  idl_axi_if m_axi ();
  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();

  // The memory sink reads data and marker only; the funnel's words are full.
  assign msink_rx.valid[0]  = fifo_valid_i;
  assign fifo_ready_o       = msink_rx.ready[0];
  assign msink_rx.data[0]   = fifo_data_i;
  assign msink_rx.marker[0] = fifo_marker_i;
  assign msink_rx.eop[0]    = fifo_marker_i;
  assign msink_rx.nbytes[0] = fifo_marker_i ? '0 : NB_W'(W / 8);

  assign regs.req    = reg_req_i;
  assign regs.we     = reg_we_i;
  assign regs.addr   = reg_addr_i;
  assign regs.wdata  = reg_wdata_i;
  assign regs.wstrb  = reg_wstrb_i;
  assign reg_ack_o   = regs.ack;
  assign reg_rdata_o = regs.rdata;
  assign reg_err_o   = regs.err;

  idl_sink_mem #(
    .W     (W),
    .AXI_ID(MSINK_AXI_ID)
  ) u_sink_mem (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in         (msink_rx),
    .trig_i     (trig_i),
    .regs       (regs),
    .m_axi      (m_axi),
    .flush_req_o(flush_req_o),
    .capture_o  (capture_o),
    .thresh_o   (thresh_o),
    .err_o      (err_o),
    .idle_o     (idle_o)
  );

  // The idle gate opens for a word, a frame access or a trigger arriving.
  assign wake_o = fifo_valid_i || reg_req_i || trig_i;

  // AXI4 master ports
  assign m_axi_awvalid_o = m_axi.awvalid;
  assign m_axi.awready   = m_axi_awready_i;
  assign m_axi_awid_o    = m_axi.awid;
  assign m_axi_awaddr_o  = m_axi.awaddr;
  assign m_axi_awlen_o   = m_axi.awlen;
  assign m_axi_awsize_o  = m_axi.awsize;
  assign m_axi_awburst_o = m_axi.awburst;
  assign m_axi_awlock_o  = m_axi.awlock;
  assign m_axi_awcache_o = m_axi.awcache;
  assign m_axi_awprot_o  = m_axi.awprot;
  assign m_axi_awqos_o   = m_axi.awqos;
  assign m_axi_wvalid_o  = m_axi.wvalid;
  assign m_axi.wready    = m_axi_wready_i;
  assign m_axi_wdata_o   = m_axi.wdata;
  assign m_axi_wstrb_o   = m_axi.wstrb;
  assign m_axi_wlast_o   = m_axi.wlast;
  assign m_axi.bvalid    = m_axi_bvalid_i;
  assign m_axi_bready_o  = m_axi.bready;
  assign m_axi.bid       = m_axi_bid_i;
  assign m_axi.bresp     = m_axi_bresp_i;
  assign m_axi_arvalid_o = m_axi.arvalid;
  assign m_axi.arready   = m_axi_arready_i;
  assign m_axi_arid_o    = m_axi.arid;
  assign m_axi_araddr_o  = m_axi.araddr;
  assign m_axi_arlen_o   = m_axi.arlen;
  assign m_axi_arsize_o  = m_axi.arsize;
  assign m_axi_arburst_o = m_axi.arburst;
  assign m_axi_arlock_o  = m_axi.arlock;
  assign m_axi_arcache_o = m_axi.arcache;
  assign m_axi_arprot_o  = m_axi.arprot;
  assign m_axi_arqos_o   = m_axi.arqos;
  assign m_axi.rvalid    = m_axi_rvalid_i;
  assign m_axi_rready_o  = m_axi.rready;
  assign m_axi.rid       = m_axi_rid_i;
  assign m_axi.rdata     = m_axi_rdata_i;
  assign m_axi.rresp     = m_axi_rresp_i;
  assign m_axi.rlast     = m_axi_rlast_i;

endmodule
