// idl_axi_if: AXI4 with all five channels (AXI_DATA_W data, AXI_ADDR_W address, AXI_ID_W
// ID). Modport tap observes every signal and drives none (passive trace tap); modports
// master and slave are the two ends of an active link (memory sink write master); modport
// mon_drv drives every signal (the registered copy of a tap from idl_axi_capture).
interface idl_axi_if;
  import idl_pkg::*;

  // write address channel
  logic                  awvalid;
  logic                  awready;
  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic                  awlock;
  logic [3:0]            awcache;
  logic [2:0]            awprot;
  logic [3:0]            awqos;
  // write data channel
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  // write response channel
  logic                  bvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;
  // read address channel
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  arlock;
  logic [3:0]            arcache;
  logic [2:0]            arprot;
  logic [3:0]            arqos;
  // read data channel
  logic                  rvalid;
  logic                  rready;
  logic [AXI_ID_W-1:0]   rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;

  modport tap(
    input awvalid,
    input awready,
    input awid,
    input awaddr,
    input awlen,
    input awsize,
    input awburst,
    input awlock,
    input awcache,
    input awprot,
    input awqos,
    input wvalid,
    input wready,
    input wdata,
    input wstrb,
    input wlast,
    input bvalid,
    input bready,
    input bid,
    input bresp,
    input arvalid,
    input arready,
    input arid,
    input araddr,
    input arlen,
    input arsize,
    input arburst,
    input arlock,
    input arcache,
    input arprot,
    input arqos,
    input rvalid,
    input rready,
    input rid,
    input rdata,
    input rresp,
    input rlast
  );
  modport master(
    output awvalid,
    input awready,
    output awid,
    output awaddr,
    output awlen,
    output awsize,
    output awburst,
    output awlock,
    output awcache,
    output awprot,
    output awqos,
    output wvalid,
    input wready,
    output wdata,
    output wstrb,
    output wlast,
    input bvalid,
    output bready,
    input bid,
    input bresp,
    output arvalid,
    input arready,
    output arid,
    output araddr,
    output arlen,
    output arsize,
    output arburst,
    output arlock,
    output arcache,
    output arprot,
    output arqos,
    input rvalid,
    output rready,
    input rid,
    input rdata,
    input rresp,
    input rlast
  );
  modport slave(
    input awvalid,
    output awready,
    input awid,
    input awaddr,
    input awlen,
    input awsize,
    input awburst,
    input awlock,
    input awcache,
    input awprot,
    input awqos,
    input wvalid,
    output wready,
    input wdata,
    input wstrb,
    input wlast,
    output bvalid,
    input bready,
    output bid,
    output bresp,
    input arvalid,
    output arready,
    input arid,
    input araddr,
    input arlen,
    input arsize,
    input arburst,
    input arlock,
    input arcache,
    input arprot,
    input arqos,
    output rvalid,
    input rready,
    output rid,
    output rdata,
    output rresp,
    output rlast
  );
  modport mon_drv(
    output awvalid,
    output awready,
    output awid,
    output awaddr,
    output awlen,
    output awsize,
    output awburst,
    output awlock,
    output awcache,
    output awprot,
    output awqos,
    output wvalid,
    output wready,
    output wdata,
    output wstrb,
    output wlast,
    output bvalid,
    output bready,
    output bid,
    output bresp,
    output arvalid,
    output arready,
    output arid,
    output araddr,
    output arlen,
    output arsize,
    output arburst,
    output arlock,
    output arcache,
    output arprot,
    output arqos,
    output rvalid,
    output rready,
    output rid,
    output rdata,
    output rresp,
    output rlast
  );
endinterface
