// idl_bte_regs: register slice of the bus trace encoder (frame 20 + j, system clock).
// Function: BTE_CTRL, BTE_MODE_BOUND, BTE_CHAN_EN, BTE_ID_FILTER, BTE_CLKGATE,
//   BTE_IDLE_CLOSE, BTE_FLUSH, BTE_STATUS, BTE_SETTLE (read by the tap's tracker), the
//   address and AxPROT filter (BTE_FILT_CTRL, BTE_PROT_FILT, BTE_RANGE_*, doc/registers.rst)
//   and the nine counters as in doc/bte.rst (Registers); writes honour the byte strobes; an
//   offset that is not a register, a write of a reserved mode, or a write of a filter
//   register while enabled or requested (quasi-static) answers err and changes nothing.
//   BTE_FLUSH[0] reads 1 from a flush write until every register flush taken so far has
//   completed.
// Latency: ack one cycle after req rises, with rdata and err; a write takes effect at that
//   edge (mode_wr_o is high in the cycle before it).
// Handshakes: reg_* is the idl_reg_if device side (req held until ack, one access at a
//   time). On the ungated system clock, so software reaches it while the pipeline is gated.
module idl_bte_regs
  import idl_pkg::*;
  import idl_bte_pkg::*;
(
  // clock and reset
  input  logic                    clk_i,          // ungated system clock
  input  logic                    rst_ni,         // synchronous reset
  // register bus (device)
  input  logic                    reg_req_i,      // access request, held until ack
  input  logic                    reg_we_i,       // write
  /* verilator lint_off UNUSEDSIGNAL */ // addr[1:0]: registers are word aligned
  input  logic [FRAME_OFS_W-1:0]  reg_addr_i,     // byte offset in the frame
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [REG_DATA_W-1:0]   reg_wdata_i,    // write data
  input  logic [REG_STRB_W-1:0]   reg_wstrb_i,    // byte strobes
  output logic                    reg_ack_o,      // one-cycle completion
  output logic [REG_DATA_W-1:0]   reg_rdata_o,    // read data
  output logic                    reg_err_o,      // unmapped offset or reserved mode
  // configuration out
  output logic [2:0]              mode_o,         // BTE_CTRL.MODE, requested mode
  output logic                    mode_wr_o,      // BTE_CTRL.MODE is written at this edge
  output logic                    dcap_o,         // BTE_CTRL.DCAP
  output logic [CFG16_W-1:0]      bound_o,        // BTE_MODE_BOUND
  output logic [NUM_CH-1:0]       chan_en_o,      // BTE_CHAN_EN
  output logic                    idf_en_o,       // BTE_ID_FILTER[31]
  output logic [AXI_ID_W-1:0]     idf_val_o,      // BTE_ID_FILTER[7:0]
  output logic [AXI_ID_W-1:0]     idf_mask_o,     // BTE_ID_FILTER[15:8]
  output logic [CFG16_W-1:0]      cg_cycles_o,    // BTE_CLKGATE[15:0]
  output logic                    cg_en_o,        // BTE_CLKGATE[31]
  output logic [CFG16_W-1:0]      idle_close_o,   // BTE_IDLE_CLOSE
  output logic [SETTLE_W-1:0]     settle_o,       // BTE_SETTLE[15:0], to the tracker
  output logic                    preen_en_o,     // BTE_SETTLE[31], to the tracker
  output logic                    flush_req_o,    // pulse: BTE_FLUSH written with [0]
  output logic                    flush_sync_o,   // BTE_FLUSH[1] of that write
  output logic                    flt_eff_o,      // the address filter is in effect
  output logic [FILT_RANGES-1:0]  flt_aw_en_o,    // BTE_FILT_CTRL.AW of each range
  output logic [FILT_RANGES-1:0]  flt_ar_en_o,    // BTE_FILT_CTRL.AR
  output logic [FILT_RANGES-1:0]  flt_excl_o,     // BTE_FILT_CTRL.EXCL
  output logic [FILT_RANGES-1:0][AXI_ADDR_W-1:0] flt_lo_o,  // BTE_RANGE_LO
  output logic [FILT_RANGES-1:0][AXI_ADDR_W-1:0] flt_hi_o,  // BTE_RANGE_HI
  output logic [2:0]              flt_pval_o,     // BTE_PROT_FILT.VALUE
  output logic [2:0]              flt_pcare_o,    // BTE_PROT_FILT.CARE
  // status in
  input  logic [2:0]              cur_mode_i,     // current mode
  input  logic                    pending_i,      // mode change pending
  input  logic                    gated_i,        // pipeline clock is gated
  input  logic                    fl_pend_i,      // a register flush waits for E0
  input  logic                    fl_take_i,      // pulse: E0 took a register flush
  input  logic                    fl_merge_i,     // pulse: two register flushes became one
  input  logic                    fl_done_i,      // pulse: a register flush completed
  input  logic                    ovf_start_i,    // pulse: an overflow opened
  input  logic                    ovf_msg_i,      // pulse: an OVERFLOW entry was written
  input  logic [NREC_W-1:0]       rec_num_i,      // records written this cycle
  input  logic [NREC_W-1:0]       drop_num_i,     // records dropped this cycle
  input  logic [1:0]              untracked_i,    // untracked starts this cycle
  input  logic [1:0]              orphans_i,      // orphan responses this cycle
  input  logic [1:0]              preens_i,       // pre-enable responses this cycle
  input  logic                    early_b_i,      // early write response this cycle
  input  logic [1:0]              flt_removed_i,  // AW, AR handshakes removed by the filter
  input  logic                    flt_lost_i,     // pulse: the filter's write-data order lost
  input  logic                    forced_i        // pulse: forced mode change
);

  // register offsets
  localparam logic [FRAME_OFS_W-1:0] OFS_CTRL = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] OFS_BOUND = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] OFS_CHAN_EN = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] OFS_ID_FILTER = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] OFS_CLKGATE = 12'h010;
  localparam logic [FRAME_OFS_W-1:0] OFS_IDLE_CLOSE = 12'h014;
  localparam logic [FRAME_OFS_W-1:0] OFS_FLUSH = 12'h018;
  localparam logic [FRAME_OFS_W-1:0] OFS_STATUS = 12'h01C;
  localparam logic [FRAME_OFS_W-1:0] OFS_REC_CNT = 12'h020;
  localparam logic [FRAME_OFS_W-1:0] OFS_DROP_CNT = 12'h024;
  localparam logic [FRAME_OFS_W-1:0] OFS_OVF_CNT = 12'h028;
  localparam logic [FRAME_OFS_W-1:0] OFS_UNTR_CNT = 12'h02C;
  localparam logic [FRAME_OFS_W-1:0] OFS_ORPH_CNT = 12'h030;
  localparam logic [FRAME_OFS_W-1:0] OFS_FORCED_CNT = 12'h034;
  localparam logic [FRAME_OFS_W-1:0] OFS_SETTLE = 12'h038;
  localparam logic [FRAME_OFS_W-1:0] OFS_PREEN_CNT = 12'h03C;
  localparam logic [FRAME_OFS_W-1:0] OFS_EARLY_B_CNT = 12'h040;
  localparam logic [FRAME_OFS_W-1:0] OFS_FILT_CTRL = 12'h044;
  localparam logic [FRAME_OFS_W-1:0] OFS_PROT_FILT = 12'h048;
  localparam logic [FRAME_OFS_W-1:0] OFS_FILT_CNT = 12'h04C;
  localparam logic [FRAME_OFS_W-1:0] OFS_RANGE0 = 12'h050;  // LO_L, LO_H, HI_L, HI_H
  localparam logic [FRAME_OFS_W-1:0] OFS_RANGE1 = 12'h060;
  localparam int unsigned RANGE_STRIDE = 16;
  localparam int unsigned FC_AW = 0;  // BTE_FILT_CTRL bits in byte r
  localparam int unsigned FC_AR = 1;
  localparam int unsigned FC_EXCL = 2;
  localparam int unsigned PF_CARE = 8;  // BTE_PROT_FILT.CARE

  // reset values and field positions
  localparam logic [CFG16_W-1:0] RST_BOUND = 16'd1024;
  localparam logic [CFG16_W-1:0] RST_IDLE_CLOSE = 16'd64;
  localparam logic [CFG16_W-1:0] RST_CG_CYCLES = 16'd16;
  localparam int unsigned DCAP_BIT = 8;
  localparam int unsigned CLR_BIT = 31;
  localparam int unsigned EN_BIT = 31;  // BTE_ID_FILTER, BTE_CLKGATE
  localparam int unsigned ST_ENABLED = 0;
  localparam int unsigned ST_GATED = 1;
  localparam int unsigned ST_PENDING = 2;
  localparam int unsigned ST_OVF = 3;
  localparam int unsigned ST_PROT = 4;
  localparam int unsigned ST_WLOST = 5;
  localparam int unsigned ST_MODE = 8;
  localparam int unsigned NUM_STAT_CNT = 9;
  localparam int unsigned FLQ_W = 4;  // register flushes in flight
  localparam int unsigned CNT_IN_W = NREC_W;

  localparam int unsigned C_REC = 0;
  localparam int unsigned C_DROP = 1;
  localparam int unsigned C_OVF = 2;
  localparam int unsigned C_UNTR = 3;
  localparam int unsigned C_ORPH = 4;
  localparam int unsigned C_FORCED = 5;
  localparam int unsigned C_PREEN = 6;
  localparam int unsigned C_EARLY_B = 7;
  localparam int unsigned C_FILT = 8;
  localparam logic [SETTLE_W-1:0] RST_SETTLE = 16'd256;
  localparam int unsigned PREEN_BIT = 31;  // BTE_SETTLE

  logic [2:0]                             mode_q;
  logic                                   dcap_q;
  logic [CFG16_W-1:0]                     bound_q;
  logic [NUM_CH-1:0]                      chan_en_q;
  logic                                   idf_en_q;
  logic [AXI_ID_W-1:0]                    idf_val_q;
  logic [AXI_ID_W-1:0]                    idf_mask_q;
  logic [CFG16_W-1:0]                     cg_cycles_q;
  logic                                   cg_en_q;
  logic [CFG16_W-1:0]                     idle_close_q;
  logic [SETTLE_W-1:0]                    settle_q;
  logic                                   preen_en_q;
  logic                                   ovf_flag_q;
  logic                                   prot_flag_q;
  logic                                   wlost_flag_q;
  logic [FILT_RANGES-1:0]                 flt_aw_en_q;
  logic [FILT_RANGES-1:0]                 flt_ar_en_q;
  logic [FILT_RANGES-1:0]                 flt_excl_q;
  logic [FILT_RANGES-1:0][AXI_ADDR_W-1:0] flt_lo_q;
  logic [FILT_RANGES-1:0][AXI_ADDR_W-1:0] flt_hi_q;
  logic [2:0]                             flt_pval_q;
  logic [2:0]                             flt_pcare_q;
  logic [FLQ_W-1:0]                       fl_cnt_q;
  logic [NUM_STAT_CNT-1:0][STAT_CNT_W-1:0]     cnt_q;
  logic                                   ack_q;
  logic [REG_DATA_W-1:0]                  rdata_q;
  logic                                   err_q;

  // ---------------------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------------------
  logic                   acc;
  logic                   mapped;
  logic                   bad_mode;   // a write of a reserved mode
  logic                   flt_reg;    // a filter register (quasi-static)
  logic                   bad_qs;     // a filter register written while enabled or requested
  logic                   rng_sel;    // a BTE_RANGE_* register
  logic                   rng_idx;    // its range
  logic [1:0]             rng_word;   // LO_L, LO_H, HI_L, HI_H
  logic                   wr;
  logic [CFG16_W-1:0]     bmask;   // strobes of the low half-word as a bit mask
  logic [FRAME_OFS_W-1:0] ofs;

  assign acc = reg_req_i && !ack_q;
  assign ofs = {reg_addr_i[FRAME_OFS_W-1:2], 2'b00};

  always_comb begin
    for (int unsigned b = 0; b < CFG16_W / 8; b++) begin
      bmask[b*8+:8] = {8{reg_wstrb_i[b]}};
    end
  end

  always_comb begin
    unique case (ofs)
      OFS_CTRL, OFS_BOUND, OFS_CHAN_EN, OFS_ID_FILTER, OFS_CLKGATE, OFS_IDLE_CLOSE, OFS_FLUSH,
      OFS_STATUS, OFS_REC_CNT, OFS_DROP_CNT, OFS_OVF_CNT, OFS_UNTR_CNT, OFS_ORPH_CNT,
      OFS_FORCED_CNT, OFS_SETTLE, OFS_PREEN_CNT, OFS_EARLY_B_CNT, OFS_FILT_CTRL, OFS_PROT_FILT,
      OFS_FILT_CNT: mapped = 1'b1;
      default: mapped = rng_sel;
    endcase
  end

  // BTE_RANGE_LO_L(r), _LO_H(r), _HI_L(r), _HI_H(r) at 0x050 + 0x10 r + 4 k
  assign rng_sel  = (ofs >= OFS_RANGE0) &&
                    (ofs < OFS_RANGE0 + FRAME_OFS_W'(FILT_RANGES * RANGE_STRIDE));
  assign rng_idx  = (ofs >= OFS_RANGE1);
  assign rng_word = ofs[3:2];
  assign flt_reg  = rng_sel || (ofs == OFS_FILT_CTRL) || (ofs == OFS_PROT_FILT);
  assign bad_qs   = reg_we_i && flt_reg && ((cur_mode_i != BMODE_OFF) || (mode_q != BMODE_OFF));

  assign bad_mode = reg_we_i && (ofs == OFS_CTRL) && reg_wstrb_i[0] &&
                    (reg_wdata_i[2:0] > BMODE_MT);
  assign wr = acc && reg_we_i && mapped && !bad_mode && !bad_qs;

  function automatic logic [CFG16_W-1:0] wr16(
    input logic [CFG16_W-1:0] old, input logic [CFG16_W-1:0] data, input logic [CFG16_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------
  logic [REG_DATA_W-1:0] rdata_d;
  logic                  fl_busy;

  always_comb begin
    rdata_d = '0;
    unique case (ofs)
      OFS_CTRL: begin
        rdata_d[2:0]      = mode_q;
        rdata_d[DCAP_BIT] = dcap_q;
      end
      OFS_BOUND:      rdata_d[CFG16_W-1:0] = bound_q;
      OFS_CHAN_EN:    rdata_d[NUM_CH-1:0] = chan_en_q;
      OFS_ID_FILTER: begin
        rdata_d[7:0]    = idf_val_q;
        rdata_d[15:8]   = idf_mask_q;
        rdata_d[EN_BIT] = idf_en_q;
      end
      OFS_CLKGATE: begin
        rdata_d[CFG16_W-1:0] = cg_cycles_q;
        rdata_d[EN_BIT]      = cg_en_q;
      end
      OFS_IDLE_CLOSE: rdata_d[CFG16_W-1:0] = idle_close_q;
      OFS_FLUSH:      rdata_d[0] = fl_busy;
      OFS_STATUS: begin
        rdata_d[ST_ENABLED]    = (cur_mode_i != BMODE_OFF);
        rdata_d[ST_GATED]      = gated_i;
        rdata_d[ST_PENDING]    = pending_i;
        rdata_d[ST_OVF]        = ovf_flag_q;
        rdata_d[ST_PROT]       = prot_flag_q;
        rdata_d[ST_WLOST]      = wlost_flag_q;
        rdata_d[ST_MODE+:3]    = cur_mode_i;
      end
      OFS_REC_CNT:    rdata_d = cnt_q[C_REC];
      OFS_DROP_CNT:   rdata_d = cnt_q[C_DROP];
      OFS_OVF_CNT:    rdata_d = cnt_q[C_OVF];
      OFS_UNTR_CNT:   rdata_d = cnt_q[C_UNTR];
      OFS_ORPH_CNT:   rdata_d = cnt_q[C_ORPH];
      OFS_FORCED_CNT: rdata_d = cnt_q[C_FORCED];
      OFS_SETTLE: begin
        rdata_d[SETTLE_W-1:0] = settle_q;
        rdata_d[PREEN_BIT]    = preen_en_q;
      end
      OFS_PREEN_CNT:   rdata_d = cnt_q[C_PREEN];
      OFS_EARLY_B_CNT: rdata_d = cnt_q[C_EARLY_B];
      OFS_FILT_CTRL: begin
        for (int unsigned r = 0; r < FILT_RANGES; r++) begin
          rdata_d[8*r+FC_AW]   = flt_aw_en_q[r];
          rdata_d[8*r+FC_AR]   = flt_ar_en_q[r];
          rdata_d[8*r+FC_EXCL] = flt_excl_q[r];
        end
      end
      OFS_PROT_FILT: begin
        rdata_d[2:0]           = flt_pval_q;
        rdata_d[PF_CARE+:3]    = flt_pcare_q;
      end
      OFS_FILT_CNT:    rdata_d = cnt_q[C_FILT];
      default: begin
        if (rng_sel) begin
          unique case (rng_word)
            2'd0:    rdata_d = flt_lo_q[rng_idx][31:0];
            2'd1:    rdata_d[AXI_ADDR_W-33:0] = flt_lo_q[rng_idx][AXI_ADDR_W-1:32];
            2'd2:    rdata_d = flt_hi_q[rng_idx][31:0];
            default: rdata_d[AXI_ADDR_W-33:0] = flt_hi_q[rng_idx][AXI_ADDR_W-1:32];
          endcase
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q       <= BMODE_OFF;
      dcap_q       <= 1'b0;
      bound_q      <= RST_BOUND;
      chan_en_q    <= '1;
      idf_en_q     <= 1'b0;
      idf_val_q    <= '0;
      idf_mask_q   <= '0;
      cg_cycles_q  <= RST_CG_CYCLES;
      cg_en_q      <= 1'b1;
      idle_close_q <= RST_IDLE_CLOSE;
      settle_q     <= RST_SETTLE;
      preen_en_q   <= 1'b0;
    end else if (wr) begin
      unique case (ofs)
        OFS_CTRL: begin
          if (reg_wstrb_i[0]) begin
            mode_q <= reg_wdata_i[2:0];
          end
          if (reg_wstrb_i[1]) begin
            dcap_q <= reg_wdata_i[DCAP_BIT];
          end
        end
        OFS_BOUND: bound_q <= wr16(bound_q, reg_wdata_i[CFG16_W-1:0], bmask[CFG16_W-1:0]);
        OFS_CHAN_EN: begin
          if (reg_wstrb_i[0]) begin
            chan_en_q <= reg_wdata_i[NUM_CH-1:0];
          end
        end
        OFS_ID_FILTER: begin
          if (reg_wstrb_i[0]) begin
            idf_val_q <= reg_wdata_i[7:0];
          end
          if (reg_wstrb_i[1]) begin
            idf_mask_q <= reg_wdata_i[15:8];
          end
          if (reg_wstrb_i[3]) begin
            idf_en_q <= reg_wdata_i[EN_BIT];
          end
        end
        OFS_CLKGATE: begin
          cg_cycles_q <= wr16(cg_cycles_q, reg_wdata_i[CFG16_W-1:0], bmask[CFG16_W-1:0]);
          if (reg_wstrb_i[3]) begin
            cg_en_q <= reg_wdata_i[EN_BIT];
          end
        end
        OFS_IDLE_CLOSE: idle_close_q <= wr16(idle_close_q, reg_wdata_i[CFG16_W-1:0],
                                             bmask[CFG16_W-1:0]);
        OFS_SETTLE: begin
          settle_q <= wr16(settle_q, reg_wdata_i[SETTLE_W-1:0], bmask[SETTLE_W-1:0]);
          if (reg_wstrb_i[3]) begin
            preen_en_q <= reg_wdata_i[PREEN_BIT];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Filter registers (quasi-static: wr excludes a write while enabled or requested)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flt_aw_en_q <= '0;
      flt_ar_en_q <= '0;
      flt_excl_q  <= '0;
      flt_pval_q  <= '0;
      flt_pcare_q <= '0;
    end else if (wr && (ofs == OFS_FILT_CTRL)) begin
      for (int unsigned r = 0; r < FILT_RANGES; r++) begin
        if (reg_wstrb_i[r]) begin
          flt_aw_en_q[r] <= reg_wdata_i[8*r+FC_AW];
          flt_ar_en_q[r] <= reg_wdata_i[8*r+FC_AR];
          flt_excl_q[r]  <= reg_wdata_i[8*r+FC_EXCL];
        end
      end
    end else if (wr && (ofs == OFS_PROT_FILT)) begin
      if (reg_wstrb_i[0]) begin
        flt_pval_q <= reg_wdata_i[2:0];
      end
      if (reg_wstrb_i[1]) begin
        flt_pcare_q <= reg_wdata_i[PF_CARE+:3];
      end
    end
  end

  // range bounds, byte by byte (the high words hold bits 39:32 in their byte 0)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flt_lo_q <= '0;
      flt_hi_q <= '0;
    end else if (wr && rng_sel) begin
      for (int unsigned b = 0; b < REG_STRB_W; b++) begin
        if (reg_wstrb_i[b]) begin
          unique case (rng_word)
            2'd0: flt_lo_q[rng_idx][8*b+:8] <= reg_wdata_i[8*b+:8];
            2'd1: begin
              if (b == 0) begin
                flt_lo_q[rng_idx][AXI_ADDR_W-1:32] <= reg_wdata_i[AXI_ADDR_W-33:0];
              end
            end
            2'd2: flt_hi_q[rng_idx][8*b+:8] <= reg_wdata_i[8*b+:8];
            default: begin
              if (b == 0) begin
                flt_hi_q[rng_idx][AXI_ADDR_W-1:32] <= reg_wdata_i[AXI_ADDR_W-33:0];
              end
            end
          endcase
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Status flags, flush progress and counters
  // ---------------------------------------------------------------------------------------
  logic                               st_wr;
  logic                               cnt_clr;
  logic [NUM_STAT_CNT-1:0][CNT_IN_W-1:0]   cnt_in;

  assign st_wr   = wr && (ofs == OFS_STATUS) && reg_wstrb_i[0];
  assign cnt_clr = wr && (ofs == OFS_CTRL) && reg_wstrb_i[3] && reg_wdata_i[CLR_BIT];

  always_comb begin
    cnt_in           = '0;
    cnt_in[C_REC]    = rec_num_i;
    cnt_in[C_DROP]   = drop_num_i;
    cnt_in[C_OVF]    = CNT_IN_W'(ovf_msg_i);
    cnt_in[C_UNTR]   = CNT_IN_W'(untracked_i[0]) + CNT_IN_W'(untracked_i[1]);
    cnt_in[C_ORPH]   = CNT_IN_W'(orphans_i[0]) + CNT_IN_W'(orphans_i[1]);
    cnt_in[C_FORCED] = CNT_IN_W'(forced_i);
    cnt_in[C_PREEN]  = CNT_IN_W'(preens_i[0]) + CNT_IN_W'(preens_i[1]);
    cnt_in[C_EARLY_B] = CNT_IN_W'(early_b_i);
    cnt_in[C_FILT]   = CNT_IN_W'(flt_removed_i[0]) + CNT_IN_W'(flt_removed_i[1]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ovf_flag_q  <= 1'b0;
      prot_flag_q <= 1'b0;
      wlost_flag_q <= 1'b0;
      fl_cnt_q    <= '0;
      cnt_q       <= '0;
      ack_q       <= 1'b0;
      rdata_q     <= '0;
      err_q       <= 1'b0;
    end else begin
      ovf_flag_q  <= ovf_start_i || (ovf_flag_q && !(st_wr && reg_wdata_i[ST_OVF]));
      prot_flag_q <= (|orphans_i) || early_b_i ||
                     (prot_flag_q && !(st_wr && reg_wdata_i[ST_PROT]));
      wlost_flag_q <= flt_lost_i || (wlost_flag_q && !(st_wr && reg_wdata_i[ST_WLOST]));
      fl_cnt_q    <= fl_cnt_q + FLQ_W'(fl_take_i) - FLQ_W'(fl_done_i) - FLQ_W'(fl_merge_i);
      for (int unsigned k = 0; k < NUM_STAT_CNT; k++) begin
        if (cnt_clr) begin
          cnt_q[k] <= '0;
        end else if (STAT_CNT_W'(cnt_in[k]) > ~cnt_q[k]) begin
          cnt_q[k] <= '1;
        end else begin
          cnt_q[k] <= cnt_q[k] + STAT_CNT_W'(cnt_in[k]);
        end
      end
      ack_q <= acc;
      if (acc) begin
        rdata_q <= reg_we_i ? '0 : rdata_d;
        err_q   <= !mapped || bad_mode || bad_qs;
      end
    end
  end

  assign fl_busy      = fl_pend_i || (fl_cnt_q != '0);
  assign flush_req_o  = wr && (ofs == OFS_FLUSH) && reg_wstrb_i[0] && reg_wdata_i[0];
  assign flush_sync_o = reg_wdata_i[1];
  assign mode_wr_o    = wr && (ofs == OFS_CTRL) && reg_wstrb_i[0];
  assign mode_o       = mode_q;
  assign dcap_o       = dcap_q;
  assign bound_o      = bound_q;
  assign chan_en_o    = chan_en_q;
  assign idf_en_o     = idf_en_q;
  assign idf_val_o    = idf_val_q;
  assign idf_mask_o   = idf_mask_q;
  assign cg_cycles_o  = cg_cycles_q;
  assign cg_en_o      = cg_en_q;
  assign idle_close_o = idle_close_q;
  assign settle_o     = settle_q;
  assign preen_en_o   = preen_en_q;
  assign reg_ack_o    = ack_q;
  assign reg_rdata_o  = rdata_q;
  assign reg_err_o    = err_q;
  assign flt_eff_o    = (|flt_aw_en_q) || (|flt_ar_en_q) || (flt_pcare_q != '0);
  assign flt_aw_en_o  = flt_aw_en_q;
  assign flt_ar_en_o  = flt_ar_en_q;
  assign flt_excl_o   = flt_excl_q;
  assign flt_lo_o     = flt_lo_q;
  assign flt_hi_o     = flt_hi_q;
  assign flt_pval_o   = flt_pval_q;
  assign flt_pcare_o  = flt_pcare_q;

endmodule
