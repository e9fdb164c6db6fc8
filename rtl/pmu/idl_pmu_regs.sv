// idl_pmu_regs: register slice of the performance monitor (frame 24 + j, system clock).
// Function: PMU_CTRL, PMU_CMD, PMU_STATUS, PMU_OVF, thresholds, windows, histogram bounds and
//   the read-only snapshot words as in doc/pmu.rst; writes honour the byte strobes; an
//   offset that is not a register, or a write to a read-only register, answers err and
//   changes nothing. The running state is kept here: START sets it and STOP (which wins)
//   clears it at the edge of the write.
// Latency: ack one cycle after req rises, with rdata and err; a write takes effect at that
//   edge; command pulses are high in the cycle the write is accepted.
// Handshakes: reg_* is the idl_reg_if device side (req held until ack, one access at a
//   time).
module idl_pmu_regs
  import idl_pkg::*;
  import idl_pmu_pkg::*;
#(
  parameter int unsigned HIST_BINS = 16  // histogram bins per direction, 2..16
) (
  // clock and reset
  input  logic                                  clk_i,         // system clock
  input  logic                                  rst_ni,        // synchronous reset
  // register bus (device)
  input  logic                                  reg_req_i,     // access request
  input  logic                                  reg_we_i,      // write
  /* verilator lint_off UNUSEDSIGNAL */ // addr[1:0]: registers are word aligned
  input  logic [FRAME_OFS_W-1:0]                reg_addr_i,    // byte offset in the frame
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [REG_DATA_W-1:0]                 reg_wdata_i,   // write data
  input  logic [REG_STRB_W-1:0]                 reg_wstrb_i,   // byte strobes
  output logic                                  reg_ack_o,     // one-cycle completion
  output logic [REG_DATA_W-1:0]                 reg_rdata_o,   // read data
  output logic                                  reg_err_o,     // unmapped or read-only
  // configuration out
  output logic                                  running_o,     // counting
  output logic                                  en_o,          // PMU_CTRL.EN
  output logic                                  sat_o,         // PMU_CTRL.SAT
  output logic [NUM_WIN-1:0]                    win_en_o,      // PMU_CTRL.WIN_EN
  output logic                                  lat_ev_en_o,   // PMU_CTRL.LAT_EV_EN
  output logic [NUM_WIN-1:0][AXI_ADDR_W-1:0]    win_base_o,    // window bases
  output logic [NUM_WIN-1:0][AXI_ADDR_W-1:0]    win_limit_o,   // window limits
  output logic [HIST_BINS-2:0][BOUND_W-1:0]     rd_bound_o,    // read bin bounds
  output logic [HIST_BINS-2:0][BOUND_W-1:0]     wr_bound_o,    // write bin bounds
  output logic [BOUND_W-1:0]                    rd_thresh_o,   // read latency threshold
  output logic [BOUND_W-1:0]                    wr_thresh_o,   // write latency threshold
  output logic                                  snap_o,        // pulse: SNAPSHOT
  output logic                                  clr_o,         // pulse: CLEAR
  // status in
  input  logic [SNAP_WORDS-1:0][REG_DATA_W-1:0] snap_words_i,  // snapshot copy
  input  logic [OVF_W-1:0]                      ovf_i,         // live overflow flags
  input  logic                                  snap_taken_i   // a snapshot since reset
);

  localparam int unsigned NB = HIST_BINS - 1;  // bounds per direction

  if ((HIST_BINS < 2) || (HIST_BINS > MAX_BINS)) begin : g_param_check
    $error("idl_pmu_regs: HIST_BINS must be 2 to 16");
  end

  // window register fields: offset bits [3:2] inside a window's 16 bytes
  localparam logic [1:0] WF_BASE_LO = 2'd0;
  localparam logic [1:0] WF_BASE_HI = 2'd1;
  localparam logic [1:0] WF_LIMIT_LO = 2'd2;
  localparam logic [1:0] WF_LIMIT_HI = 2'd3;
  localparam int unsigned BOUND_STEP = 16;  // reset bound i = BOUND_STEP (i + 1)

  // ---------------------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------------------
  logic                   ack_q;
  logic                   acc;        // access accepted this cycle
  logic [FRAME_OFS_W-1:0] ofs;        // word-aligned offset
  logic [REG_DATA_W-1:0]  bmask;      // byte strobes as a bit mask
  logic                   is_win;     // a window register
  logic [1:0]             win_idx;    // its window
  logic [1:0]             win_fld;    // its field
  logic                   is_rbound;  // a read bound
  logic                   is_wbound;  // a write bound
  logic [3:0]             bound_idx;  // its index
  logic                   is_snap;    // a snapshot word
  logic [SNAP_IDX_W-1:0]  snap_idx;   // its index
  logic                   mapped;     // a register
  logic                   rdonly;     // a read-only register
  logic                   wr;         // a write that takes effect

  assign acc = reg_req_i && !ack_q;
  assign ofs = {reg_addr_i[FRAME_OFS_W-1:2], 2'b00};

  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      bmask[b*8+:8] = {8{reg_wstrb_i[b]}};
    end
  end

  assign win_idx   = 2'((ofs - OFS_WIN_BASE) >> 4);
  assign win_fld   = ofs[3:2];
  assign is_win    = (ofs >= OFS_WIN_BASE) &&
                     (ofs < (OFS_WIN_BASE + FRAME_OFS_W'(NUM_WIN * WIN_STRIDE)));
  assign bound_idx = ofs[5:2];
  assign is_rbound = (ofs >= OFS_RD_BOUND) && (ofs < (OFS_RD_BOUND + FRAME_OFS_W'(4 * NB)));
  assign is_wbound = (ofs >= OFS_WR_BOUND) && (ofs < (OFS_WR_BOUND + FRAME_OFS_W'(4 * NB)));
  assign snap_idx  = ofs[SNAP_IDX_W+1:2];

  // snapshot words present in this configuration
  logic [SNAP_WORDS-1:0] snap_present;

  for (genvar k = 0; k < SNAP_WORDS; k++) begin : g_snap_present
    assign snap_present[k] = snap_mapped(k, HIST_BINS);
  end

  assign is_snap = (ofs >= OFS_SNAP) &&
                   (ofs < (OFS_SNAP + FRAME_OFS_W'(4 * SNAP_WORDS))) && snap_present[snap_idx];

  always_comb begin
    unique case (ofs)
      OFS_CTRL, OFS_CMD, OFS_RD_THRESH, OFS_WR_THRESH: begin
        mapped = 1'b1;
        rdonly = 1'b0;
      end
      OFS_STATUS, OFS_OVF: begin
        mapped = 1'b1;
        rdonly = 1'b1;
      end
      default: begin
        mapped = is_win || is_rbound || is_wbound || is_snap;
        rdonly = is_snap;
      end
    endcase
  end

  assign wr = acc && reg_we_i && mapped && !rdonly;

  // merge written bytes into a field
  function automatic logic [REG_DATA_W-1:0] merge(input logic [REG_DATA_W-1:0] old,
                                                  input logic [REG_DATA_W-1:0] data,
                                                  input logic [REG_DATA_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------------------
  logic                              sat_q;
  logic [NUM_WIN-1:0]                win_en_q;
  logic                              lat_ev_en_q;
  logic                              en_q;
  logic                              running_q;
  logic [BOUND_W-1:0]                rd_thresh_q;
  logic [BOUND_W-1:0]                wr_thresh_q;
  logic [NUM_WIN-1:0][AXI_ADDR_W-1:0] base_q;
  logic [NUM_WIN-1:0][AXI_ADDR_W-1:0] limit_q;
  logic [NB-1:0][BOUND_W-1:0]        rd_bound_q;
  logic [NB-1:0][BOUND_W-1:0]        wr_bound_q;
  logic [REG_DATA_W-1:0]             ctrl_rd;   // PMU_CTRL as read

  assign ctrl_rd = REG_DATA_W'({en_q, lat_ev_en_q, win_en_q, sat_q});

  logic cmd_wr;  // a PMU_CMD write with byte 0
  logic start;
  logic stop;

  assign cmd_wr = wr && (ofs == OFS_CMD) && reg_wstrb_i[0];
  assign start  = cmd_wr && reg_wdata_i[CMD_START];
  assign stop   = cmd_wr && reg_wdata_i[CMD_STOP];
  assign snap_o = cmd_wr && reg_wdata_i[CMD_SNAPSHOT];
  assign clr_o  = cmd_wr && reg_wdata_i[CMD_CLEAR];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sat_q       <= 1'b1;
      win_en_q    <= '0;
      lat_ev_en_q <= 1'b0;
      en_q        <= 1'b0;
      rd_thresh_q <= '1;
      wr_thresh_q <= '1;
    end else if (wr) begin
      unique case (ofs)
        OFS_CTRL: begin
          if (reg_wstrb_i[0]) begin
            sat_q       <= reg_wdata_i[CTRL_SAT];
            win_en_q    <= reg_wdata_i[CTRL_WIN_EN+:NUM_WIN];
            lat_ev_en_q <= reg_wdata_i[CTRL_LAT_EV_EN];
            en_q        <= reg_wdata_i[CTRL_EN];
          end
        end
        OFS_RD_THRESH: begin
          rd_thresh_q <= BOUND_W'(merge(REG_DATA_W'(rd_thresh_q), reg_wdata_i, bmask));
        end
        OFS_WR_THRESH: begin
          wr_thresh_q <= BOUND_W'(merge(REG_DATA_W'(wr_thresh_q), reg_wdata_i, bmask));
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else if (stop) begin
      running_q <= 1'b0;
    end else if (start) begin
      running_q <= 1'b1;
    end
  end

  // windows and bounds: configuration with reset values
  for (genvar w = 0; w < NUM_WIN; w++) begin : g_win
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        base_q[w]  <= '0;
        limit_q[w] <= '1;
      end else if (wr && is_win && (win_idx == 2'(w))) begin
        unique case (win_fld)
          WF_BASE_LO: base_q[w][REG_DATA_W-1:0] <= merge(base_q[w][REG_DATA_W-1:0],
                                                         reg_wdata_i, bmask);
          WF_BASE_HI: begin
            if (reg_wstrb_i[0]) begin
              base_q[w][AXI_ADDR_W-1:REG_DATA_W] <= reg_wdata_i[ADDR_HI_W-1:0];
            end
          end
          WF_LIMIT_LO: limit_q[w][REG_DATA_W-1:0] <= merge(limit_q[w][REG_DATA_W-1:0],
                                                           reg_wdata_i, bmask);
          WF_LIMIT_HI: begin
            if (reg_wstrb_i[0]) begin
              limit_q[w][AXI_ADDR_W-1:REG_DATA_W] <= reg_wdata_i[ADDR_HI_W-1:0];
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  for (genvar i = 0; i < NB; i++) begin : g_bound
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rd_bound_q[i] <= BOUND_W'(BOUND_STEP * (i + 1));
        wr_bound_q[i] <= BOUND_W'(BOUND_STEP * (i + 1));
      end else if (wr && (bound_idx == 4'(i))) begin
        if (is_rbound) begin
          rd_bound_q[i] <= BOUND_W'(merge(REG_DATA_W'(rd_bound_q[i]), reg_wdata_i, bmask));
        end
        if (is_wbound) begin
          wr_bound_q[i] <= BOUND_W'(merge(REG_DATA_W'(wr_bound_q[i]), reg_wdata_i, bmask));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------
  logic [REG_DATA_W-1:0] rdata_d;
  logic [REG_DATA_W-1:0] win_rd;    // window register read
  logic [REG_DATA_W-1:0] bound_rd;  // bound register read

  always_comb begin
    win_rd = '0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (win_idx == 2'(w)) begin
        unique case (win_fld)
          WF_BASE_LO:  win_rd = base_q[w][REG_DATA_W-1:0];
          WF_BASE_HI:  win_rd = REG_DATA_W'(base_q[w][AXI_ADDR_W-1:REG_DATA_W]);
          WF_LIMIT_LO: win_rd = limit_q[w][REG_DATA_W-1:0];
          WF_LIMIT_HI: win_rd = REG_DATA_W'(limit_q[w][AXI_ADDR_W-1:REG_DATA_W]);
          default:     win_rd = '0;
        endcase
      end
    end
  end

  always_comb begin
    bound_rd = '0;
    for (int unsigned i = 0; i < NB; i++) begin
      if (bound_idx == 4'(i)) begin
        bound_rd = is_rbound ? REG_DATA_W'(rd_bound_q[i]) : REG_DATA_W'(wr_bound_q[i]);
      end
    end
  end

  always_comb begin
    rdata_d = '0;
    unique case (ofs)
      OFS_CTRL:      rdata_d = ctrl_rd;
      OFS_CMD:       rdata_d = '0;
      OFS_STATUS: begin
        rdata_d[ST_RUNNING] = running_q;
        rdata_d[ST_EN]      = en_q;
        rdata_d[ST_OVF]     = |ovf_i;
        rdata_d[ST_SNAP]    = snap_taken_i;
      end
      OFS_OVF:       rdata_d = REG_DATA_W'(ovf_i);
      OFS_RD_THRESH: rdata_d = REG_DATA_W'(rd_thresh_q);
      OFS_WR_THRESH: rdata_d = REG_DATA_W'(wr_thresh_q);
      default: begin
        if (is_win) begin
          rdata_d = win_rd;
        end else if (is_rbound || is_wbound) begin
          rdata_d = bound_rd;
        end else if (is_snap) begin
          rdata_d = snap_words_i[snap_idx];
        end
      end
    endcase
  end

  logic [REG_DATA_W-1:0] rdata_q;
  logic                  err_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      rdata_q <= '0;
      err_q   <= 1'b0;
    end else begin
      ack_q <= acc;
      if (acc) begin
        rdata_q <= reg_we_i ? '0 : rdata_d;
        err_q   <= !mapped || (reg_we_i && rdonly);
      end
    end
  end

  assign reg_ack_o   = ack_q;
  assign reg_rdata_o = rdata_q;
  assign reg_err_o   = err_q;
  assign running_o   = running_q;
  assign en_o        = en_q;
  assign sat_o       = sat_q;
  assign win_en_o    = win_en_q;
  assign lat_ev_en_o = lat_ev_en_q;
  assign win_base_o  = base_q;
  assign win_limit_o = limit_q;
  assign rd_bound_o  = rd_bound_q;
  assign wr_bound_o  = wr_bound_q;
  assign rd_thresh_o = rd_thresh_q;
  assign wr_thresh_o = wr_thresh_q;

endmodule
