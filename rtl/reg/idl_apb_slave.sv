// idl_apb_slave: APB4 slave front end of the register space (system clock domain).
// Function: the setup phase of a transfer (PSEL high, PENABLE low) registers PADDR, PWRITE,
//   PWDATA and PSTRB and raises bus.req, which is therefore high from the first access-phase
//   cycle. bus.req is held until bus.ack; in the ack cycle PREADY is high, PSLVERR is
//   bus.err and PRDATA is bus.rdata, so the transfer ends in that cycle and bus.req is low in
//   the next one (which is the earliest setup phase of the following transfer).
// Latency: none of its own beyond the setup phase; PREADY rises in the cycle of bus.ack.
// Handshakes: APB4 on the slave side; idl_reg_if host on the register side. A read forwards
//   zero strobes (PSTRB is defined on writes only). PADDR[1:0] is not forwarded: registers
//   are word aligned. PPROT is not checked. PRDATA and PSLVERR are zero outside the ack
//   cycle.
// Hazard: a master that drops PSEL before PREADY breaks APB4; the register access started
//   by its setup phase still completes on the register side (checked by the bound checker).
module idl_apb_slave
  import idl_pkg::*;
#(
  localparam int unsigned PROT_W = 3  // PPROT width (APB4)
) (
  // clock and reset (system domain)
  input  logic                  clk_i,      // system clock
  input  logic                  rst_ni,     // synchronous reset, active low
  // APB4 slave
  input  logic                  psel_i,     // slave select
  input  logic                  penable_i,  // access phase
  input  logic                  pwrite_i,   // write transfer
  // verilator lint_off UNUSEDSIGNAL
  input  logic [APB_ADDR_W-1:0] paddr_i,    // byte address; [1:0] unused: word registers
  // verilator lint_on UNUSEDSIGNAL
  input  logic [REG_DATA_W-1:0] pwdata_i,   // write data
  input  logic [REG_STRB_W-1:0] pstrb_i,    // write byte strobes
  // verilator lint_off UNUSEDSIGNAL
  input  logic [PROT_W-1:0]     pprot_i,    // protection type: not checked by this block
  // verilator lint_on UNUSEDSIGNAL
  output logic [REG_DATA_W-1:0] prdata_o,   // read data, valid with PREADY
  output logic                  pready_o,   // transfer complete
  output logic                  pslverr_o,  // error response, valid with PREADY
  // register bus towards the arbiter
  idl_reg_if.host               bus         // AW = APB_ADDR_W
);

  localparam int unsigned WORD_LSB = $clog2(REG_STRB_W);  // byte-address bits in a word

  logic                  setup;    // setup phase of a transfer
  logic                  capture;  // register the command of a new transfer
  logic                  done;     // the register access completes this cycle
  logic                  req_q;    // register access in progress
  logic                  req_d;
  logic                  we_q;     // command registers (datapath, captured at setup)
  logic [APB_ADDR_W-1:0] addr_q;
  logic [REG_DATA_W-1:0] wdata_q;
  logic [REG_STRB_W-1:0] wstrb_q;

  if (bus.AW != APB_ADDR_W) begin : g_param_check_aw
    $error("idl_apb_slave: bus must be an idl_reg_if with AW = APB_ADDR_W");
  end

  // ---- request ----------------------------------------------------------------------------
  assign setup   = psel_i & ~penable_i;
  assign capture = setup & ~req_q;
  assign done    = req_q & bus.ack;

  // A setup phase while an access is still open would be an APB4 violation: it is ignored.
  always_comb begin
    req_d = req_q;
    if (done) begin
      req_d = 1'b0;
    end else if (capture) begin
      req_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
    end else begin
      req_q <= req_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      we_q    <= pwrite_i;
      addr_q  <= {paddr_i[APB_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};
      wdata_q <= pwdata_i;
      wstrb_q <= pwrite_i ? pstrb_i : '0;
    end
  end

  assign bus.req   = req_q;
  assign bus.we    = we_q;
  assign bus.addr  = addr_q;
  assign bus.wdata = wdata_q;
  assign bus.wstrb = wstrb_q;

  // ---- response ---------------------------------------------------------------------------
  assign pready_o  = done;
  assign pslverr_o = done & bus.err;
  assign prdata_o  = done ? bus.rdata : '0;

endmodule
