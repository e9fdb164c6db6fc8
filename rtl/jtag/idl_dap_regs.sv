// idl_dap_regs: register frame 9, status and control of the debug-access port (system
//   domain, doc/jtag.rst "Register frame 9").
// Function: DAP_CTRL (EN, write-once LOCK), DAP_STATUS (power-up request, access in
//   progress), DAP_ERR (W1C: bus error, refused, locked) and DAP_ERR_ADDR (last failing
//   operation).
// Latency: the register bus answers one cycle after req rises; an error pulse of idl_dap
//   shows in DAP_ERR and DAP_ERR_ADDR from the next cycle.
// Handshakes: regs is the frame's register bus (idl_reg_if.dev, AW = FRAME_OFS_W). Byte
//   strobes are honoured; unmapped offsets answer err; writes to read-only registers are
//   ignored. An error event in the cycle of a W1C write of the same bit keeps the bit set.
module idl_dap_regs
  import idl_pkg::*;
(
  // clock and reset (system domain)
  input  logic                  clk_i,          // system clock
  input  logic                  rst_ni,         // synchronous reset, active low
  // register frame 9
  idl_reg_if.dev                regs,           // AW = FRAME_OFS_W
  // debug-access port
  output logic                  dap_en_o,       // DAP_CTRL.EN
  input  logic                  pwrup_req_i,    // power-up request, synchronized
  input  logic                  access_i,       // an operation holds the register bus
  input  logic                  err_bus_i,      // an operation ended with PSLVERR (pulse)
  input  logic                  err_refused_i,  // an operation was refused (pulse)
  input  logic                  err_locked_i,   // refused by the authentication lock (pulse)
  input  logic [APB_ADDR_W-1:0] err_addr_i,     // byte address of that operation
  input  logic                  err_we_i        // that operation was a write
);

  // Register offsets of frame 9 (doc/jtag.rst)
  localparam logic [FRAME_OFS_W-1:0] OFS_CTRL = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] OFS_STATUS = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] OFS_ERR = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] OFS_ERR_ADDR = 12'h00C;
  localparam int unsigned CTRL_EN = 0;
  localparam int unsigned CTRL_LOCK = 1;
  localparam int unsigned STATUS_PWRUPREQ = 0;
  localparam int unsigned STATUS_ACCESS = 1;
  localparam int unsigned ERR_BUS = 0;
  localparam int unsigned ERR_REFUSED = 1;
  localparam int unsigned ERR_LOCKED = 2;
  localparam int unsigned ERR_W = 3;
  localparam int unsigned ERR_ADDR_WE = 31;

  logic                  acc_q;         // ack register
  logic                  acc_stb;       // access performed this cycle
  logic                  wr_stb;
  logic [REG_DATA_W-1:0] rdata_d;
  logic [REG_DATA_W-1:0] rdata_q;
  logic                  err_d;
  logic                  err_q;
  logic                  ctrl_wr;       // DAP_CTRL byte 0 written
  logic                  en_q;          // DAP_CTRL.EN
  logic                  en_d;
  logic                  lock_q;        // DAP_CTRL.LOCK
  logic                  lock_d;
  logic [ERR_W-1:0]      err_stat_q;    // DAP_ERR
  logic [ERR_W-1:0]      err_stat_d;
  logic [ERR_W-1:0]      err_set;
  logic [ERR_W-1:0]      err_clr;
  logic [APB_ADDR_W-1:0] err_addr_q;    // DAP_ERR_ADDR
  logic                  err_we_q;

  if (APB_ADDR_W >= ERR_ADDR_WE) begin : g_check_addr_w
    $error("idl_dap_regs: DAP_ERR_ADDR holds a byte address below bit 31");
  end

  // ---- register access -----------------------------------------------------------------
  assign acc_stb = regs.req & ~acc_q;
  assign wr_stb  = acc_stb & regs.we & ~err_d;

  always_comb begin
    rdata_d = '0;
    err_d   = 1'b0;
    unique case (regs.addr)
      OFS_CTRL: begin
        rdata_d[CTRL_EN]   = en_q;
        rdata_d[CTRL_LOCK] = lock_q;
      end
      OFS_STATUS: begin
        rdata_d[STATUS_PWRUPREQ] = pwrup_req_i;
        rdata_d[STATUS_ACCESS]   = access_i;
      end
      OFS_ERR:  rdata_d[ERR_W-1:0] = err_stat_q;
      OFS_ERR_ADDR: begin
        rdata_d[APB_ADDR_W-1:0] = err_addr_q;
        rdata_d[ERR_ADDR_WE]    = err_we_q;
      end
      default:  err_d = 1'b1;
    endcase
  end

  // ---- DAP_CTRL ------------------------------------------------------------------------
  assign ctrl_wr = wr_stb & (regs.addr == OFS_CTRL) & regs.wstrb[0] & ~lock_q;

  always_comb begin
    en_d   = en_q;
    lock_d = lock_q;
    if (ctrl_wr) begin
      en_d   = regs.wdata[CTRL_EN];
      lock_d = regs.wdata[CTRL_LOCK];
    end
  end

  // ---- DAP_ERR and DAP_ERR_ADDR ----------------------------------------------------------
  always_comb begin
    err_set              = '0;
    err_set[ERR_BUS]     = err_bus_i;
    err_set[ERR_REFUSED] = err_refused_i;
    err_set[ERR_LOCKED]  = err_locked_i;
  end
  assign err_clr = (wr_stb && regs.addr == OFS_ERR && regs.wstrb[0]) ?
      regs.wdata[ERR_W-1:0] : '0;
  assign err_stat_d = (err_stat_q & ~err_clr) | err_set;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_q      <= 1'b0;
      en_q       <= 1'b1;
      lock_q     <= 1'b0;
      err_stat_q <= '0;
      err_addr_q <= '0;
      err_we_q   <= 1'b0;
    end else begin
      acc_q      <= acc_stb;
      en_q       <= en_d;
      lock_q     <= lock_d;
      err_stat_q <= err_stat_d;
      if (err_bus_i || err_refused_i || err_locked_i) begin
        err_addr_q <= err_addr_i;
        err_we_q   <= err_we_i;
      end
    end
  end

  // Read data and error register the access's answer (valid with ack).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      err_q   <= 1'b0;
    end else if (acc_stb) begin
      rdata_q <= rdata_d;
      err_q   <= err_d;
    end
  end

  assign regs.ack   = acc_q;
  assign regs.rdata = rdata_q;
  assign regs.err   = err_q;
  assign dap_en_o   = en_q;

endmodule
