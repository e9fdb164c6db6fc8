// idl_trig_regs: register slice of the trigger unit (frame 5, system clock).
// Function: TRIG_CTRL, TRIG_STATUS, TRIG_COUNT, SEQ_TRANS_s, CNT_CTRL_c, CNT_RELOAD_c,
//   CNT_VALUE_c and per comparator CMP_CTRL, CMP_A, CMP_B, CMP_STATUS, CMP_HITS, as in
//   doc/trig.rst; writes honour the byte strobes; an unmapped offset answers err and
//   changes nothing. Configuration lock: while comparator k is enabled or one of its slices
//   is active, a write to its A or B registers, or a CMP_CTRL write that would change MODE,
//   SRC or IDX, answers err and changes nothing.
// Latency: ack one cycle after req rises, with rdata and err; a write takes effect at that
//   edge (arm_o is high in the cycle before that edge, so the sequencer arms at the edge).
// Handshakes: reg_* is the idl_reg_if device side (req held until ack).
module idl_trig_regs
  import idl_pkg::*;
  import idl_trig_pkg::*;
(
  // clock and reset
  input  logic                              clk_i,          // system clock
  input  logic                              rst_ni,         // synchronous reset
  // register bus (device)
  input  logic                              reg_req_i,      // access request, held until ack
  input  logic                              reg_we_i,       // write
  /* verilator lint_off UNUSEDSIGNAL */ // addr[1:0]: registers are word aligned
  input  logic [FRAME_OFS_W-1:0]            reg_addr_i,     // byte offset in the frame
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [REG_DATA_W-1:0]             reg_wdata_i,    // write data
  input  logic [REG_STRB_W-1:0]             reg_wstrb_i,    // byte strobes
  output logic                              reg_ack_o,      // one-cycle completion
  output logic [REG_DATA_W-1:0]             reg_rdata_o,    // read data
  output logic                              reg_err_o,      // unmapped or locked
  // comparator configuration out
  output logic [NUM_CMP-1:0]                cmp_en_o,       // CMP_CTRL.EN
  output cmp_src_e [NUM_CMP-1:0]            cmp_src_o,      // CMP_CTRL.SRC
  output logic [NUM_CMP-1:0][CIDX_W-1:0]    cmp_idx_o,      // CMP_CTRL.IDX
  output cmp_cfg_t [NUM_CMP-1:0]            cmp_cfg_o,      // MODE, A, B (quasi-static)
  // comparator status in
  input  logic [NUM_CMP-1:0]                cmp_active_i,   // a slice of k is active
  input  logic [NUM_CMP-1:0][HSUM_W-1:0]    cmp_hits_i,     // hits of k this cycle
  // sequencer, counters and trigger configuration out
  output trig_cfg_t                         trig_cfg_o,     // TRIG_CTRL fields
  output logic                              arm_o,          // arm at the next edge
  output seq_trans_t [NUM_SEQ-1:0]          seq_trans_o,    // SEQ_TRANS_s
  output cnt_cfg_t [NUM_CNT-1:0]            cnt_cfg_o,      // CNT_CTRL_c, CNT_RELOAD_c
  // sequencer, counters and trigger status in
  input  logic                              armed_i,        // armed
  input  logic                              triggered_i,    // triggered since the last arm
  input  logic [SEQ_W-1:0]                  state_i,        // sequencer state
  input  logic                              cause_seq_i,    // last trigger: final state
  input  logic                              cause_evt_i,    // last trigger: event
  input  logic                              trig_i,         // pulse: the trigger fired
  input  logic [NUM_CNT-1:0][CNT_W-1:0]     cnt_value_i     // counter values
);

  localparam int unsigned CMPI_W = $clog2(NUM_CMP);  // comparator index
  localparam int unsigned CNTI_W = $clog2(NUM_CNT);  // counter index
  localparam int unsigned SEQI_W = $clog2(NUM_SEQ);  // sequencer state index
  // CMP_CTRL bits [9:1] that hold configuration: IDX [9:8], SRC [6:4], MODE [3:1]
  localparam logic [KC_CFG_HI:KC_CFG_LO] CFG_BITS = 9'b11_0111_111;

  // ---------------------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------------------
  logic                   acc;       // access accepted this cycle
  logic                   wr;        // mapped, unlocked write accepted
  logic                   mapped;    // offset is a register
  logic                   locked_wr; // write refused by the configuration lock
  logic [REG_DATA_W-1:0]  bmask;     // byte strobes as a bit mask
  logic [FRAME_OFS_W-1:0] ofs;       // word-aligned offset
  logic                   is_glob;   // TRIG_CTRL, TRIG_STATUS, TRIG_COUNT
  logic                   is_seq;    // SEQ_TRANS_s
  logic                   is_cnt;    // a counter block
  logic                   is_cmp;    // a comparator block
  logic [SEQI_W-1:0]      seq_i;     // state of the SEQ_TRANS register
  logic [CNTI_W-1:0]      cnt_i;     // counter of the block
  logic [1:0]             cnt_w;     // word in the counter block
  logic [CMPI_W-1:0]      cmp_i;     // comparator of the block
  logic [2:0]             cmp_w;     // word in the comparator block

  logic [NUM_CMP-1:0]                 cmp_en_q;
  logic [NUM_CMP-1:0][KC_CFG_HI:KC_CFG_LO] cmp_ctl_q;  // MODE, SRC, IDX as written
  logic [NUM_CMP-1:0][CMP_W-1:0]      cmp_a_q;
  logic [NUM_CMP-1:0][CMP_W-1:0]      cmp_b_q;
  logic [NUM_CMP-1:0][TSTAT_W-1:0] cmp_hits_q;
  logic [NUM_CMP-1:0]                 locked;
  trig_cfg_t                          trig_cfg_q;
  seq_trans_t [NUM_SEQ-1:0]           seq_trans_q;
  cnt_cfg_t [NUM_CNT-1:0]             cnt_cfg_q;
  logic [TSTAT_W-1:0]              trig_count_q;
  logic                               ack_q;
  logic [REG_DATA_W-1:0]              rdata_q;
  logic                               err_q;
  logic [REG_DATA_W-1:0]              cmp_ctrl_rd;  // CMP_CTRL of cmp_i as stored
  logic [REG_DATA_W-1:0]              cmp_ctrl_wr;  // CMP_CTRL of cmp_i after the write

  assign acc     = reg_req_i && !ack_q;
  assign ofs     = {reg_addr_i[FRAME_OFS_W-1:2], 2'b00};
  assign is_glob = (ofs == TOFS_CTRL) || (ofs == TOFS_STATUS) || (ofs == TOFS_COUNT);
  assign is_seq  = ofs[FRAME_OFS_W-1:4] == TOFS_SEQ0[FRAME_OFS_W-1:4];
  assign is_cnt  = (ofs[FRAME_OFS_W-1:6] == TOFS_CNT0[FRAME_OFS_W-1:6]) && (cnt_w <= CNTW_VALUE);
  assign is_cmp  = (ofs[FRAME_OFS_W-1:8] == TOFS_CMP0[FRAME_OFS_W-1:8]) && (cmp_w <= CMPW_HITS);
  assign seq_i   = ofs[2+:SEQI_W];
  assign cnt_i   = ofs[4+:CNTI_W];
  assign cnt_w   = ofs[3:2];
  assign cmp_i   = ofs[5+:CMPI_W];
  assign cmp_w   = ofs[4:2];
  assign mapped  = is_glob || is_seq || is_cnt || is_cmp;

  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      bmask[b*8+:8] = {8{reg_wstrb_i[b]}};
    end
  end

  // merge written bytes into a 32-bit register
  function automatic logic [REG_DATA_W-1:0] wr32(input logic [REG_DATA_W-1:0] old,
                                                 input logic [REG_DATA_W-1:0] data,
                                                 input logic [REG_DATA_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < NUM_CMP; k++) begin
      locked[k] = cmp_en_q[k] || cmp_active_i[k];
    end
  end

  always_comb begin
    cmp_ctrl_rd = '0;
    cmp_ctrl_rd[KC_EN] = cmp_en_q[cmp_i];
    cmp_ctrl_rd[KC_CFG_HI:KC_CFG_LO] = cmp_ctl_q[cmp_i];
    cmp_ctrl_wr = wr32(cmp_ctrl_rd, reg_wdata_i, bmask);
    cmp_ctrl_wr[KC_CFG_HI:KC_CFG_LO] = cmp_ctrl_wr[KC_CFG_HI:KC_CFG_LO] & CFG_BITS;
  end

  // A locked comparator refuses A/B writes and CMP_CTRL writes that change MODE, SRC, IDX.
  always_comb begin
    locked_wr = 1'b0;
    if (is_cmp && locked[cmp_i]) begin
      unique case (cmp_w)
        CMPW_A_LO, CMPW_A_HI, CMPW_B_LO, CMPW_B_HI: locked_wr = 1'b1;
        CMPW_CTRL: locked_wr = cmp_ctrl_wr[KC_CFG_HI:KC_CFG_LO] != cmp_ctl_q[cmp_i];
        default: locked_wr = 1'b0;
      endcase
    end
  end

  assign wr = acc && reg_we_i && mapped && !locked_wr;

  // ---------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------
  logic [REG_DATA_W-1:0] rd_glob;
  logic [REG_DATA_W-1:0] rd_cnt;
  logic [REG_DATA_W-1:0] rd_cmp;
  logic [REG_DATA_W-1:0] rdata_d;

  always_comb begin
    rd_glob = '0;
    unique case (ofs)
      TOFS_CTRL: begin
        rd_glob[TC_EN]                  = trig_cfg_q.en;
        rd_glob[TC_EVT_EN]              = trig_cfg_q.evt_en;
        rd_glob[TC_SEQ_EN]              = trig_cfg_q.seq_en;
        rd_glob[TC_FINAL+:SEQ_W]        = trig_cfg_q.final_state;
        rd_glob[TC_EVT+:EVT_W]          = trig_cfg_q.evt;
      end
      TOFS_STATUS: rd_glob[5:0] = {cause_evt_i, cause_seq_i, state_i, triggered_i, armed_i};
      TOFS_COUNT:  rd_glob = trig_count_q;
      default:     rd_glob = '0;
    endcase
  end

  always_comb begin
    rd_cnt = '0;
    unique case (cnt_w)
      CNTW_CTRL: begin
        rd_cnt[CC_EVT+:EVT_W] = cnt_cfg_q[cnt_i].evt;
        rd_cnt[CC_EN]         = cnt_cfg_q[cnt_i].en;
        rd_cnt[CC_RELOAD]     = cnt_cfg_q[cnt_i].reload_mode;
      end
      CNTW_RELOAD: rd_cnt = cnt_cfg_q[cnt_i].reload;
      CNTW_VALUE:  rd_cnt = cnt_value_i[cnt_i];
      default:     rd_cnt = '0;
    endcase
  end

  always_comb begin
    rd_cmp = '0;
    unique case (cmp_w)
      CMPW_CTRL:   rd_cmp = cmp_ctrl_rd;
      CMPW_A_LO:   rd_cmp = cmp_a_q[cmp_i][31:0];
      CMPW_A_HI:   rd_cmp = cmp_a_q[cmp_i][63:32];
      CMPW_B_LO:   rd_cmp = cmp_b_q[cmp_i][31:0];
      CMPW_B_HI:   rd_cmp = cmp_b_q[cmp_i][63:32];
      CMPW_STATUS: rd_cmp[1:0] = {locked[cmp_i], cmp_active_i[cmp_i]};
      CMPW_HITS:   rd_cmp = cmp_hits_q[cmp_i];
      default:     rd_cmp = '0;
    endcase
  end

  always_comb begin
    rdata_d = '0;
    if (is_glob) begin
      rdata_d = rd_glob;
    end else if (is_seq) begin
      rdata_d = REG_DATA_W'(seq_trans_q[seq_i]);
    end else if (is_cnt) begin
      rdata_d = rd_cnt;
    end else if (is_cmp) begin
      rdata_d = rd_cmp;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write strobes per register group
  // ---------------------------------------------------------------------------------------
  logic                  wr_ctrl;   // TRIG_CTRL
  logic [REG_DATA_W-1:0] ctrl_new;  // TRIG_CTRL after the write
  logic [REG_DATA_W-1:0] ctrl_old;

  assign wr_ctrl = wr && (ofs == TOFS_CTRL);

  always_comb begin
    ctrl_old                   = '0;
    ctrl_old[TC_EN]            = trig_cfg_q.en;
    ctrl_old[TC_EVT_EN]        = trig_cfg_q.evt_en;
    ctrl_old[TC_SEQ_EN]        = trig_cfg_q.seq_en;
    ctrl_old[TC_FINAL+:SEQ_W]  = trig_cfg_q.final_state;
    ctrl_old[TC_EVT+:EVT_W]    = trig_cfg_q.evt;
    ctrl_new                   = wr32(ctrl_old, reg_wdata_i, bmask);
  end

  // ARM (write-only) arms only if EN is set after the write.
  assign arm_o = wr_ctrl && reg_wstrb_i[0] && reg_wdata_i[TC_ARM] && ctrl_new[TC_EN];

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      trig_cfg_q             <= '0;
      trig_cfg_q.final_state <= RST_FINAL;
    end else if (wr_ctrl) begin
      trig_cfg_q.en          <= ctrl_new[TC_EN];
      trig_cfg_q.evt_en      <= ctrl_new[TC_EVT_EN];
      trig_cfg_q.seq_en      <= ctrl_new[TC_SEQ_EN];
      trig_cfg_q.final_state <= ctrl_new[TC_FINAL+:SEQ_W];
      trig_cfg_q.evt         <= ctrl_new[TC_EVT+:EVT_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_trans_q <= '0;
    end else if (wr && is_seq) begin
      seq_trans_q[seq_i] <= seq_trans_t'(wr32(REG_DATA_W'(seq_trans_q[seq_i]), reg_wdata_i, bmask));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cnt_cfg_q <= '0;
    end else if (wr && is_cnt) begin
      unique case (cnt_w)
        CNTW_CTRL: begin
          if (reg_wstrb_i[0]) begin
            cnt_cfg_q[cnt_i].evt <= reg_wdata_i[CC_EVT+:EVT_W];
          end
          if (reg_wstrb_i[1]) begin
            cnt_cfg_q[cnt_i].en          <= reg_wdata_i[CC_EN];
            cnt_cfg_q[cnt_i].reload_mode <= reg_wdata_i[CC_RELOAD];
          end
        end
        CNTW_RELOAD: cnt_cfg_q[cnt_i].reload <= wr32(cnt_cfg_q[cnt_i].reload, reg_wdata_i, bmask);
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmp_en_q  <= '0;
      cmp_ctl_q <= '0;
      cmp_a_q   <= '0;
      cmp_b_q   <= '0;
    end else if (wr && is_cmp) begin
      unique case (cmp_w)
        CMPW_CTRL: begin
          cmp_en_q[cmp_i]  <= cmp_ctrl_wr[KC_EN];
          cmp_ctl_q[cmp_i] <= cmp_ctrl_wr[KC_CFG_HI:KC_CFG_LO];
        end
        CMPW_A_LO: cmp_a_q[cmp_i][31:0]  <= wr32(cmp_a_q[cmp_i][31:0], reg_wdata_i, bmask);
        CMPW_A_HI: cmp_a_q[cmp_i][63:32] <= wr32(cmp_a_q[cmp_i][63:32], reg_wdata_i, bmask);
        CMPW_B_LO: cmp_b_q[cmp_i][31:0]  <= wr32(cmp_b_q[cmp_i][31:0], reg_wdata_i, bmask);
        CMPW_B_HI: cmp_b_q[cmp_i][63:32] <= wr32(cmp_b_q[cmp_i][63:32], reg_wdata_i, bmask);
        default: begin
        end
      endcase
    end
  end

  // CMP_HITS: saturating; cleared by the write that sets EN from 0.
  logic [NUM_CMP-1:0] hits_clr;

  always_comb begin
    for (int unsigned k = 0; k < NUM_CMP; k++) begin
      hits_clr[k] = wr && is_cmp && (cmp_w == CMPW_CTRL) && (cmp_i == CMPI_W'(k))
                    && cmp_ctrl_wr[KC_EN] && !cmp_en_q[k];
    end
  end

  for (genvar k = 0; k < NUM_CMP; k++) begin : g_hits
    logic [TSTAT_W:0] sum;  // one carry bit for saturation

    assign sum = {1'b0, cmp_hits_q[k]} + (TSTAT_W + 1)'(cmp_hits_i[k]);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        cmp_hits_q[k] <= '0;
      end else if (hits_clr[k]) begin
        cmp_hits_q[k] <= '0;
      end else if (cmp_hits_i[k] != '0) begin
        cmp_hits_q[k] <= sum[TSTAT_W] ? '1 : sum[TSTAT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      trig_count_q <= '0;
      ack_q        <= 1'b0;
      rdata_q      <= '0;
      err_q        <= 1'b0;
    end else begin
      if (trig_i && (trig_count_q != '1)) begin
        trig_count_q <= trig_count_q + 1'b1;
      end
      ack_q <= acc;
      if (acc) begin
        rdata_q <= reg_we_i ? '0 : rdata_d;
        err_q   <= !mapped || (reg_we_i && locked_wr);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned k = 0; k < NUM_CMP; k++) begin
      cmp_src_o[k]      = cmp_src_e'(cmp_ctl_q[k][KC_SRC+:3]);
      cmp_idx_o[k]      = cmp_ctl_q[k][KC_IDX+:CIDX_W];
      cmp_cfg_o[k].mode = cmp_mode_e'(cmp_ctl_q[k][KC_MODE+:3]);
      cmp_cfg_o[k].a    = cmp_a_q[k];
      cmp_cfg_o[k].b    = cmp_b_q[k];
    end
  end

  assign cmp_en_o    = cmp_en_q;
  assign trig_cfg_o  = trig_cfg_q;
  assign seq_trans_o = seq_trans_q;
  assign cnt_cfg_o   = cnt_cfg_q;
  assign reg_ack_o   = ack_q;
  assign reg_rdata_o = rdata_q;
  assign reg_err_o   = err_q;

endmodule
