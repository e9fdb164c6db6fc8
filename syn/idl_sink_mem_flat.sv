// idl_sink_mem_flat: flat-port synthesis top of idl_sink_mem for the per-unit timing run
//   (make synth-unit). The flow cannot take interface ports at the top, so this module
//   carries every interface signal of idl_sink_mem to a port of its own and holds no logic.
// Function: wiring only; idl_sink_mem's function, latency and handshakes apply unchanged.
// Latency: none added. Handshakes: in_* is valid/ready (the FIFO read side); m_axi_* is the
//   AXI4 master; flush_req_o and err_o are pulses; the reg_* ports are the idl_reg_if device.
module idl_sink_mem_flat
  import idl_pkg::*;
#(
  parameter  int unsigned W    = 64,                 // funnel word width (FUNNEL_W)
  localparam int unsigned NB_W = $clog2(W / 8) + 1   // byte count width
) (
  // clock and reset (system domain)
  input  logic                   clk_i,            // system clock
  input  logic                   rst_ni,           // synchronous reset
  // words from the FIFO
  input  logic                   in_valid_i,       // word available
  output logic                   in_ready_o,       // word taken
  input  logic [W-1:0]           in_data_i,        // word bytes
  input  logic [NB_W-1:0]        in_nbytes_i,      // valid bytes (unused)
  input  logic                   in_eop_i,         // last word of a packet (unused)
  input  logic                   in_marker_i,      // flush marker
  // trigger
  input  logic                   trig_i,           // trigger pulse
  // register frame
  input  logic                   reg_req_i,        // access request
  input  logic                   reg_we_i,         // write access
  input  logic [FRAME_OFS_W-1:0] reg_addr_i,       // byte offset
  input  logic [REG_DATA_W-1:0]  reg_wdata_i,      // write data
  input  logic [REG_STRB_W-1:0]  reg_wstrb_i,      // write strobes
  output logic                   reg_ack_o,        // completion pulse
  output logic [REG_DATA_W-1:0]  reg_rdata_o,      // read data
  output logic                   reg_err_o,        // error response
  // AXI4 master: write address channel
  output logic                   m_axi_awvalid_o,  // valid
  input  logic                   m_axi_awready_i,  // ready
  output logic [AXI_ID_W-1:0]    m_axi_awid_o,     // ID
  output logic [AXI_ADDR_W-1:0]  m_axi_awaddr_o,   // address
  output logic [AXI_LEN_W-1:0]   m_axi_awlen_o,    // burst length
  output logic [AXI_SIZE_W-1:0]  m_axi_awsize_o,   // beat size
  output logic [AXI_BURST_W-1:0] m_axi_awburst_o,  // burst type
  output logic                   m_axi_awlock_o,   // exclusive
  output logic [AXI_CACHE_W-1:0] m_axi_awcache_o,  // cache attributes
  output logic [AXI_PROT_W-1:0]  m_axi_awprot_o,   // protection
  output logic [AXI_QOS_W-1:0]   m_axi_awqos_o,    // quality of service
  // write data channel
  output logic                   m_axi_wvalid_o,   // valid
  input  logic                   m_axi_wready_i,   // ready
  output logic [AXI_DATA_W-1:0]  m_axi_wdata_o,    // data
  output logic [AXI_STRB_W-1:0]  m_axi_wstrb_o,    // strobes
  output logic                   m_axi_wlast_o,    // last beat
  // write response channel
  input  logic                   m_axi_bvalid_i,   // valid
  output logic                   m_axi_bready_o,   // ready
  input  logic [AXI_ID_W-1:0]    m_axi_bid_i,      // ID
  input  logic [AXI_RESP_W-1:0]  m_axi_bresp_i,    // response
  // read channels (idle)
  output logic                   m_axi_arvalid_o,  // valid
  input  logic                   m_axi_arready_i,  // ready
  output logic [AXI_ID_W-1:0]    m_axi_arid_o,     // ID
  output logic [AXI_ADDR_W-1:0]  m_axi_araddr_o,   // address
  output logic [AXI_LEN_W-1:0]   m_axi_arlen_o,    // burst length
  output logic [AXI_SIZE_W-1:0]  m_axi_arsize_o,   // beat size
  output logic [AXI_BURST_W-1:0] m_axi_arburst_o,  // burst type
  output logic                   m_axi_arlock_o,   // exclusive
  output logic [AXI_CACHE_W-1:0] m_axi_arcache_o,  // cache attributes
  output logic [AXI_PROT_W-1:0]  m_axi_arprot_o,   // protection
  output logic [AXI_QOS_W-1:0]   m_axi_arqos_o,    // quality of service
  input  logic                   m_axi_rvalid_i,   // valid
  output logic                   m_axi_rready_o,   // ready
  input  logic [AXI_ID_W-1:0]    m_axi_rid_i,      // ID
  input  logic [AXI_DATA_W-1:0]  m_axi_rdata_i,    // data
  input  logic [AXI_RESP_W-1:0]  m_axi_rresp_i,    // response
  input  logic                   m_axi_rlast_i,    // last beat
  // replicator and frame 0
  output logic                   flush_req_o,      // pulse: stop flush
  output logic                   capture_o,        // capture running
  output logic                   thresh_o,         // fill at or above the threshold
  output logic                   err_o,            // pulse: first bus error
  output logic                   prot_err_o,       // pulse: write-response protocol error
  output logic                   idle_o            // nothing in flight
);

  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) in ();
  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();
  idl_axi_if m_axi ();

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

  idl_sink_mem #(
    .W(W)
  ) u_sink_mem (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in         (in),
    .trig_i     (trig_i),
    .regs       (regs),
    .m_axi      (m_axi),
    .flush_req_o(flush_req_o),
    .capture_o  (capture_o),
    .thresh_o   (thresh_o),
    .err_o      (err_o),
    .prot_err_o (prot_err_o),
    .idle_o     (idle_o)
  );

endmodule
