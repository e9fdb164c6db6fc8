// idl_reg_if: internal register bus, one access at a time. AW is FRAME_OFS_W for a frame
// (byte offset inside the frame) and APB_ADDR_W for the whole register space.
// The host raises req with we, addr, wdata and wstrb and holds them until ack. The device
// pulses ack for one cycle (at the earliest in the cycle after req rises) with rdata and
// err valid in that cycle; the host drops req in the cycle after ack. err reports an
// unmapped offset, a write to a read-only field that is specified as an error, or a
// domain that did not answer.
interface idl_reg_if #(
  parameter int unsigned AW = idl_pkg::FRAME_OFS_W  // address width
);
  import idl_pkg::*;

  logic                   req;    // access request, held until ack
  logic                   we;     // write access
  logic [AW-1:0]          addr;   // byte address, 32-bit aligned
  logic [REG_DATA_W-1:0]  wdata;  // write data
  logic [REG_STRB_W-1:0]  wstrb;  // write byte strobes
  logic                   ack;    // one-cycle completion pulse
  logic [REG_DATA_W-1:0]  rdata;  // read data, valid with ack
  logic                   err;    // error response, valid with ack

  modport host(
    output req,
    output we,
    output addr,
    output wdata,
    output wstrb,
    input ack,
    input rdata,
    input err
  );
  modport dev(
    input req,
    input we,
    input addr,
    input wdata,
    input wstrb,
    output ack,
    output rdata,
    output err
  );
  modport mon(
    input req,
    input we,
    input addr,
    input wdata,
    input wstrb,
    input ack,
    input rdata,
    input err
  );
endinterface
