// idl_ts_gen: timestamp generator (trace domain) with its register frame (frame 1).
// Function: a 48-bit counter of trace-clock cycles, counting while TS_CTRL.EN is set and
//   stop_i is low, loadable from TS_LOAD through TS_CTRL.LOAD. ts_gray_o is a register
//   holding the Gray code of the count; it is the only signal that leaves the domain.
// Timing: the counter is two 24-bit halves; the high half increments on a registered flag
//   that says the low half is all ones, so no 48-bit carry chain sits in one cycle.
// Latency: ts_o is the count register; ts_gray_o follows it one cycle later. A LOAD write
//   sets the count at the clock edge that raises ack.
// Handshakes: regs is the frame's register bus (ack one cycle after req rises).
//   TS_VALUE_LO read captures value [47:32] into TS_VALUE_HI for a coherent 48-bit read.
//   Unmapped offsets answer err; writes to read-only registers are ignored.
module idl_ts_gen (
  // clock and reset (trace domain)
  input  logic                     clk_i,      // trace clock
  input  logic                     rst_ni,     // synchronous reset, active low
  // register frame 1
  idl_reg_if.dev                   regs,       // AW = FRAME_OFS_W
  // control
  input  logic                     stop_i,     // subsystem idle: hold the count
  // timestamp
  output logic [idl_pkg::TS_W-1:0] ts_o,       // binary count
  output logic [idl_pkg::TS_W-1:0] ts_gray_o   // registered Gray code of the count
);
  import idl_pkg::*;

  localparam int unsigned HALF_W = TS_W / 2;  // 24-bit counter halves
  localparam int unsigned LO_W = REG_DATA_W;  // bits of TS_VALUE_LO and TS_LOAD_LO
  localparam int unsigned HI_W = TS_W - LO_W;  // bits of TS_VALUE_HI and TS_LOAD_HI
  // Register offsets of frame 1 (doc/registers.rst)
  localparam logic [FRAME_OFS_W-1:0] OFS_CTRL = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] OFS_VALUE_LO = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] OFS_VALUE_HI = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] OFS_LOAD_LO = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] OFS_LOAD_HI = 12'h010;
  localparam int unsigned CTRL_EN = 0;
  localparam int unsigned CTRL_LOAD = 1;

  logic                  acc_q;        // ack register
  logic                  acc_stb;      // access performed this cycle
  logic                  wr_stb;
  logic                  rd_stb;
  logic [REG_DATA_W-1:0] wmask;        // write data bit mask from wstrb
  logic [REG_DATA_W-1:0] rdata_d;
  logic [REG_DATA_W-1:0] rdata_q;
  logic                  err_d;
  logic                  err_q;
  logic                  en_q;         // TS_CTRL.EN
  logic                  en_d;
  logic                  load_stb;     // TS_CTRL.LOAD written with 1
  logic [TS_W-1:0]       load_val_q;   // TS_LOAD_HI, TS_LOAD_LO
  logic [TS_W-1:0]       load_val_d;
  logic [HI_W-1:0]       value_hi_q;   // TS_VALUE_HI capture
  logic [HI_W-1:0]       value_hi_d;
  logic [HALF_W-1:0]     cnt_lo_q;
  logic [HALF_W-1:0]     cnt_lo_d;
  logic [HALF_W-1:0]     cnt_hi_q;
  logic [HALF_W-1:0]     cnt_hi_d;
  logic                  lo_max_q;     // cnt_lo_q is all ones
  logic                  lo_max_d;
  logic                  count_en;
  logic [TS_W-1:0]       count;
  logic [TS_W-1:0]       gray_q;
  logic [TS_W-1:0]       gray_d;

  if (TS_W != 48) begin : g_param_check
    $error("idl_ts_gen: the timestamp is 48 bits");
  end

  // ---------------------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------------------
  assign acc_stb = regs.req & ~acc_q;
  assign wr_stb  = acc_stb & regs.we & ~err_d;
  assign rd_stb  = acc_stb & ~regs.we & ~err_d;
  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      wmask[8*b+:8] = {8{regs.wstrb[b]}};
    end
  end

  always_comb begin
    rdata_d = '0;
    err_d   = 1'b0;
    unique case (regs.addr)
      OFS_CTRL:     rdata_d[CTRL_EN] = en_q;
      OFS_VALUE_LO: rdata_d = count[LO_W-1:0];
      OFS_VALUE_HI: rdata_d[HI_W-1:0] = value_hi_q;
      OFS_LOAD_LO:  rdata_d = load_val_q[LO_W-1:0];
      OFS_LOAD_HI:  rdata_d[HI_W-1:0] = load_val_q[TS_W-1:LO_W];
      default:      err_d = 1'b1;
    endcase
  end

  assign load_stb = wr_stb & (regs.addr == OFS_CTRL) & regs.wstrb[0] & regs.wdata[CTRL_LOAD];

  always_comb begin
    load_val_d = load_val_q;
    if (wr_stb && regs.addr == OFS_LOAD_LO) begin
      load_val_d[LO_W-1:0] = (load_val_q[LO_W-1:0] & ~wmask) | (regs.wdata & wmask);
    end
    if (wr_stb && regs.addr == OFS_LOAD_HI) begin
      load_val_d[TS_W-1:LO_W] = (load_val_q[TS_W-1:LO_W] & ~wmask[HI_W-1:0]) |
                                (regs.wdata[HI_W-1:0] & wmask[HI_W-1:0]);
    end
  end

  always_comb begin
    en_d       = en_q;
    value_hi_d = value_hi_q;
    if (wr_stb && regs.addr == OFS_CTRL && regs.wstrb[0]) begin
      en_d = regs.wdata[CTRL_EN];
    end
    if (rd_stb && regs.addr == OFS_VALUE_LO) begin
      value_hi_d = count[TS_W-1:LO_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_q      <= 1'b0;
      en_q       <= 1'b1;
      load_val_q <= '0;
      value_hi_q <= '0;
    end else begin
      acc_q      <= acc_stb;
      en_q       <= en_d;
      load_val_q <= load_val_d;
      value_hi_q <= value_hi_d;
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

  // ---------------------------------------------------------------------------------------
  // Counter
  // ---------------------------------------------------------------------------------------
  assign count_en = en_q & ~stop_i;
  assign count    = {cnt_hi_q, cnt_lo_q};

  always_comb begin
    cnt_lo_d = cnt_lo_q;
    cnt_hi_d = cnt_hi_q;
    lo_max_d = lo_max_q;
    if (load_stb) begin
      cnt_lo_d = load_val_q[HALF_W-1:0];
      cnt_hi_d = load_val_q[TS_W-1:HALF_W];
      lo_max_d = &load_val_q[HALF_W-1:0];
    end else if (count_en) begin
      cnt_lo_d = cnt_lo_q + HALF_W'(1);
      cnt_hi_d = cnt_hi_q + HALF_W'(lo_max_q);
      lo_max_d = (cnt_lo_q == {{(HALF_W - 1){1'b1}}, 1'b0});
    end
  end

  assign gray_d = count ^ (count >> 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cnt_lo_q <= '0;
      cnt_hi_q <= '0;
      lo_max_q <= 1'b0;
      gray_q   <= '0;
    end else begin
      cnt_lo_q <= cnt_lo_d;
      cnt_hi_q <= cnt_hi_d;
      lo_max_q <= lo_max_d;
      gray_q   <= gray_d;
    end
  end

  assign ts_o      = count;
  assign ts_gray_o = gray_q;

endmodule
