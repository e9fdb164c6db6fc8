// idl_pwr_regs: register frame 7 of the power and clock controller (doc/pwr.rst,
//   "Registers"). One clock: the gated system clock.
// Function: PWR_CTRL, PWR_WAKE_EN, PWR_TIMEOUT and PWR_SRC_IDLE (RW); PWR_STATUS, PWR_QREQ
//   and the accept and deny counters (RO), assembled here from the trace always-on part's
//   status registers and the memory sink's gate.
// Latency: the register bus answers one cycle after req rises; a write takes effect at the
//   edge that raises ack; a status bit is 2 to 3 cycles behind its trace register.
// Handshakes: regs is the frame's register bus (idl_reg_if.dev, AW = FRAME_OFS_W). Byte
//   strobes are honoured; unmapped offsets answer err; writes to read-only registers are
//   ignored without error.
// Crossings: the trace-domain status levels enter one idl_sync_2ff at this module's port;
//   the counters arrive through idl_sync_gray (instantiated by idl_pwr), msink_gated_i is of
//   this clock.
module idl_pwr_regs
  import idl_pkg::*;
  import idl_pwr_pkg::*;
#(
  parameter int unsigned  NUM_CORES = 4,              // cores
  localparam int unsigned NC        = NUM_CORES,
  localparam int unsigned NCH       = NUM_CORES + 1   // channels: cores, then the subsystem
) (
  // clock and reset (system domain)
  input  logic                        clk_i,            // system clock (sys_gclk)
  input  logic                        rst_ni,           // synchronous reset, active low
  // register frame 7
  idl_reg_if.dev                      regs,             // AW = FRAME_OFS_W
  // configuration
  output logic [CTRL_W-1:0]           ctrl_o,           // PWR_CTRL
  output logic [WAKE_W-1:0]           wake_en_o,        // PWR_WAKE_EN
  output logic [TMO_W-1:0]            timeout_o,        // PWR_TIMEOUT
  output logic [IDLE_W-1:0]           src_idle_o,       // PWR_SRC_IDLE
  output logic                        sys_cg_force_o,   // bus encoders: keep gates open
  // status of the trace domain (async here; every bit a register there)
  input  logic [NCH-1:0]              qaccept_ni,       // QACCEPTn per channel
  input  logic [NCH-1:0]              qdeny_i,          // QDENY per channel
  input  logic [NCH-1:0]              tmo_last_i,       // last deny was a time-out
  input  logic [NC-1:0]               gate_off_i,       // core root gate requests
  input  logic [NCH-1:0]              qreq_s_i,         // QREQn as synchronized there
  input  logic                        sink_gated_i,     // on-chip sink gate closed (register)
  // status of this domain
  input  logic                        msink_gated_i,    // memory sink gate closed
  input  logic [NCH-1:0][EVCNT_W-1:0] acc_cnt_i,        // accepts (idl_sync_gray)
  input  logic [NCH-1:0][EVCNT_W-1:0] deny_cnt_i        // denies (idl_sync_gray)
);

  localparam int unsigned CNT_IDX_W = $clog2(MAX_CORES);
  localparam int unsigned CNT_LSB = 2;  // word offset of PWR_CORE_CNT[i]

  logic                  acc_q;       // ack register
  logic                  acc_stb;     // access performed this cycle
  logic                  wr_stb;
  logic [REG_DATA_W-1:0] wmask;       // write bit mask from wstrb
  logic [REG_DATA_W-1:0] rdata_d;
  logic [REG_DATA_W-1:0] rdata_q;
  logic                  err_d;
  logic                  err_q;
  logic                  core_cnt_sel;  // offset is one of PWR_CORE_CNT[i]
  logic [CNT_IDX_W-1:0]  core_cnt_idx;
  logic [CTRL_W-1:0]     ctrl_q;
  logic [CTRL_W-1:0]     ctrl_d;
  logic [WAKE_W-1:0]     wake_en_q;
  logic [WAKE_W-1:0]     wake_en_d;
  logic [TMO_W-1:0]      timeout_q;
  logic [TMO_W-1:0]      timeout_d;
  logic [IDLE_W-1:0]     src_idle_q;
  logic [IDLE_W-1:0]     src_idle_d;

  if (TMO_W > REG_DATA_W || IDLE_W > REG_DATA_W) begin : g_check_w
    $error("idl_pwr_regs: a field is wider than a register");
  end
  if (NC < 1 || NC > MAX_CORES) begin : g_check_cores
    $error("idl_pwr_regs: NUM_CORES must be 1 to 4");
  end

  // ---- status ----------------------------------------------------------------------------
  // Trace always-on registers, synchronized bit by bit (reset: QACCEPTn and QREQn high).
  // Fields, from the top: QREQn, sink gate, core gates, time-outs, QDENY, QACCEPTn.
  localparam int unsigned T2R_W = 5 * NCH;
  localparam logic [T2R_W-1:0] T2R_RESET = {{NCH{1'b1}}, {(3 * NCH) {1'b0}}, {NCH{1'b1}}};

  logic [NCH-1:0]                      qaccept_n_s;
  logic [NCH-1:0]                      qdeny_s;
  logic [NCH-1:0]                      tmo_last_s;
  logic [NC-1:0]                       gate_off_s;
  logic                                sink_gated_s;
  logic [NCH-1:0]                      qreq_s;
  logic [REG_DATA_W-1:0]               status;
  logic [REG_DATA_W-1:0]               qreq_word;
  logic [MAX_CORES-1:0][2*EVCNT_W-1:0] core_cnt;
  logic [2*EVCNT_W-1:0]                sys_cnt;

  idl_sync_2ff #(
    .W        (T2R_W),
    .RESET_VAL(T2R_RESET)
  ) u_sync_t2r (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   ({qreq_s_i, sink_gated_i, gate_off_i, tmo_last_i, qdeny_i, qaccept_ni}),
    .q_o   ({qreq_s, sink_gated_s, gate_off_s, tmo_last_s, qdeny_s, qaccept_n_s})
  );

  always_comb begin
    status                          = '0;
    status[ST_CORE_ACC+:NC]         = ~qaccept_n_s[NC-1:0];
    status[ST_CORE_DENY+:NC]        = qdeny_s[NC-1:0];
    status[ST_SYS_ACC]              = !qaccept_n_s[NC];
    status[ST_SYS_DENY]             = qdeny_s[NC];
    status[ST_CORE_TMO+:NC]         = tmo_last_s[NC-1:0];
    status[ST_SYS_TMO]              = tmo_last_s[NC];
    status[ST_SINK_CG]              = sink_gated_s;
    status[ST_MSINK_CG]             = msink_gated_i;
    status[ST_CORE_GATE+:NC]        = gate_off_s;
    qreq_word                       = '0;
    qreq_word[QREQ_CORE+:MAX_CORES] = '1;
    qreq_word[QREQ_CORE+:NC]        = qreq_s[NC-1:0];
    qreq_word[QREQ_SYS]             = qreq_s[NC];
  end

  always_comb begin
    core_cnt = '0;
    for (int unsigned i = 0; i < NC; i++) begin
      core_cnt[i] = {deny_cnt_i[i], acc_cnt_i[i]};
    end
    sys_cnt = {deny_cnt_i[NC], acc_cnt_i[NC]};
  end

  // ---- register access -----------------------------------------------------------------
  assign acc_stb = regs.req & ~acc_q;
  assign wr_stb  = acc_stb & regs.we & ~err_d;

  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      wmask[8*b+:8] = {8{regs.wstrb[b]}};
    end
  end

  assign core_cnt_sel = (regs.addr[FRAME_OFS_W-1:CNT_LSB+CNT_IDX_W] ==
                         OFS_CORE_CNT[FRAME_OFS_W-1:CNT_LSB+CNT_IDX_W]) &&
                        (regs.addr[CNT_LSB-1:0] == '0);
  assign core_cnt_idx = regs.addr[CNT_LSB+:CNT_IDX_W];

  always_comb begin
    rdata_d = '0;
    err_d   = 1'b0;
    if (core_cnt_sel) begin
      rdata_d[2*EVCNT_W-1:0] = core_cnt[core_cnt_idx];
    end else begin
      unique case (regs.addr)
        OFS_CTRL:     rdata_d[CTRL_W-1:0] = ctrl_q;
        OFS_WAKE_EN:  rdata_d[WAKE_W-1:0] = wake_en_q;
        OFS_TIMEOUT:  rdata_d[TMO_W-1:0] = timeout_q;
        OFS_SRC_IDLE: rdata_d[IDLE_W-1:0] = src_idle_q;
        OFS_STATUS:   rdata_d = status;
        OFS_QREQ:     rdata_d = qreq_word;
        OFS_SYS_CNT:  rdata_d[2*EVCNT_W-1:0] = sys_cnt;
        default:      err_d = 1'b1;
      endcase
    end
  end

  // ---- configuration registers ---------------------------------------------------------
  always_comb begin
    ctrl_d     = ctrl_q;
    wake_en_d  = wake_en_q;
    timeout_d  = timeout_q;
    src_idle_d = src_idle_q;
    if (wr_stb) begin
      unique case (regs.addr)
        OFS_CTRL: begin
          ctrl_d = (ctrl_q & ~wmask[CTRL_W-1:0]) | (regs.wdata[CTRL_W-1:0] & wmask[CTRL_W-1:0]);
        end
        OFS_WAKE_EN: begin
          wake_en_d = (wake_en_q & ~wmask[WAKE_W-1:0]) |
                      (regs.wdata[WAKE_W-1:0] & wmask[WAKE_W-1:0]);
        end
        OFS_TIMEOUT: begin
          timeout_d = (timeout_q & ~wmask[TMO_W-1:0]) | (regs.wdata[TMO_W-1:0] & wmask[TMO_W-1:0]);
        end
        OFS_SRC_IDLE: begin
          src_idle_d = (src_idle_q & ~wmask[IDLE_W-1:0]) |
                       (regs.wdata[IDLE_W-1:0] & wmask[IDLE_W-1:0]);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_q      <= 1'b0;
      ctrl_q     <= CTRL_RESET;
      wake_en_q  <= WAKE_EN_RESET;
      timeout_q  <= TIMEOUT_RESET;
      src_idle_q <= SRC_IDLE_RESET;
    end else begin
      acc_q      <= acc_stb;
      ctrl_q     <= ctrl_d;
      wake_en_q  <= wake_en_d;
      timeout_q  <= timeout_d;
      src_idle_q <= src_idle_d;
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

  // Every field is at most 16 bits wide: the upper byte strobes select nothing.
  logic unused_wmask;
  assign unused_wmask = ^wmask[REG_DATA_W-1:TMO_W];

  assign regs.ack   = acc_q;
  assign regs.rdata = rdata_q;
  assign regs.err   = err_q;
  assign ctrl_o     = ctrl_q;
  assign wake_en_o  = wake_en_q;
  assign timeout_o  = timeout_q;
  assign src_idle_o = src_idle_q;

  // The bus encoders are in this domain: the policy needs no synchronizer.
  assign sys_cg_force_o = !ctrl_q[CTRL_SRC_CG_EN];

endmodule
