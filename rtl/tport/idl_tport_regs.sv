// idl_tport_regs: register frame 10 (trace port and replicator filters) in the trace domain
//   (doc/tport.rst, Registers).
// Function: decodes the frame, holds EN, the quasi-static port configuration (written only
//   when the write finds EN 0 and the port domain off), the three replicator filters, the
//   stop-pending flag, and turns STOP and TP_TRIGGER writes into one-cycle commands. Reads
//   TP_STATUS and TP_BYTES from the snapshot of the port domain.
// Latency: regs.ack 1 cycle after regs.req; after each ack req is ignored for one cycle.
// Handshakes: idl_reg_if device; write side effects happen once, in the accepting cycle.
module idl_tport_regs
  import idl_pkg::*;
  import idl_tport_pkg::*;
#(
  parameter int unsigned W        = 64,  // funnel word width, 32 or 64
  parameter int unsigned TP_MAX_W = 16,  // data pins, 4, 8 or 16
  localparam int unsigned NOUT = REPL_OUTS
) (
  // clock and reset (trace domain)
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // register access, frame 10
  idl_reg_if.dev                  regs,
  // configuration to the port domain (quasi-static, doc/tport.rst)
  output logic                    cfg_en_o,          // TP_CTRL.EN
  output logic                    cfg_ctl_o,
  output logic                    cfg_trig_stop_o,
  output logic [TP_WIDTH_W-1:0]   cfg_width_o,
  output logic                    cfg_pat_en_o,
  output logic [TP_PAT_SEL_W-1:0] cfg_pat_sel_o,
  output logic                    cfg_pat_cont_o,
  output logic [TP_PERIOD_W-1:0]  cfg_period_o,
  output logic [REG_DATA_W-1:0]   cfg_post_o,
  output logic [REG_DATA_W-1:0]   cfg_pat_count_o,
  // replicator filters, one per output
  output logic [NOUT-1:0][NUM_SRC_IDS-1:0] filter_o,
  // commands
  output logic                    cmd_stop_o,        // pulse: stop with flush
  output logic                    cmd_trig_o,        // pulse: software trigger
  // port-domain state (synchronized or snapshot)
  input  logic                    tp_on_i,           // the port domain sees EN
  input  logic                    tp_run_i,          // the port takes words
  input  logic [TP_SNAP_FLAGS_W-1:0] snap_flags_i,
  input  logic [TP_BYTES_W-1:0]   snap_bytes_i
);

  localparam int unsigned WORD_LSB = $clog2(REG_STRB_W);
  localparam int unsigned LW = $clog2(TP_MAX_W);
  localparam int unsigned CFG_W = TP_CTRL_PAT_CONT - TP_CTRL_CTL + 1;  // TP_CTRL[11:2]

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,  // waiting for an access
    ST_ACK  = 2'd1,  // ack this cycle
    ST_HOLD = 2'd2   // cycle after ack: req ignored
  } state_e;

  state_e                          state_q;
  logic                            start;
  logic                            wr;
  logic [FRAME_OFS_W-1:0]          ofs;
  logic                            hit;
  logic [REG_DATA_W-1:0]           rd_mux;
  logic [REG_DATA_W-1:0]           wmask;
  logic [REG_DATA_W-1:0]           rdata_q;
  logic                            err_q;
  logic                            qs_ok;        // quasi-static fields may be written
  logic                            en_q;
  logic [CFG_W-1:0]                cfg_q;        // TP_CTRL[11:2] as stored
  logic [CFG_W-1:0]                cfg_wr;       // written value, width clamped
  logic [TP_PERIOD_W-1:0]          period_q;
  logic [TP_PERIOD_W-1:0]          period_wr;
  logic [REG_DATA_W-1:0]           post_q;
  logic [REG_DATA_W-1:0]           pat_count_q;
  logic [NOUT-1:0][NUM_SRC_IDS-1:0] filter_q;
  logic                            stop_pend_q;
  logic                            wr_ctrl;
  logic [REG_DATA_W-1:0]           ctrl_rd;
  logic [REG_DATA_W-1:0]           status_rd;
  logic [REG_DATA_W-1:0]           config_rd;
  logic [REG_DATA_W-1:0]           ctrl_new;     // TP_CTRL under the write strobes
  logic [REG_DATA_W-1:0]           period_new;   // TP_SYNC_PERIOD under the write strobes

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_tport_regs: W must be 32 or 64");
  end
  if (TP_MAX_W < 4 || TP_MAX_W > 16 || (TP_MAX_W & (TP_MAX_W - 1)) != 0) begin : g_param_check
    $error("idl_tport_regs: TP_MAX_W must be 4, 8 or 16");
  end

  // ---- access decode -------------------------------------------------------------------
  assign ofs     = {regs.addr[FRAME_OFS_W-1:WORD_LSB], WORD_LSB'(0)};
  assign start   = regs.req && (state_q == ST_IDLE);
  assign wr      = start && regs.we;
  assign wr_ctrl = wr && (ofs == TP_OFS_CTRL);
  assign qs_ok   = !en_q && !tp_on_i;

  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      wmask[8*b+:8] = {8{regs.wstrb[b]}};
    end
  end

  always_comb begin
    unique case (ofs)
      TP_OFS_CTRL, TP_OFS_STATUS, TP_OFS_BYTES, TP_OFS_SYNC_PERIOD, TP_OFS_POST_COUNT,
      TP_OFS_PAT_COUNT, TP_OFS_TRIGGER, TP_OFS_CONFIG, TP_OFS_FILTER0,
      TP_OFS_FILTER0 + 12'h004, TP_OFS_FILTER0 + 12'h008: hit = 1'b1;
      default: hit = 1'b0;
    endcase
  end

  // ---- read data -------------------------------------------------------------------------
  always_comb begin
    ctrl_rd                                  = '0;
    ctrl_rd[TP_CTRL_EN]                      = en_q;
    ctrl_rd[TP_CTRL_STOP]                    = stop_pend_q;
    ctrl_rd[TP_CTRL_PAT_CONT:TP_CTRL_CTL]    = cfg_q;
    status_rd                                = '0;
    status_rd[TP_SNAP_FLAGS_W-1:0]           = snap_flags_i;
    status_rd[TP_ST_TP_ON]                   = tp_on_i;
    status_rd[TP_ST_STOP_PEND]               = stop_pend_q;
    config_rd                                = '0;
    config_rd[4:0]                           = 5'(TP_MAX_W);
    config_rd[15:8]                          = 8'(W);
    config_rd[23:16]                         = 8'(TP_FIFO_DEPTH);
    config_rd[31:24]                         = 8'(tp_pat_words(W));
  end

  always_comb begin
    rd_mux = '0;
    unique case (ofs)
      TP_OFS_CTRL:               rd_mux = ctrl_rd;
      TP_OFS_STATUS:             rd_mux = status_rd;
      TP_OFS_BYTES:              rd_mux = snap_bytes_i;
      TP_OFS_SYNC_PERIOD:        rd_mux[TP_PERIOD_W-1:0] = period_q;
      TP_OFS_POST_COUNT:         rd_mux = post_q;
      TP_OFS_PAT_COUNT:          rd_mux = pat_count_q;
      TP_OFS_CONFIG:             rd_mux = config_rd;
      TP_OFS_FILTER0:            rd_mux[NUM_SRC_IDS-1:0] = filter_q[0];
      TP_OFS_FILTER0 + 12'h004:  rd_mux[NUM_SRC_IDS-1:0] = filter_q[1];
      TP_OFS_FILTER0 + 12'h008:  rd_mux[NUM_SRC_IDS-1:0] = filter_q[2];
      default:                   rd_mux = '0;
    endcase
  end

  // ---- access sequencing and response --------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: state_q <= start ? ST_ACK : ST_IDLE;
        ST_ACK:  state_q <= ST_HOLD;
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      rdata_q <= regs.we ? '0 : rd_mux;
      err_q   <= !hit;
    end
  end

  // ---- write values ------------------------------------------------------------------------
  // TP_CTRL[11:2] under the byte strobes; WIDTH above log2(TP_MAX_W) is stored as the maximum.
  always_comb begin
    ctrl_new = ({20'b0, cfg_q, 2'b00} & ~wmask) | (regs.wdata & wmask);
    cfg_wr   = ctrl_new[TP_CTRL_PAT_CONT:TP_CTRL_CTL];
    cfg_wr[TP_CTRL_PAT_EN-1-TP_CTRL_CTL] = 1'b0;  // TP_CTRL[7] is reserved
    if (ctrl_new[TP_CTRL_WIDTH_LSB+:TP_WIDTH_W] > TP_WIDTH_W'(LW)) begin
      cfg_wr[TP_CTRL_WIDTH_LSB-TP_CTRL_CTL+:TP_WIDTH_W] = TP_WIDTH_W'(LW);
    end
  end

  always_comb begin
    period_new = ({12'b0, period_q} & ~wmask) | (regs.wdata & wmask);
    period_wr  = period_new[TP_PERIOD_W-1:0];
    if (period_wr < TP_PERIOD_W'(TP_PERIOD_MIN)) begin
      period_wr = TP_PERIOD_W'(TP_PERIOD_MIN);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_q        <= 1'b0;
      cfg_q       <= '0;
      period_q    <= TP_PERIOD_W'(TP_PERIOD_RESET);
      post_q      <= '0;
      pat_count_q <= '0;
      filter_q    <= {NOUT{FILTER_RESET}};
    end else begin
      if (wr_ctrl && regs.wstrb[0]) begin
        en_q <= regs.wdata[TP_CTRL_EN];
      end
      if (wr_ctrl && qs_ok) begin
        cfg_q <= cfg_wr;
      end
      if (wr && qs_ok && ofs == TP_OFS_SYNC_PERIOD) begin
        period_q <= period_wr;
      end
      if (wr && qs_ok && ofs == TP_OFS_POST_COUNT) begin
        post_q <= (post_q & ~wmask) | (regs.wdata & wmask);
      end
      if (wr && qs_ok && ofs == TP_OFS_PAT_COUNT) begin
        pat_count_q <= (pat_count_q & ~wmask) | (regs.wdata & wmask);
      end
      for (int unsigned o = 0; o < NOUT; o++) begin
        if (wr && ofs == TP_OFS_FILTER0 + FRAME_OFS_W'(4 * o)) begin
          filter_q[o] <= (filter_q[o] & ~wmask[NUM_SRC_IDS-1:0]) |
                         (regs.wdata[NUM_SRC_IDS-1:0] & wmask[NUM_SRC_IDS-1:0]);
        end
      end
    end
  end

  // ---- commands and stop pending ---------------------------------------------------------
  assign cmd_stop_o = wr_ctrl && regs.wstrb[0] && regs.wdata[TP_CTRL_EN] &&
                      regs.wdata[TP_CTRL_STOP] && en_q && tp_run_i && !stop_pend_q;
  assign cmd_trig_o = wr && regs.wstrb[0] && (ofs == TP_OFS_TRIGGER) && regs.wdata[0];

  // Pending from the request until the port no longer takes words (it took the marker) or
  // EN is cleared.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stop_pend_q <= 1'b0;
    end else if (cmd_stop_o) begin
      stop_pend_q <= 1'b1;
    end else if (!en_q || !tp_run_i) begin
      stop_pend_q <= 1'b0;
    end
  end

  // ---- outputs -------------------------------------------------------------------------
  assign cfg_en_o        = en_q;
  assign cfg_ctl_o       = cfg_q[TP_CTRL_CTL-TP_CTRL_CTL];
  assign cfg_trig_stop_o = cfg_q[TP_CTRL_TRIG_STOP-TP_CTRL_CTL];
  assign cfg_width_o     = cfg_q[TP_CTRL_WIDTH_LSB-TP_CTRL_CTL+:TP_WIDTH_W];
  assign cfg_pat_en_o    = cfg_q[TP_CTRL_PAT_EN-TP_CTRL_CTL];
  assign cfg_pat_sel_o   = cfg_q[TP_CTRL_PAT_SEL_LSB-TP_CTRL_CTL+:TP_PAT_SEL_W];
  assign cfg_pat_cont_o  = cfg_q[TP_CTRL_PAT_CONT-TP_CTRL_CTL];
  assign cfg_period_o    = period_q;
  assign cfg_post_o      = post_q;
  assign cfg_pat_count_o = pat_count_q;
  assign filter_o        = filter_q;
  assign regs.ack        = (state_q == ST_ACK);
  assign regs.rdata      = rdata_q;
  assign regs.err        = err_q;

  logic unused_addr_lsb;
  assign unused_addr_lsb = ^{regs.addr[WORD_LSB-1:0], ctrl_new[REG_DATA_W-1:TP_CTRL_PAT_CONT+1],
                             ctrl_new[TP_CTRL_STOP:TP_CTRL_EN],
                             period_new[REG_DATA_W-1:TP_PERIOD_W]};

endmodule
