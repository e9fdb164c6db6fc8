// idl_ts_gen: timestamp generator (trace domain) with its register frame (frame 1).
// Function: a 48-bit counter of trace-clock cycles, counting while TS_CTRL.EN is set and
//   stop_i is low, loadable from TS_LOAD through TS_CTRL.LOAD. ts_gray_o is a register
//   holding the Gray code of the count; with ts_jump_o it is all that leaves the domain.
//   TS_LINK = 1 adds the cross-die link (idl_ts_link, offsets 0x020 to 0x040) and the jump
//   announcement: ts_jump_o toggles JUMP_LEAD cycles before a load or forward step reaches
//   the Gray register, at least JUMP_GUARD cycles apart (doc/ts_link.rst).
// Timing: the counter is two 24-bit halves; the high half increments on a registered flag
//   that says the low half is all ones; a forward step adds in halves with a carry-select
//   high half, so no 48-bit carry chain sits in one cycle.
// Latency: ts_o is the count register; ts_gray_o follows it one cycle later. A LOAD write
//   sets the count at the clock edge that raises ack (TS_LINK = 0) or 3 cycles later, the
//   flag toggling at that edge (TS_LINK = 1). Handshakes: regs is the frame's register bus
//   (ack one cycle after req rises); TS_VALUE_LO read captures value [47:32] into
//   TS_VALUE_HI for a coherent read. Unmapped offsets answer err; writes to read-only
//   registers are ignored.
module idl_ts_gen #(
  parameter int unsigned TS_LINK = 0  // 1: cross-die link and jump announcement
) (
  // clock and reset (trace domain)
  input  logic                     clk_i,      // trace clock
  input  logic                     rst_ni,     // synchronous reset, active low
  // register frame 1
  idl_reg_if.dev                   regs,       // AW = FRAME_OFS_W
  // control
  input  logic                     stop_i,     // subsystem idle: hold the count
  input  logic                     wake_i,     // subsystem wake, one cycle (link restart)
  // timestamp
  output logic [idl_pkg::TS_W-1:0] ts_o,       // binary count
  output logic [idl_pkg::TS_W-1:0] ts_gray_o,  // registered Gray code of the count
  output logic                     ts_jump_o,  // jump flag, register beside ts_gray_o
  // cross-die link (TS_LINK = 1)
  output logic                     link_strobe_o,  // leader strobe (registered)
  output logic                     link_data_o,    // leader data (registered)
  input  logic                     link_strobe_i,  // follower strobe (asynchronous)
  input  logic                     link_data_i,    // follower data (asynchronous)
  output logic                     lock_loss_o     // toggles when the lock is lost
);
  import idl_pkg::*;
  import idl_ts_link_pkg::JUMP_LEAD;
  import idl_ts_link_pkg::JUMP_GUARD;
  import idl_ts_link_pkg::JUMP_GUARD_W;
  import idl_ts_link_pkg::OFS_W;

  localparam int unsigned HALF_W = TS_W / 2;  // 24-bit counter halves
  localparam int unsigned LO_W = REG_DATA_W;  // bits of TS_VALUE_LO and TS_LOAD_LO
  localparam int unsigned HI_W = TS_W - LO_W;  // bits of TS_VALUE_HI and TS_LOAD_HI
  localparam int unsigned LEAD_W = 2;  // lead counter: JUMP_LEAD - 1 down to 0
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
  logic                  gen_hit;      // offset of a generator register
  logic                  link_hit;     // offset of a link register
  logic [REG_DATA_W-1:0] gen_rdata;
  logic [REG_DATA_W-1:0] link_rdata;
  logic                  en_q;         // TS_CTRL.EN
  logic                  en_d;
  logic                  load_wr;      // TS_CTRL.LOAD written with 1
  logic                  load_stb;     // the count takes a new value (load or step) this cycle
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
  logic                  count_en;     // the count advances by one this cycle
  logic [TS_W-1:0]       count;
  logic [TS_W-1:0]       gray_q;
  logic [TS_W-1:0]       gray_d;
  // jump announcement and link corrections (TS_LINK = 1)
  logic                  jump_q;       // jump flag
  logic                  apply_load;   // the announced load reaches the count this cycle
  logic                  apply_step;   // the announced step reaches the count this cycle
  logic                  pausing;      // a pause holds the count
  logic                  link_wake;
  logic                  pause_end;
  logic                  corr_vld;
  logic                  corr_fwd;
  logic [OFS_W-1:0]      corr_amt;
  logic [TS_W-1:0]       jval_q;       // announced load value, or the step amount
  logic [HALF_W:0]       step_lo;      // low half of count + step + count_en, with carry
  logic [HALF_W-1:0]     step_hi0;     // high half without and with the low carry
  logic [HALF_W-1:0]     step_hi1;

  if (TS_W != 48) begin : g_param_check
    $error("idl_ts_gen: the timestamp is 48 bits");
  end
  if (TS_LINK > 1) begin : g_link_check
    $error("idl_ts_gen: TS_LINK must be 0 or 1");
  end
  if (JUMP_LEAD != 4) begin : g_lead_check
    $error("idl_ts_gen: the lead counter is built for JUMP_LEAD = 4");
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
    gen_rdata = '0;
    gen_hit   = 1'b1;
    unique case (regs.addr)
      OFS_CTRL:     gen_rdata[CTRL_EN] = en_q;
      OFS_VALUE_LO: gen_rdata = count[LO_W-1:0];
      OFS_VALUE_HI: gen_rdata[HI_W-1:0] = value_hi_q;
      OFS_LOAD_LO:  gen_rdata = load_val_q[LO_W-1:0];
      OFS_LOAD_HI:  gen_rdata[HI_W-1:0] = load_val_q[TS_W-1:LO_W];
      default:      gen_hit = 1'b0;
    endcase
  end

  assign err_d   = ~gen_hit & ~link_hit;
  assign rdata_d = gen_hit ? gen_rdata : link_rdata;

  assign load_wr = wr_stb & (regs.addr == OFS_CTRL) & regs.wstrb[0] & regs.wdata[CTRL_LOAD];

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
  // Cross-die link and jump announcement
  // ---------------------------------------------------------------------------------------
  if (TS_LINK == 1) begin : g_link
    logic                    load_pend_q;  // a LOAD waits for the guard
    logic [TS_W-1:0]         load_pend_val_q;
    logic                    step_pend_q;  // a step waits for the guard or a load
    logic [OFS_W-1:0]        step_pend_amt_q;
    logic [1:0]              lead_q;       // cycles until the announced change, 0: none
    logic [JUMP_GUARD_W-1:0] guard_q;      // cycles until the next announcement may come
    logic                    kind_load_q;  // the announced change is a load
    logic                    idle;         // an announcement may be made this cycle
    logic                    ann_load;
    logic                    ann_step;
    logic [OFS_W-1:0]        pause_q;      // counting cycles still to hold

    idl_ts_link u_link (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_addr_i (regs.addr),
      .reg_wr_i   (acc_stb & regs.we & link_hit & ~gen_hit),
      .reg_wdata_i(regs.wdata),
      .reg_wstrb_i(regs.wstrb),
      .reg_hit_o  (link_hit),
      .reg_rdata_o(link_rdata),
      .wake_i     (link_wake),
      .ts_i       (count),
      .pause_end_o(pause_end),
      .corr_vld_o (corr_vld),
      .corr_fwd_o (corr_fwd),
      .corr_amt_o (corr_amt),
      .strobe_o   (link_strobe_o),
      .data_o     (link_data_o),
      .strobe_i   (link_strobe_i),
      .data_i     (link_data_i),
      .loss_tgl_o (lock_loss_o)
    );

    assign link_wake = wake_i;

    // A load is announced at its write edge when no announcement is in its guard time, else
    // at the guard's end; a step (never closer than a frame period to the next) likewise,
    // after a pending load. A load write drops a pending step (its offset is stale).
    assign idle     = (lead_q == '0) && (guard_q == '0);
    assign ann_load = idle & (load_wr | load_pend_q);
    assign ann_step = idle & ~load_wr & ~load_pend_q & (step_pend_q | (corr_vld & corr_fwd));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        load_pend_q     <= 1'b0;
        load_pend_val_q <= '0;
        step_pend_q     <= 1'b0;
        step_pend_amt_q <= '0;
        lead_q          <= '0;
        guard_q         <= '0;
        kind_load_q     <= 1'b0;
        jump_q          <= 1'b0;
        jval_q          <= '0;
      end else begin
        if (load_wr) begin
          load_pend_val_q <= load_val_q;
        end
        load_pend_q <= (load_wr | load_pend_q) & ~ann_load;
        if (corr_vld && corr_fwd) begin
          step_pend_amt_q <= corr_amt;
        end
        step_pend_q <= (step_pend_q | (corr_vld & corr_fwd)) & ~ann_step & ~load_wr;
        if (ann_load || ann_step) begin
          jump_q      <= ~jump_q;
          lead_q      <= LEAD_W'(JUMP_LEAD - 1);
          guard_q     <= JUMP_GUARD_W'(JUMP_GUARD - 1);
          kind_load_q <= ann_load;
          if (ann_load) begin
            jval_q <= load_wr ? load_val_q : load_pend_val_q;
          end else begin
            jval_q <= TS_W'(step_pend_q ? step_pend_amt_q : corr_amt);
          end
        end else begin
          if (lead_q != '0) begin
            lead_q <= lead_q - LEAD_W'(1);
          end
          if (guard_q != '0) begin
            guard_q <= guard_q - JUMP_GUARD_W'(1);
          end
        end
      end
    end

    assign apply_load = (lead_q == LEAD_W'(1)) & kind_load_q;
    assign apply_step = (lead_q == LEAD_W'(1)) & ~kind_load_q;

    // Pause: holds the count for corr_amt counting cycles; ends early at pause_end or a load.
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        pause_q <= '0;
      end else if (pause_end || load_wr) begin
        pause_q <= '0;
      end else if (corr_vld && !corr_fwd) begin
        pause_q <= corr_amt;
      end else if (pause_q != '0 && en_q && !stop_i) begin
        pause_q <= pause_q - OFS_W'(1);
      end
    end

    assign pausing = (pause_q != '0);
  end else begin : g_no_link
    // Release-1 generator: the load takes effect at the write edge, no flag, no link.
    assign link_hit      = 1'b0;
    assign link_rdata    = '0;
    assign link_strobe_o = 1'b0;
    assign link_data_o   = 1'b0;
    assign lock_loss_o   = 1'b0;
    assign apply_load    = load_wr;
    assign apply_step    = 1'b0;
    assign pausing       = 1'b0;
    assign jump_q        = 1'b0;
    assign jval_q        = load_val_q;
    assign link_wake     = 1'b0;
    assign pause_end     = 1'b0;
    assign corr_vld      = 1'b0;
    assign corr_fwd      = 1'b0;
    assign corr_amt      = '0;

    logic unused_link;
    assign unused_link = ^{wake_i, link_strobe_i, link_data_i, link_wake, pause_end, corr_vld,
                           corr_fwd, corr_amt};
  end

  // ---------------------------------------------------------------------------------------
  // Counter
  // ---------------------------------------------------------------------------------------
  assign count_en = en_q & ~stop_i & ~pausing;
  assign count    = {cnt_hi_q, cnt_lo_q};
  assign load_stb = apply_load | apply_step;

  // count + step + count_en in halves: the high half is chosen by the low half's carry.
  assign step_lo  = {1'b0, cnt_lo_q} + {1'b0, jval_q[HALF_W-1:0]} + (HALF_W + 1)'(count_en);
  assign step_hi0 = cnt_hi_q + jval_q[TS_W-1:HALF_W];
  assign step_hi1 = cnt_hi_q + jval_q[TS_W-1:HALF_W] + HALF_W'(1);

  always_comb begin
    cnt_lo_d = cnt_lo_q;
    cnt_hi_d = cnt_hi_q;
    lo_max_d = lo_max_q;
    if (load_stb) begin
      if (apply_load) begin
        cnt_lo_d = jval_q[HALF_W-1:0];
        cnt_hi_d = jval_q[TS_W-1:HALF_W];
      end else begin
        cnt_lo_d = step_lo[HALF_W-1:0];
        cnt_hi_d = step_lo[HALF_W] ? step_hi1 : step_hi0;
      end
      lo_max_d = &cnt_lo_d;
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
  assign ts_jump_o = jump_q;

endmodule
