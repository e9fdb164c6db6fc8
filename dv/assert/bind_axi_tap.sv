// bind_axi_tap: binds the AXI4 checker of a tap to every tap capture register
// (idl_axi_capture), on the pins it observes. Compilation-unit scope, no module: compile it
// after the RTL and dv/assert/idl_axi_tap_chk.sv. The tracking resets with the capture
// register's reset; a bench that resets the tracer under traffic instantiates the checker on
// the bus reset instead (as tb_bte and tb_dts do) and leaves this file out. Orphan responses
// are flagged (orphan_ok_i tied low).

bind idl_axi_capture idl_axi_tap_chk u_idl_axi_tap_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .orphan_ok_i(1'b0),
  .early_ok_i (1'b0),
  .awvalid    (tap.awvalid),
  .awready    (tap.awready),
  .awid       (tap.awid),
  .awaddr     (tap.awaddr),
  .awlen      (tap.awlen),
  .awsize     (tap.awsize),
  .awburst    (tap.awburst),
  .awlock     (tap.awlock),
  .awcache    (tap.awcache),
  .awprot     (tap.awprot),
  .awqos      (tap.awqos),
  .wvalid     (tap.wvalid),
  .wready     (tap.wready),
  .wdata      (tap.wdata),
  .wstrb      (tap.wstrb),
  .wlast      (tap.wlast),
  .bvalid     (tap.bvalid),
  .bready     (tap.bready),
  .bid        (tap.bid),
  .bresp      (tap.bresp),
  .arvalid    (tap.arvalid),
  .arready    (tap.arready),
  .arid       (tap.arid),
  .araddr     (tap.araddr),
  .arlen      (tap.arlen),
  .arsize     (tap.arsize),
  .arburst    (tap.arburst),
  .arlock     (tap.arlock),
  .arcache    (tap.arcache),
  .arprot     (tap.arprot),
  .arqos      (tap.arqos),
  .rvalid     (tap.rvalid),
  .rready     (tap.rready),
  .rid        (tap.rid),
  .rdata      (tap.rdata),
  .rresp      (tap.rresp),
  .rlast      (tap.rlast)
);
