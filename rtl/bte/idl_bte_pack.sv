// idl_bte_pack: record packing of the bus trace encoder (stages C3 and C4).
// Function: C3 builds the bytes of each record slot of a tap cycle at fixed positions (TIME,
//   CYC, AW, W, B, AR, R, RC items, XMARK, doc/stream.rst, Record encodings) with its length,
//   zero beyond it, into the C4 slot registers; C4 concatenates the slots into group A (TIME,
//   CYC, AW, W, B) and group B (AR, R, RC, XMARK) and forms the cycle's control entry and
//   record count, into the group registers read by the buffer writer.
// Latency: two edges from C3 to the group registers.
// Handshakes: none; one tap cycle per clock, no stall.
module idl_bte_pack
  import idl_pkg::*;
  import idl_bte_pkg::*;
(
  // clock and reset
  input  logic              clk_i,      // gated pipeline clock
  input  logic              rst_ni,     // synchronous reset
  // C3
  input  bte_cyc_t          c3_i,       // the cycle
  input  logic              c3_act_i,   // C3 holds records or control
  input  bte_dres_t         aw_res_i,   // AW dictionary result
  input  bte_dres_t         ar_res_i,   // AR dictionary result
  input  bte_diff_t         aw_d_i,     // AWADDR difference
  input  bte_diff_t         ar_d_i,     // ARADDR difference
  input  bte_diff_t         w_d_i,      // WDATA difference
  input  bte_diff_t         r_d_i,      // RDATA difference
  // group registers (to the buffer writer)
  output logic              g_act_o,    // the group registers hold a cycle
  output logic              g_ctrl_v_o, // the cycle has a control entry
  output bte_ctrl_t         g_ctrl_o,   // its control
  output logic              g_a_v_o,    // group A is not empty
  output logic              g_b_v_o,    // group B is not empty
  output bte_grp_t          g_a_o,      // group A
  output bte_grp_t          g_b_o,      // group B
  output logic [NREC_W-1:0] g_nrec_o,   // records of the cycle
  output logic [TS_W-1:0]   g_ts_o,     // timestamp of the cycle
  // status
  output logic              busy_o      // C4 or the group registers hold records or control
);

  localparam int unsigned TL_W = 3;  // slot length widths
  localparam int unsigned AL_W = 4;

  // ---------------------------------------------------------------------------------------
  // C3: record slots
  // ---------------------------------------------------------------------------------------
  logic [TIME_MAXB*8-1:0] time_b;
  logic [TL_W-1:0]        time_l;
  logic [CYC_B*8-1:0]     cyc_b;
  logic [TL_W-1:0]        cyc_l;
  logic [ADDR_MAXB*8-1:0] aw_b;
  logic [AL_W-1:0]        aw_l;
  logic [ADDR_MAXB*8-1:0] ar_b;
  logic [AL_W-1:0]        ar_l;
  logic [W_MAXB*8-1:0]    w_b;
  logic [AL_W-1:0]        w_l;
  logic [B_B*8-1:0]       b_b;
  logic [TL_W-1:0]        b_l;
  logic [R_MAXB*8-1:0]    r_b;
  logic [AL_W-1:0]        r_l;
  logic [RC_B*8-1:0]      rc_b;
  logic [TL_W-1:0]        rc_l;
  logic [XMARK_B*8-1:0]   xm_b;
  logic [TL_W-1:0]        xm_l;
  logic [NREC_W-1:0]      nrec;

  // magnitude bytes of a difference, zero beyond n
  /* verilator lint_off UNUSEDSIGNAL */  // the sign is placed by the caller
  function automatic logic [DATA_BYTES*8-1:0] mag_bytes(input bte_diff_t d);
    logic [DATA_BYTES*8-1:0] m;
    for (int unsigned b = 0; b < DATA_BYTES; b++) begin
      m[b*8+:8] = (ND_W'(b) < d.n) ? d.mag[b*8+:8] : 8'h00;
    end
    return m;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // address item: {hit, 000, idx}, {s, 0000, n}, tuple on a miss, magnitude
  /* verilator lint_off UNUSEDSIGNAL */  // an address difference has at most 5 bytes (n < 8)
  function automatic logic [ADDR_MAXB*8-1:0] addr_item(input bte_dres_t r, input bte_diff_t d,
                                                       input logic [CTL_W-1:0] ctl);
    logic [ADDR_MAXB*8-1:0]  v;
    logic [DATA_BYTES*8-1:0] m;
    m = mag_bytes(d);
    v = '0;
    v[7:0] = {r.hit, 3'b000, (r.hit ? r.idx : IDX_W'(0))};
    v[15:8] = {d.sign, 4'b0000, d.n[NA_W-1:0]};
    if (r.hit) begin
      v[16+:ADDR_BYTES*8] = m[ADDR_BYTES*8-1:0];
    end else begin
      v[16+:CTL_BYTES*8] = {{(CTL_BYTES * 8 - CTL_W) {1'b0}}, ctl};
      v[16+CTL_BYTES*8+:ADDR_BYTES*8] = m[ADDR_BYTES*8-1:0];
    end
    return v;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    // TIME
    time_b = '0;
    time_l = '0;
    if (c3_i.rec && (c3_i.time_v != '0)) begin
      if (c3_i.time_v <= TIME_W'(TIME_SHORT_MAX)) begin
        time_b[7:0] = {BREC_TIME_SHORT, c3_i.time_v[5:0]};
        time_l = TL_W'(1);
      end else begin
        time_b = {c3_i.time_v[29:6], BREC_TIME_LONG, c3_i.time_v[5:0]};
        time_l = TL_W'(TIME_MAXB);
      end
    end
    // CYC
    cyc_b = '0;
    cyc_l = '0;
    if (c3_i.rec) begin
      cyc_l = TL_W'(CYC_B);
      if (c3_i.lvl_m) begin
        cyc_b = {
          4'b0000,
          c3_i.marks,
          BREC_CYC,
          c3_i.items[IT_AW],
          c3_i.items[IT_W],
          c3_i.items[IT_B],
          c3_i.items[IT_AR],
          c3_i.items[IT_R],
          c3_i.items[IT_RC]
        };
      end else begin
        cyc_b = {
          c3_i.codes[CH_AR],
          c3_i.codes[CH_R],
          c3_i.marks,
          BREC_CYC,
          c3_i.codes[CH_AW],
          c3_i.codes[CH_W],
          c3_i.codes[CH_B]
        };
      end
    end
  end

  always_comb begin
    aw_b = '0;
    aw_l = '0;
    if (c3_i.items[IT_AW]) begin
      aw_b = addr_item(aw_res_i, aw_d_i, c3_i.aw_ctl);
      aw_l = AL_W'(2) + (aw_res_i.hit ? AL_W'(0) : AL_W'(CTL_BYTES)) + AL_W'(aw_d_i.n);
    end
    ar_b = '0;
    ar_l = '0;
    if (c3_i.items[IT_AR]) begin
      ar_b = addr_item(ar_res_i, ar_d_i, c3_i.ar_ctl);
      ar_l = AL_W'(2) + (ar_res_i.hit ? AL_W'(0) : AL_W'(CTL_BYTES)) + AL_W'(ar_d_i.n);
    end
  end

  logic            w_p;     // a strobe byte follows
  logic            w_dat;   // data in the W item
  logic            r_dat;   // data in the R item
  logic [ND_W-1:0] w_n;
  logic [ND_W-1:0] r_n;

  assign w_p   = (c3_i.wstrb != '1);
  assign w_dat = c3_i.dcap;
  assign r_dat = c3_i.dcap;
  assign w_n   = w_dat ? w_d_i.n : '0;
  assign r_n   = r_dat ? r_d_i.n : '0;

  always_comb begin
    w_b = '0;
    w_l = '0;
    if (c3_i.items[IT_W]) begin
      w_b[7:0] = {w_dat && w_d_i.sign, c3_i.wlast, w_p, 1'b0, w_n};
      if (w_p) begin
        w_b[15:8] = c3_i.wstrb;
        if (w_dat) begin
          w_b[16+:DATA_BYTES*8] = mag_bytes(w_d_i);
        end
      end else if (w_dat) begin
        w_b[8+:DATA_BYTES*8] = mag_bytes(w_d_i);
      end
      w_l = AL_W'(1) + AL_W'(w_p) + AL_W'(w_n);
    end
    r_b = '0;
    r_l = '0;
    if (c3_i.items[IT_R]) begin
      r_b[7:0] = {r_dat && r_d_i.sign, c3_i.rlast, c3_i.rresp, r_n};
      r_b[15:8] = c3_i.rid;
      if (r_dat) begin
        r_b[16+:DATA_BYTES*8] = mag_bytes(r_d_i);
      end
      r_l = AL_W'(2) + AL_W'(r_n);
    end
    b_b = '0;
    b_l = '0;
    if (c3_i.items[IT_B]) begin
      b_b = {c3_i.bid, 6'b000000, c3_i.bresp};
      b_l = TL_W'(B_B);
    end
    rc_b = '0;
    rc_l = '0;
    if (c3_i.items[IT_RC]) begin
      rc_b = {c3_i.rid, 6'b000000, c3_i.rc_resp};
      rc_l = TL_W'(RC_B);
    end
  end

  // XMARK: written after the cycle's items only when one of its marks is set, so a stream
  // without such events is the release-1 stream.
  always_comb begin
    xm_b = '0;
    xm_l = '0;
    if (c3_i.rec && (c3_i.xmarks != '0)) begin
      xm_b = {BREC_XMARK, 1'b0, c3_i.xmarks};
      xm_l = TL_W'(XMARK_B);
    end
  end

  always_comb begin
    nrec = NREC_W'(time_l != '0) + NREC_W'(c3_i.rec) + NREC_W'(xm_l != '0);
    for (int unsigned i = 0; i < NUM_IT; i++) begin
      nrec = nrec + NREC_W'(c3_i.items[i]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // C4 slot registers
  // ---------------------------------------------------------------------------------------
  logic                   c4_act_q;
  bte_ctrl_t              c4_ctrl_q;
  logic [TS_W-1:0]        c4_ts_q;
  logic [NREC_W-1:0]      c4_nrec_q;
  logic [TIME_MAXB*8-1:0] c4_time_b_q;
  logic [TL_W-1:0]        c4_time_l_q;
  logic [CYC_B*8-1:0]     c4_cyc_b_q;
  logic [TL_W-1:0]        c4_cyc_l_q;
  logic [ADDR_MAXB*8-1:0] c4_aw_b_q;
  logic [AL_W-1:0]        c4_aw_l_q;
  logic [ADDR_MAXB*8-1:0] c4_ar_b_q;
  logic [AL_W-1:0]        c4_ar_l_q;
  logic [W_MAXB*8-1:0]    c4_w_b_q;
  logic [AL_W-1:0]        c4_w_l_q;
  logic [B_B*8-1:0]       c4_b_b_q;
  logic [TL_W-1:0]        c4_b_l_q;
  logic [R_MAXB*8-1:0]    c4_r_b_q;
  logic [AL_W-1:0]        c4_r_l_q;
  logic [RC_B*8-1:0]      c4_rc_b_q;
  logic [TL_W-1:0]        c4_rc_l_q;
  logic [XMARK_B*8-1:0]   c4_xm_b_q;
  logic [TL_W-1:0]        c4_xm_l_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c4_act_q    <= 1'b0;
      c4_ctrl_q   <= '0;
      c4_nrec_q   <= '0;
      c4_time_l_q <= '0;
      c4_cyc_l_q  <= '0;
      c4_aw_l_q   <= '0;
      c4_ar_l_q   <= '0;
      c4_w_l_q    <= '0;
      c4_b_l_q    <= '0;
      c4_r_l_q    <= '0;
      c4_rc_l_q   <= '0;
      c4_xm_l_q   <= '0;
    end else begin
      c4_act_q    <= c3_act_i;
      c4_ctrl_q   <= c3_i.ctrl;
      c4_nrec_q   <= nrec;
      c4_time_l_q <= time_l;
      c4_cyc_l_q  <= cyc_l;
      c4_aw_l_q   <= aw_l;
      c4_ar_l_q   <= ar_l;
      c4_w_l_q    <= w_l;
      c4_b_l_q    <= b_l;
      c4_r_l_q    <= r_l;
      c4_rc_l_q   <= rc_l;
      c4_xm_l_q   <= xm_l;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c3_act_i) begin
      c4_ts_q     <= c3_i.ts;
      c4_time_b_q <= time_b;
      c4_cyc_b_q  <= cyc_b;
      c4_aw_b_q   <= aw_b;
      c4_ar_b_q   <= ar_b;
      c4_w_b_q    <= w_b;
      c4_b_b_q    <= b_b;
      c4_r_b_q    <= r_b;
      c4_rc_b_q   <= rc_b;
      c4_xm_b_q   <= xm_b;
    end
  end

  // ---------------------------------------------------------------------------------------
  // C4: groups and control entry
  // ---------------------------------------------------------------------------------------
  localparam int unsigned GB = GRP_MAXB * 8;

  logic [GLEN_W-1:0] oa_cyc;   // offsets in group A
  logic [GLEN_W-1:0] oa_aw;
  logic [GLEN_W-1:0] oa_w;
  logic [GLEN_W-1:0] oa_b;
  logic [GLEN_W-1:0] ob_r;     // offsets in group B
  logic [GLEN_W-1:0] ob_rc;
  logic [GLEN_W-1:0] ob_xm;
  bte_grp_t          ga;
  bte_grp_t          gb;
  logic              ctrl_v;

  assign oa_cyc = GLEN_W'(c4_time_l_q);
  assign oa_aw  = oa_cyc + GLEN_W'(c4_cyc_l_q);
  assign oa_w   = oa_aw + GLEN_W'(c4_aw_l_q);
  assign oa_b   = oa_w + GLEN_W'(c4_w_l_q);
  assign ob_r   = GLEN_W'(c4_ar_l_q);
  assign ob_rc  = ob_r + GLEN_W'(c4_r_l_q);
  assign ob_xm  = ob_rc + GLEN_W'(c4_rc_l_q);

  // Every slot is zero beyond its length, so the groups are ORs of shifted slots.
  always_comb begin
    ga.bytes = GB'(c4_time_b_q) | (GB'(c4_cyc_b_q) << (oa_cyc * 8)) |
               (GB'(c4_aw_b_q) << (oa_aw * 8)) | (GB'(c4_w_b_q) << (oa_w * 8)) |
               (GB'(c4_b_b_q) << (oa_b * 8));
    ga.len   = oa_b + GLEN_W'(c4_b_l_q);
    gb.bytes = GB'(c4_ar_b_q) | (GB'(c4_r_b_q) << (ob_r * 8)) |
               (GB'(c4_rc_b_q) << (ob_rc * 8)) | (GB'(c4_xm_b_q) << (ob_xm * 8));
    gb.len   = ob_xm + GLEN_W'(c4_xm_l_q);
  end

  assign ctrl_v = c4_ctrl_q.sync || c4_ctrl_q.mmark || c4_ctrl_q.flush || c4_ctrl_q.ovf;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      g_act_o    <= 1'b0;
      g_ctrl_v_o <= 1'b0;
      g_ctrl_o   <= '0;
      g_a_v_o    <= 1'b0;
      g_b_v_o    <= 1'b0;
      g_nrec_o   <= '0;
    end else begin
      g_act_o    <= c4_act_q;
      g_ctrl_v_o <= ctrl_v;
      g_ctrl_o   <= c4_ctrl_q;
      g_a_v_o    <= (ga.len != '0);
      g_b_v_o    <= (gb.len != '0);
      g_nrec_o   <= c4_nrec_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c4_act_q) begin
      g_a_o  <= ga;
      g_b_o  <= gb;
      g_ts_o <= c4_ts_q;
    end
  end

  assign busy_o = c4_act_q || g_act_o;

  // The cycle's other fields are consumed in C1 and C2.
  logic unused_c3;
  assign unused_c3 = ^{c3_i.awaddr, c3_i.araddr, c3_i.wdata, c3_i.rdata};

endmodule
