// idl_funnel_regs: register frame 2 of the funnel (trace domain).
// Function: FUN_CTRL, FUN_SRC_EN, FUN_SYNC_PERIOD, FUN_FLUSH, FUN_STATUS, FUN_WEIGHT0..2
//   and FUN_GROUP_WEIGHT as in doc/registers.rst. Weights of inputs at or beyond
//   NUM_SOURCES read zero and ignore writes. A FUN_FLUSH write becomes a one-cycle request
//   (flush_req_o with mask and SYNC flag) to the flush controller; a read returns the
//   flush-in-progress bits.
// Latency: ack one cycle after req rises; a write takes effect at the edge that raises ack.
// Handshakes: regs is the frame's register bus. Unmapped offsets answer err and change
//   nothing; writes to FUN_STATUS are ignored. Byte strobes are honoured.
module idl_funnel_regs #(
  parameter int unsigned NUM_SOURCES = 9  // funnel inputs
) (
  // clock and reset (trace domain)
  input  logic                        clk_i,          // trace clock
  input  logic                        rst_ni,         // synchronous reset, active low
  // register frame 2
  idl_reg_if.dev                      regs,           // AW = FRAME_OFS_W
  // configuration
  output logic                        en_o,           // FUN_CTRL.EN
  output logic [NUM_SOURCES-1:0]      src_en_o,       // FUN_SRC_EN
  output logic [15:0]                 sync_period_o,  // FUN_SYNC_PERIOD
  output logic [NUM_SOURCES-1:0][7:0] weight_o,       // per-input weight, words per round
  output logic [2:0][7:0]             gweight_o,      // instruction, bus, system group
  // flush requests by register and status
  output logic                        flush_req_o,    // pulse: FUN_FLUSH written
  output logic [NUM_SOURCES-1:0]      flush_mask_o,   // inputs to flush, with flush_req_o
  output logic                        flush_sync_o,   // with SYNC, with flush_req_o
  input  logic [NUM_SOURCES-1:0]      flush_busy_i,   // flush in progress per input
  input  logic                        empty_i         // funnel and inputs empty
);
  import idl_pkg::*;

  localparam logic [11:0] OFS_CTRL = 12'h000;
  localparam logic [11:0] OFS_SRC_EN = 12'h004;
  localparam logic [11:0] OFS_SYNC_PER = 12'h008;
  localparam logic [11:0] OFS_FLUSH = 12'h00C;
  localparam logic [11:0] OFS_STATUS = 12'h010;
  localparam logic [11:0] OFS_WEIGHT0 = 12'h020;
  localparam logic [11:0] OFS_WEIGHT1 = 12'h024;
  localparam logic [11:0] OFS_WEIGHT2 = 12'h028;
  localparam logic [11:0] OFS_GWEIGHT = 12'h030;
  localparam int unsigned FLUSH_SYNC = 31;
  localparam int unsigned WREGS = 3;  // weight registers
  localparam logic [15:0] SYNC_PER_RST = 16'd1024;
  localparam logic [7:0] WEIGHT_RST = 8'd4;
  localparam logic [23:0] GWEIGHT_RST = {8'd1, 8'd4, 8'd8};

  logic                          ack_q;
  logic                          acc_stb;
  logic                          wr_stb;
  logic [REG_DATA_W-1:0]         wmask;
  logic [REG_DATA_W-1:0]         wbits;      // written bits (data masked by strobes)
  logic [REG_DATA_W-1:0]         rdata_d;
  logic [REG_DATA_W-1:0]         rdata_q;
  logic                          err_d;
  logic                          err_q;
  logic                          en_q;
  logic [NUM_SOURCES-1:0]        src_en_q;
  logic [15:0]                   sync_per_q;
  logic [NUM_SOURCES-1:0][7:0]   weight_q;
  logic [2:0][7:0]               gweight_q;
  logic [WREGS*4-1:0][7:0]       weight_all;  // weights padded to three registers

  if (NUM_SOURCES < 3 || NUM_SOURCES > WREGS * 4) begin : g_param_check
    $error("idl_funnel_regs: NUM_SOURCES must be 3 to 12");
  end

  assign acc_stb = regs.req & ~ack_q;
  assign wr_stb  = acc_stb & regs.we & ~err_d;
  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      wmask[8*b+:8] = {8{regs.wstrb[b]}};
    end
  end
  assign wbits = regs.wdata & wmask;

  always_comb begin
    weight_all = '0;
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      weight_all[k] = weight_q[k];
    end
  end

  always_comb begin
    rdata_d = '0;
    err_d   = 1'b0;
    unique case (regs.addr)
      OFS_CTRL:     rdata_d[0] = en_q;
      OFS_SRC_EN:   rdata_d[NUM_SOURCES-1:0] = src_en_q;
      OFS_SYNC_PER: rdata_d[15:0] = sync_per_q;
      OFS_FLUSH:    rdata_d[NUM_SOURCES-1:0] = flush_busy_i;
      OFS_STATUS:   rdata_d[0] = empty_i;
      OFS_WEIGHT0:  rdata_d = weight_all[3:0];
      OFS_WEIGHT1:  rdata_d = weight_all[7:4];
      OFS_WEIGHT2:  rdata_d = weight_all[11:8];
      OFS_GWEIGHT:  rdata_d[23:0] = gweight_q;
      default:      err_d = 1'b1;
    endcase
  end

  // Configuration registers.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_q       <= 1'b0;
      src_en_q   <= '1;
      sync_per_q <= SYNC_PER_RST;
    end else if (wr_stb) begin
      if (regs.addr == OFS_CTRL && regs.wstrb[0]) begin
        en_q <= regs.wdata[0];
      end
      if (regs.addr == OFS_SRC_EN) begin
        src_en_q <= (src_en_q & ~wmask[NUM_SOURCES-1:0]) | wbits[NUM_SOURCES-1:0];
      end
      if (regs.addr == OFS_SYNC_PER) begin
        sync_per_q <= (sync_per_q & ~wmask[15:0]) | wbits[15:0];
      end
    end
  end

  // Weight registers: input k is byte k % 4 of weight register k / 4.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      weight_q  <= {NUM_SOURCES{WEIGHT_RST}};
      gweight_q <= GWEIGHT_RST;
    end else if (wr_stb) begin
      for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
        if (regs.addr == OFS_WEIGHT0 + 12'(4 * (k / 4)) && regs.wstrb[k%4]) begin
          weight_q[k] <= regs.wdata[8*(k%4)+:8];
        end
      end
      for (int unsigned g = 0; g < 3; g++) begin
        if (regs.addr == OFS_GWEIGHT && regs.wstrb[g]) begin
          gweight_q[g] <= regs.wdata[8*g+:8];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      rdata_q <= '0;
      err_q   <= 1'b0;
    end else begin
      ack_q <= acc_stb;
      if (acc_stb) begin
        rdata_q <= rdata_d;
        err_q   <= err_d;
      end
    end
  end

  assign regs.ack      = ack_q;
  assign regs.rdata    = rdata_q;
  assign regs.err      = err_q;
  assign en_o          = en_q;
  assign src_en_o      = src_en_q;
  assign sync_period_o = sync_per_q;
  assign weight_o      = weight_q;
  assign gweight_o     = gweight_q;
  assign flush_req_o   = wr_stb & (regs.addr == OFS_FLUSH);
  assign flush_mask_o  = wbits[NUM_SOURCES-1:0];
  assign flush_sync_o  = wbits[FLUSH_SYNC];

endmodule
