// idl_axi_capture: tap capture register (system domain). A registered copy of every signal of
//   a passive AXI4 tap, the first stage behind the pins (doc/axi_tracker.rst).
// Function: valids are loaded with en_i & valid every cycle (they read 0 while en_i is low,
//   so no handshake is seen); readys are loaded while en_i is high and hold otherwise; the
//   payload of a channel is loaded when en_i and that channel's valid are high and holds
//   otherwise. en_o is en_i registered: the copy shows handshakes only while en_o is high.
// Latency: one cycle from the pins to cap.
// Handshakes: none; the tap is observed, never driven.
module idl_axi_capture
  import idl_pkg::*;
(
  // clock and reset
  input  logic clk_i,   // system clock
  input  logic rst_ni,  // synchronous reset
  // control
  input  logic en_i,    // capture enabled
  output logic en_o,    // en_i registered, aligned with cap
  // tap pins
  idl_axi_if.tap tap,   // passive AXI4 tap
  // registered copy
  idl_axi_if.mon_drv cap  // copy, one cycle behind tap
);

  // ---------------------------------------------------------------------------------------
  // Valids, readys and the enable: control, reset
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_o        <= 1'b0;
      cap.awvalid <= 1'b0;
      cap.wvalid  <= 1'b0;
      cap.bvalid  <= 1'b0;
      cap.arvalid <= 1'b0;
      cap.rvalid  <= 1'b0;
    end else begin
      en_o        <= en_i;
      cap.awvalid <= en_i && tap.awvalid;
      cap.wvalid  <= en_i && tap.wvalid;
      cap.bvalid  <= en_i && tap.bvalid;
      cap.arvalid <= en_i && tap.arvalid;
      cap.rvalid  <= en_i && tap.rvalid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cap.awready <= 1'b0;
      cap.wready  <= 1'b0;
      cap.bready  <= 1'b0;
      cap.arready <= 1'b0;
      cap.rready  <= 1'b0;
    end else if (en_i) begin
      cap.awready <= tap.awready;
      cap.wready  <= tap.wready;
      cap.bready  <= tap.bready;
      cap.arready <= tap.arready;
      cap.rready  <= tap.rready;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Payloads: datapath, loaded with their channel's valid
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (en_i && tap.awvalid) begin
      cap.awid    <= tap.awid;
      cap.awaddr  <= tap.awaddr;
      cap.awlen   <= tap.awlen;
      cap.awsize  <= tap.awsize;
      cap.awburst <= tap.awburst;
      cap.awlock  <= tap.awlock;
      cap.awcache <= tap.awcache;
      cap.awprot  <= tap.awprot;
      cap.awqos   <= tap.awqos;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && tap.wvalid) begin
      cap.wdata <= tap.wdata;
      cap.wstrb <= tap.wstrb;
      cap.wlast <= tap.wlast;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && tap.bvalid) begin
      cap.bid   <= tap.bid;
      cap.bresp <= tap.bresp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && tap.arvalid) begin
      cap.arid    <= tap.arid;
      cap.araddr  <= tap.araddr;
      cap.arlen   <= tap.arlen;
      cap.arsize  <= tap.arsize;
      cap.arburst <= tap.arburst;
      cap.arlock  <= tap.arlock;
      cap.arcache <= tap.arcache;
      cap.arprot  <= tap.arprot;
      cap.arqos   <= tap.arqos;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && tap.rvalid) begin
      cap.rid   <= tap.rid;
      cap.rdata <= tap.rdata;
      cap.rresp <= tap.rresp;
      cap.rlast <= tap.rlast;
    end
  end

endmodule
