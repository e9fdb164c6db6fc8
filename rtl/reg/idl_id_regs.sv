// idl_id_regs: register frame 0 (system clock domain): ID, version, configuration
// discovery, interrupt status and enable, error status and the register-bridge time-out.
// Function: one access per request; reads return the register, writes honour wstrb; W1C
//   bits clear where a written byte lane carries a one. An offset that is not a register
//   answers err and changes nothing. Writes to read-only registers are ignored (no err).
//   Each event and error input sets its status bit in every cycle it is high; a set wins over
//   a clear in the same cycle. IRQ_STATUS[2] is set in every cycle in which any ERR_STATUS
//   bit is set, so it cannot be cleared before ERR_STATUS. The irq outputs are registers
//   equal to status AND enable at all times. bridge_timeout_o is BRIDGE_TIMEOUT, raised to
//   16 when it holds less; reads return the value written.
// Latency: regs.ack 1 cycle after regs.req rises. A status bit is set 1 cycle after its
//   input, and its irq output rises in that same cycle.
// Handshakes: idl_reg_if device (AW = FRAME_OFS_W).
module idl_id_regs
  import idl_pkg::*;
#(
  parameter int unsigned NUM_CORES       = 4,      // cores traced
  parameter int unsigned RETIRE_WIDTH    = 2,      // retirement slots per core
  parameter int unsigned NUM_TAPS        = 4,      // AXI taps
  parameter int unsigned MAX_OUTSTANDING = 16,     // tracked transactions per direction
  parameter int unsigned DICT_ENTRIES    = 16,     // dictionary entries
  parameter int unsigned FUNNEL_W        = 64,     // funnel width in bits
  parameter int unsigned SINK_BYTES      = 32768,  // on-chip sink size
  parameter int unsigned HIST_BINS       = 16      // latency histogram bins
) (
  // clock and reset (system domain)
  input  logic             clk_i,             // system clock
  input  logic             rst_ni,            // synchronous reset, active low
  // register bus
  idl_reg_if.dev           regs,              // frame 0 (AW = FRAME_OFS_W)
  // status inputs, one-cycle or level, system domain
  input  logic             evt_trigger_i,     // trigger fired: IRQ_STATUS[0]
  input  logic             evt_sink_i,        // sink fill at threshold: IRQ_STATUS[1]
  input  logic             err_bridge_i,      // register bridge time-out: ERR_STATUS[0]
  input  logic             err_msink_i,       // memory sink bus error: ERR_STATUS[1]
  input  logic             err_tap_i,         // tap protocol error: ERR_STATUS[2]
  input  logic             err_dap_i,         // debug-access error: ERR_STATUS[3]
  input  logic             err_msink_prot_i,  // memory sink protocol error: ERR_STATUS[4]
  input  logic             err_tslock_i,      // timestamp link lock lost: ERR_STATUS[5]
  // interrupts, registered levels
  output logic             irq_trigger_o,     // IRQ_STATUS[0] & IRQ_ENABLE[0]
  output logic             irq_sink_o,        // IRQ_STATUS[1] & IRQ_ENABLE[1]
  output logic             irq_error_o,       // IRQ_STATUS[2] & IRQ_ENABLE[2]
  // configuration
  output logic [REG_TMO_W-1:0] bridge_timeout_o   // register-bridge time-out, at least 16
);

  // ---- register map -------------------------------------------------------------------------
  localparam logic [FRAME_OFS_W-1:0] OFS_ID = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] OFS_VERSION = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] OFS_CFG0 = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] OFS_CFG1 = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] OFS_CFG2 = 12'h010;
  localparam logic [FRAME_OFS_W-1:0] OFS_SINK_BYTES = 12'h014;
  localparam logic [FRAME_OFS_W-1:0] OFS_IRQ_STATUS = 12'h020;
  localparam logic [FRAME_OFS_W-1:0] OFS_IRQ_ENABLE = 12'h024;
  localparam logic [FRAME_OFS_W-1:0] OFS_ERR_STATUS = 12'h028;
  localparam logic [FRAME_OFS_W-1:0] OFS_BRIDGE_TIMEOUT = 12'h02C;

  localparam int unsigned NUM_IRQ = 3;  // IRQ_STATUS / IRQ_ENABLE bits
  localparam int unsigned IRQ_TRIG = 0;
  localparam int unsigned IRQ_SINK = 1;
  localparam int unsigned IRQ_ERROR = 2;
  localparam int unsigned NUM_ERR = 6;  // ERR_STATUS bits
  localparam int unsigned ERR_BRIDGE = 0;
  localparam int unsigned ERR_MSINK = 1;
  localparam int unsigned ERR_TAP = 2;
  localparam int unsigned ERR_DAP = 3;
  localparam int unsigned ERR_MSINK_PROT = 4;
  localparam int unsigned ERR_TSLOCK = 5;
  localparam logic [REG_TMO_W-1:0] TMO_RESET = 16'd1024;
  localparam logic [REG_TMO_W-1:0] TMO_MIN = 16'd16;

  localparam int unsigned NUM_SOURCES = NUM_CORES + NUM_TAPS + 1;
  localparam logic [31:0] CFG0_VALUE = {
    8'(DICT_ENTRIES),
    8'(MAX_OUTSTANDING),
    4'(NUM_SOURCES),
    4'(NUM_TAPS),
    4'(RETIRE_WIDTH),
    4'(NUM_CORES)
  };
  localparam logic [31:0] CFG1_VALUE = {
    11'd0, 5'($clog2(SINK_BYTES)), 8'(HIST_BINS), 8'(FUNNEL_W / 8)
  };
  localparam logic [31:0] CFG2_VALUE = {
    12'd0, 4'(NUM_WIN), 4'(NUM_CTI_CH), 4'(NUM_SEQ), 4'(NUM_CNT), 4'(NUM_CMP)
  };
  localparam logic [31:0] SINK_BYTES_VALUE = 32'(SINK_BYTES);

  // ---- parameter checks (ranges of doc/architecture.rst) ------------------------------------
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : g_check_cores
    $error("idl_id_regs: NUM_CORES must be 1 to 4");
  end
  if (RETIRE_WIDTH < 1 || RETIRE_WIDTH > 2) begin : g_check_retire
    $error("idl_id_regs: RETIRE_WIDTH must be 1 or 2");
  end
  if (NUM_TAPS < 1 || NUM_TAPS > MAX_TAPS) begin : g_check_taps
    $error("idl_id_regs: NUM_TAPS must be 1 to 4");
  end
  if (MAX_OUTSTANDING < 1 || MAX_OUTSTANDING > 16) begin : g_check_outstanding
    $error("idl_id_regs: MAX_OUTSTANDING must be 1 to 16");
  end
  if (DICT_ENTRIES < 2 || DICT_ENTRIES > 64 ||
      (DICT_ENTRIES & (DICT_ENTRIES - 1)) != 0) begin : g_check_dict
    $error("idl_id_regs: DICT_ENTRIES must be a power of two from 2 to 64");
  end
  if (FUNNEL_W != 32 && FUNNEL_W != 64) begin : g_check_funnel
    $error("idl_id_regs: FUNNEL_W must be 32 or 64");
  end
  if (SINK_BYTES < 1024 || (SINK_BYTES & (SINK_BYTES - 1)) != 0) begin : g_check_sink
    $error("idl_id_regs: SINK_BYTES must be a power of two of at least 1024");
  end
  if (HIST_BINS < 2 || HIST_BINS > 16) begin : g_check_bins
    $error("idl_id_regs: HIST_BINS must be 2 to 16");
  end
  if (regs.AW != FRAME_OFS_W) begin : g_check_aw
    $error("idl_id_regs: regs must be an idl_reg_if with AW = FRAME_OFS_W");
  end

  logic                  start;       // first cycle of an access
  logic                  mapped;      // the offset is a register of this frame
  logic                  wr;          // a write to a mapped offset
  logic [REG_DATA_W-1:0] wmask;       // write data bits enabled by wstrb
  // verilator lint_off UNUSEDSIGNAL
  logic [REG_DATA_W-1:0] wbits;       // wdata & wmask; [31:16] is no field of frame 0
  // verilator lint_on UNUSEDSIGNAL
  logic [REG_DATA_W-1:0] rd_value;    // register at the offset
  logic                  ack_q;
  logic                  err_q;       // response registers (datapath, enabled by start)
  logic [REG_DATA_W-1:0] rdata_q;
  logic [REG_DATA_W-1:0] rdata_d;
  logic [NUM_IRQ-1:0]    irq_status_q;
  logic [NUM_IRQ-1:0]    irq_status_d;
  logic [NUM_IRQ-1:0]    irq_enable_q;
  logic [NUM_IRQ-1:0]    irq_enable_d;
  logic [NUM_ERR-1:0]    err_status_q;
  logic [NUM_ERR-1:0]    err_status_d;
  logic [REG_TMO_W-1:0]      tmo_q;       // BRIDGE_TIMEOUT as written
  logic [REG_TMO_W-1:0]      tmo_d;
  logic [NUM_IRQ-1:0]    irq_q;       // interrupt output registers
  logic [NUM_IRQ-1:0]    irq_d;
  logic [REG_TMO_W-1:0]      tmo_out_q;   // BRIDGE_TIMEOUT raised to the minimum
  logic [REG_TMO_W-1:0]      tmo_out_d;

  // ---- access decode ------------------------------------------------------------------------
  // regs.req is still high in the ack cycle: a new access starts only after it.
  assign start = regs.req & ~ack_q;

  always_comb begin
    mapped   = 1'b1;
    rd_value = '0;
    unique case (regs.addr)
      OFS_ID:             rd_value = ID_VALUE;
      OFS_VERSION:        rd_value = VERSION_VALUE;
      OFS_CFG0:           rd_value = CFG0_VALUE;
      OFS_CFG1:           rd_value = CFG1_VALUE;
      OFS_CFG2:           rd_value = CFG2_VALUE;
      OFS_SINK_BYTES:     rd_value = SINK_BYTES_VALUE;
      OFS_IRQ_STATUS:     rd_value = REG_DATA_W'(irq_status_q);
      OFS_IRQ_ENABLE:     rd_value = REG_DATA_W'(irq_enable_q);
      OFS_ERR_STATUS:     rd_value = REG_DATA_W'(err_status_q);
      OFS_BRIDGE_TIMEOUT: rd_value = REG_DATA_W'(tmo_q);
      default:            mapped   = 1'b0;
    endcase
  end

  assign wr = start & regs.we & mapped;

  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      wmask[8*b+:8] = {8{regs.wstrb[b]}};
    end
  end

  assign wbits   = regs.wdata & wmask;
  assign rdata_d = regs.we ? '0 : rd_value;

  // ---- status registers (set wins over write-one-to-clear) ----------------------------------
  always_comb begin
    err_status_d = err_status_q;
    if (wr && regs.addr == OFS_ERR_STATUS) begin
      err_status_d = err_status_q & ~wbits[NUM_ERR-1:0];
    end
    err_status_d[ERR_BRIDGE] = err_status_d[ERR_BRIDGE] | err_bridge_i;
    err_status_d[ERR_MSINK]  = err_status_d[ERR_MSINK] | err_msink_i;
    err_status_d[ERR_TAP]    = err_status_d[ERR_TAP] | err_tap_i;
    err_status_d[ERR_DAP]    = err_status_d[ERR_DAP] | err_dap_i;
    err_status_d[ERR_MSINK_PROT] = err_status_d[ERR_MSINK_PROT] | err_msink_prot_i;
    err_status_d[ERR_TSLOCK]     = err_status_d[ERR_TSLOCK] | err_tslock_i;
  end

  always_comb begin
    irq_status_d = irq_status_q;
    if (wr && regs.addr == OFS_IRQ_STATUS) begin
      irq_status_d = irq_status_q & ~wbits[NUM_IRQ-1:0];
    end
    irq_status_d[IRQ_TRIG]  = irq_status_d[IRQ_TRIG] | evt_trigger_i;
    irq_status_d[IRQ_SINK]  = irq_status_d[IRQ_SINK] | evt_sink_i;
    irq_status_d[IRQ_ERROR] = irq_status_d[IRQ_ERROR] | (|err_status_d);
  end

  // ---- control registers --------------------------------------------------------------------
  always_comb begin
    irq_enable_d = irq_enable_q;
    if (wr && regs.addr == OFS_IRQ_ENABLE) begin
      irq_enable_d = (irq_enable_q & ~wmask[NUM_IRQ-1:0]) | wbits[NUM_IRQ-1:0];
    end
  end

  always_comb begin
    tmo_d = tmo_q;
    if (wr && regs.addr == OFS_BRIDGE_TIMEOUT) begin
      tmo_d = (tmo_q & ~wmask[REG_TMO_W-1:0]) | wbits[REG_TMO_W-1:0];
    end
  end

  // ---- outputs: registered from the next state, so they equal their sources every cycle ----
  assign irq_d     = irq_status_d & irq_enable_d;
  assign tmo_out_d = (tmo_d < TMO_MIN) ? TMO_MIN : tmo_d;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_q        <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      err_status_q <= '0;
      tmo_q        <= TMO_RESET;
      irq_q        <= '0;
      tmo_out_q    <= TMO_RESET;
    end else begin
      ack_q        <= start;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      err_status_q <= err_status_d;
      tmo_q        <= tmo_d;
      irq_q        <= irq_d;
      tmo_out_q    <= tmo_out_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      rdata_q <= rdata_d;
      err_q   <= ~mapped;
    end
  end

  assign regs.ack         = ack_q;
  assign regs.rdata       = rdata_q;
  assign regs.err         = err_q;
  assign irq_trigger_o    = irq_q[IRQ_TRIG];
  assign irq_sink_o       = irq_q[IRQ_SINK];
  assign irq_error_o      = irq_q[IRQ_ERROR];
  assign bridge_timeout_o = tmo_out_q;

endmodule
