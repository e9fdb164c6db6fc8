// idl_bte_front: delay stages, decode stage and control of the bus trace encoder.
// Function: D1 to D3 delay the capture by TRK_LAT cycles (gated clock) so that the tracker's
//   events of a tap cycle arrive with it; E0 applies the mode control of the cycle (enable,
//   disable, pending mode change with its bound), the pending flush and the overflow restart,
//   the channel and ID filters, and forms the channel codes, the recorded decision, items,
//   marks and the TIME count; the result is registered into C1 (doc/bte.rst, Pipeline, Mode
//   change, Flush). With the address filter in effect (doc/filter.rst, Bus encoder) the D1
//   stage compares the AW and AR payloads with the ranges and the AxPROT filter, D2 and D3
//   carry the two pass decisions, and E0 removes the channels that do not pass before the
//   codes are formed (idl_bte_filt). Mode, bound counter, flush requests and TIME count are
//   on clk_i; prev of the codes, the filter state and the stage registers on gclk_i.
// Latency: a tap cycle at the capture output in cycle c is decoded in cycle c + 3 and is in
//   C1 after that edge. A flush request or a restart request is taken by the next cycle
//   decoded; a register write accepted at edge w applies from cycle w + 1.
// Handshakes: none on the data path (one tap cycle per clock, no stall). rst_req_i is a level
//   from the buffer writer, answered by the one-cycle rst_ack_o when a decoded cycle takes it.
//   Every control action happens only in a cycle with gate_en_i high (the gated stages move);
//   busy_o keeps the gate open while an action is pending.
module idl_bte_front
  import idl_pkg::*;
  import idl_bte_pkg::*;
#(
  parameter int unsigned MAX_OUTSTANDING = 16  // tracker entries per direction, 1 to 16
) (
  // clocks and reset
  input  logic                  clk_i,            // ungated system clock
  input  logic                  gclk_i,           // gated clock of the pipeline
  input  logic                  rst_ni,           // synchronous reset
  input  logic                  gate_en_i,        // gclk_i has an edge at the end of this cycle
  // capture and tracker
  idl_axi_if.tap                cap,              // capture register output
  input  logic                  cap_en_i,         // capture enable aligned with cap
  idl_axi_evt_if.sink           evt,              // tracker events, TRK_LAT after cap
  input  logic [TS_W-1:0]       ts_i,             // system-domain timestamp
  // configuration (register slice)
  input  logic [2:0]            req_mode_i,       // BTE_CTRL.MODE
  input  logic                  mode_wr_i,        // a write of BTE_CTRL.MODE this cycle
  input  logic                  dcap_i,           // BTE_CTRL.DCAP
  input  logic [NUM_CH-1:0]     chan_en_i,        // BTE_CHAN_EN
  input  logic                  idf_en_i,         // BTE_ID_FILTER enable
  input  logic [AXI_ID_W-1:0]   idf_val_i,        // BTE_ID_FILTER value
  input  logic [AXI_ID_W-1:0]   idf_mask_i,       // BTE_ID_FILTER mask
  input  logic [CFG16_W-1:0]    bound_i,          // BTE_MODE_BOUND
  input  logic                  flt_eff_i,        // address filter in effect
  input  logic [FILT_RANGES-1:0] flt_aw_en_i,     // BTE_FILT_CTRL: range applies to AW
  input  logic [FILT_RANGES-1:0] flt_ar_en_i,     // ... to AR
  input  logic [FILT_RANGES-1:0] flt_excl_i,      // ... exclude range
  input  logic [FILT_RANGES-1:0][AXI_ADDR_W-1:0] flt_lo_i,  // BTE_RANGE_LO
  input  logic [FILT_RANGES-1:0][AXI_ADDR_W-1:0] flt_hi_i,  // BTE_RANGE_HI
  input  logic [2:0]            flt_pval_i,       // BTE_PROT_FILT.VALUE
  input  logic [2:0]            flt_pcare_i,      // BTE_PROT_FILT.CARE
  // flush requests
  input  logic                  fl_if_req_i,      // flush interface request pulse
  input  logic                  fl_if_sync_i,     // ... with SYNC
  input  logic                  fl_reg_req_i,     // BTE_FLUSH write pulse
  input  logic                  fl_reg_sync_i,    // ... with SYNC
  // overflow restart
  input  logic                  rst_req_i,        // buffer writer asks for a restart
  output logic                  rst_ack_o,        // this decoded cycle carries it
  // C1 output (gated)
  output bte_cyc_t              c1_o,             // decoded tap cycle
  output logic                  c1_act_o,         // C1 holds records or control
  // status
  output logic [2:0]            cur_mode_o,       // current mode
  output logic                  pending_o,        // mode change pending
  output logic                  forced_o,         // pulse: forced mode change
  output logic [1:0]            untracked_o,      // untracked starts this cycle
  output logic [1:0]            orphans_o,        // orphan responses this cycle
  output logic [1:0]            preens_o,         // pre-enable responses this cycle
  output logic                  early_b_o,        // early write response this cycle
  output logic [1:0]            flt_removed_o,    // AW, AR handshakes removed by the filter
  output logic                  flt_lost_o,       // pulse: the filter's write-data order lost
  output logic                  cap_en_o,         // capture requested
  output logic                  fl_reg_pend_o,    // a register flush waits
  output logic                  fl_reg_take_o,    // pulse: a register flush is taken
  output logic                  busy_o            // activity or action pending
);

  // ---------------------------------------------------------------------------------------
  // Capture into D1 to D3 (gated)
  // ---------------------------------------------------------------------------------------
  tap_cyc_t                    cap_cyc;
  tap_cyc_t [TRK_LAT-1:0]      d_q;
  logic [TRK_LAT-1:0]          d_act_q;     // stage holds an active tap cycle
  logic [NUM_CH-1:0]           rdy_prev_q;  // capture readies of the previous cycle (ungated)
  logic                        cap_act;     // activity at the capture output

  always_comb begin
    cap_cyc.fresh          = cap_en_i;
    cap_cyc.valid[CH_AW]   = cap.awvalid;
    cap_cyc.valid[CH_W]    = cap.wvalid;
    cap_cyc.valid[CH_B]    = cap.bvalid;
    cap_cyc.valid[CH_AR]   = cap.arvalid;
    cap_cyc.valid[CH_R]    = cap.rvalid;
    cap_cyc.ready[CH_AW]   = cap.awready;
    cap_cyc.ready[CH_W]    = cap.wready;
    cap_cyc.ready[CH_B]    = cap.bready;
    cap_cyc.ready[CH_AR]   = cap.arready;
    cap_cyc.ready[CH_R]    = cap.rready;
    cap_cyc.aw.id          = cap.awid;
    cap_cyc.aw.addr        = cap.awaddr;
    cap_cyc.aw.len         = cap.awlen;
    cap_cyc.aw.size        = cap.awsize;
    cap_cyc.aw.burst       = cap.awburst;
    cap_cyc.aw.lock        = cap.awlock;
    cap_cyc.aw.cache       = cap.awcache;
    cap_cyc.aw.prot        = cap.awprot;
    cap_cyc.aw.qos         = cap.awqos;
    cap_cyc.ar.id          = cap.arid;
    cap_cyc.ar.addr        = cap.araddr;
    cap_cyc.ar.len         = cap.arlen;
    cap_cyc.ar.size        = cap.arsize;
    cap_cyc.ar.burst       = cap.arburst;
    cap_cyc.ar.lock        = cap.arlock;
    cap_cyc.ar.cache       = cap.arcache;
    cap_cyc.ar.prot        = cap.arprot;
    cap_cyc.ar.qos         = cap.arqos;
    cap_cyc.wdata          = cap.wdata;
    cap_cyc.wstrb          = cap.wstrb;
    cap_cyc.wlast          = cap.wlast;
    cap_cyc.bid            = cap.bid;
    cap_cyc.bresp          = cap.bresp;
    cap_cyc.rid            = cap.rid;
    cap_cyc.rdata          = cap.rdata;
    cap_cyc.rresp          = cap.rresp;
    cap_cyc.rlast          = cap.rlast;
  end

  // Activity: a valid, or a ready that changed. Computed from the capture flops, so it
  // meets the clock gate's setup for the edge that loads D1. While the encoder is off (the
  // capture may run for the performance monitor) the tap's activity does not open the gate.
  assign cap_act = cap_en_i && cap_en_o && ((|cap_cyc.valid) || (cap_cyc.ready != rdy_prev_q));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdy_prev_q <= '0;
    end else begin
      rdy_prev_q <= cap_cyc.ready;
    end
  end

  always_ff @(posedge gclk_i) begin
    if (!rst_ni) begin
      d_act_q <= '0;
    end else begin
      d_act_q <= {d_act_q[TRK_LAT-2:0], cap_act};
    end
  end

  // The payload is loaded every gated edge; a quiet cycle carries no valid, so what the
  // payload holds then is never recorded.
  logic [TRK_LAT-1:0]              d_fresh_q;  // control part of D1 to D3 (reset)
  logic [TRK_LAT-1:0][NUM_CH-1:0]  d_valid_q;
  logic [TRK_LAT-1:0][NUM_CH-1:0]  d_ready_q;

  always_ff @(posedge gclk_i) begin
    if (!rst_ni) begin
      d_fresh_q <= '0;
      d_valid_q <= '0;
      d_ready_q <= '0;
    end else begin
      d_fresh_q <= {d_fresh_q[TRK_LAT-2:0], cap_cyc.fresh};
      d_valid_q <= {d_valid_q[TRK_LAT-2:0], cap_cyc.valid};
      d_ready_q <= {d_ready_q[TRK_LAT-2:0], cap_cyc.ready};
    end
  end

  // Payload part: loaded with a fresh capture; a quiet cycle carries no valid, so what the
  // payload holds then is never recorded.
  always_ff @(posedge gclk_i) begin
    if (cap_en_i) begin
      d_q[0] <= cap_cyc;
    end
    for (int unsigned k = 1; k < TRK_LAT; k++) begin
      if (d_fresh_q[k-1]) begin
        d_q[k] <= d_q[k-1];
      end
    end
  end

  // Address filter compares on the D1 register; the pass decisions follow the payload
  // through D2 and D3 (the payload is stable while an address waits, so every wait cycle
  // and the handshake get the same decision).
  logic                 aw_pass_d1;
  logic                 ar_pass_d1;
  logic [TRK_LAT-1:1]   d_awp_q;  // AW passes, D2 onwards
  logic [TRK_LAT-1:1]   d_arp_q;  // AR passes

  idl_bte_fcmp u_aw_cmp (
    .addr_i (d_q[0].aw.addr),
    .prot_i (d_q[0].aw.prot),
    .en_i   (flt_aw_en_i),
    .excl_i (flt_excl_i),
    .lo_i   (flt_lo_i),
    .hi_i   (flt_hi_i),
    .pval_i (flt_pval_i),
    .pcare_i(flt_pcare_i),
    .pass_o (aw_pass_d1)
  );

  idl_bte_fcmp u_ar_cmp (
    .addr_i (d_q[0].ar.addr),
    .prot_i (d_q[0].ar.prot),
    .en_i   (flt_ar_en_i),
    .excl_i (flt_excl_i),
    .lo_i   (flt_lo_i),
    .hi_i   (flt_hi_i),
    .pval_i (flt_pval_i),
    .pcare_i(flt_pcare_i),
    .pass_o (ar_pass_d1)
  );

  always_ff @(posedge gclk_i) begin
    for (int unsigned k = 1; k < TRK_LAT; k++) begin
      if (d_fresh_q[k-1]) begin
        d_awp_q[k] <= (k == 1) ? aw_pass_d1 : d_awp_q[k-1];
        d_arp_q[k] <= (k == 1) ? ar_pass_d1 : d_arp_q[k-1];
      end
    end
  end

  tap_cyc_t e0;  // the tap cycle decoded in this cycle

  always_comb begin
    e0       = d_q[TRK_LAT-1];
    e0.fresh = d_fresh_q[TRK_LAT-1];
    e0.valid = d_valid_q[TRK_LAT-1];
    e0.ready = d_ready_q[TRK_LAT-1];
  end

  // ---------------------------------------------------------------------------------------
  // Mode control (ungated)
  // ---------------------------------------------------------------------------------------
  logic [2:0]         cur_q;        // current mode
  logic [CFG16_W-1:0] bnd_cnt_q;    // cycles the pending change has waited
  logic               burst_q;      // a data burst was partly delivered after the last cycle
  logic               sw_en;        // enable from BMODE_OFF in this cycle
  logic               sw_dis;       // disable in this cycle
  logic               sw_chg;       // change between two enabled modes in this cycle
  logic               chg_pend;     // a change between enabled modes is pending
  logic               forced;
  logic [2:0]         new_mode;     // mode of this cycle's records

  assign chg_pend = (cur_q != BMODE_OFF) && (req_mode_i != BMODE_OFF) && (req_mode_i != cur_q);
  assign sw_en = gate_en_i && (cur_q == BMODE_OFF) && (req_mode_i != BMODE_OFF) && e0.fresh;
  assign sw_dis = gate_en_i && (cur_q != BMODE_OFF) && (req_mode_i == BMODE_OFF);
  assign sw_chg = gate_en_i && chg_pend && (!burst_q || (bnd_cnt_q >= bound_i));
  assign forced = sw_chg && burst_q;
  assign new_mode = (sw_en || sw_dis || sw_chg) ? req_mode_i : cur_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cur_q     <= BMODE_OFF;
      bnd_cnt_q <= '0;
      burst_q   <= 1'b0;
    end else begin
      cur_q   <= new_mode;
      burst_q <= evt.rd_burst_open || evt.wr_burst_open;
      if (mode_wr_i) begin
        bnd_cnt_q <= '0;
      end else if (chg_pend && !sw_chg && (bnd_cnt_q != '1)) begin
        bnd_cnt_q <= bnd_cnt_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Flush requests (ungated): held until a decoded cycle takes them
  // ---------------------------------------------------------------------------------------
  logic fl_if_q;     // interface flush pending
  logic fl_reg_q;    // register flush pending
  logic fl_sync_q;   // one of them asks for a SYNC
  logic fl_take;     // this decoded cycle takes the pending flush

  assign fl_take = gate_en_i && (fl_if_q || fl_reg_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fl_if_q   <= 1'b0;
      fl_reg_q  <= 1'b0;
      fl_sync_q <= 1'b0;
    end else begin
      fl_if_q   <= (fl_if_q && !fl_take) || fl_if_req_i;
      fl_reg_q  <= (fl_reg_q && !fl_take) || fl_reg_req_i;
      fl_sync_q <= (fl_sync_q && !fl_take) || (fl_if_req_i && fl_if_sync_i) ||
                   (fl_reg_req_i && fl_reg_sync_i);
    end
  end

  assign rst_ack_o = gate_en_i && rst_req_i;

  // ---------------------------------------------------------------------------------------
  // Control of the decoded cycle
  // ---------------------------------------------------------------------------------------
  bte_ctrl_t ctrl;

  always_comb begin
    ctrl.ovf       = rst_ack_o;
    ctrl.sync      = rst_ack_o || sw_en || sw_dis ||
                     (fl_take && fl_sync_q && (new_mode != BMODE_OFF));
    ctrl.sync_mode = sw_chg ? cur_q : new_mode;
    ctrl.sync_f    = flt_eff_i;
    ctrl.mmark     = sw_chg;
    ctrl.forced    = forced;
    ctrl.mmode     = req_mode_i;
    ctrl.flush     = fl_take || sw_dis;
    ctrl.flush_if  = fl_take && fl_if_q;
    ctrl.flush_reg = fl_take && fl_reg_q;
  end

  // ---------------------------------------------------------------------------------------
  // Filters and channel codes
  // ---------------------------------------------------------------------------------------
  logic [NUM_CH-1:0]             id_ok;
  logic [NUM_CH-1:0]             fv;        // filtered valid
  logic [NUM_CH-1:0]             fr;        // filtered ready
  logic [NUM_CH-1:0]             hs;        // filtered handshake
  logic [NUM_CH-1:0][CODE_W-1:0] fcode;     // full signal codes
  logic [NUM_CH-1:0][CODE_W-1:0] bcode;     // bus state codes
  logic [NUM_CH-1:0][CODE_W-1:0] prev_q;    // full signal codes of the previous cycle
  logic [NUM_CH-1:0][CODE_W-1:0] prev_f;    // prev as this cycle sees it
  logic [NUM_CH-1:0][CODE_W-1:0] prev_b;
  logic                          enabled;   // this cycle is decoded in an enabled mode
  logic [1:0]                    flt_removed;
  logic                          flt_lost;

  function automatic logic id_pass(input logic [AXI_ID_W-1:0] id, input logic en,
                                   input logic [AXI_ID_W-1:0] val, input logic [AXI_ID_W-1:0] mask);
    return !en || (((id ^ val) & mask) == '0);
  endfunction

  always_comb begin
    id_ok[CH_AW] = id_pass(e0.aw.id, idf_en_i, idf_val_i, idf_mask_i);
    id_ok[CH_W]  = 1'b1;
    id_ok[CH_B]  = id_pass(e0.bid, idf_en_i, idf_val_i, idf_mask_i);
    id_ok[CH_AR] = id_pass(e0.ar.id, idf_en_i, idf_val_i, idf_mask_i);
    id_ok[CH_R]  = id_pass(e0.rid, idf_en_i, idf_val_i, idf_mask_i);
  end

  // Address filter: the channels whose content does not pass are removed first; the channel
  // and ID filters then act as in release 1.
  logic [NUM_CH-1:0] flt_keep;  // channel content kept by the address filter
  logic [1:0]        flt_ww;    // data-ahead field of the cycle's AW handshake

  idl_bte_filt #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_filt (
    .clk_i    (gclk_i),
    .rst_ni   (rst_ni),
    .in_eff_i (flt_eff_i),
    .enabled_i(enabled),
    .clr_i    (new_mode == BMODE_OFF),
    .load_i   (sw_en),
    .restart_i(rst_ack_o),
    .valid_i  (e0.valid),
    .ready_i  (e0.ready),
    .wlast_i  (e0.wlast),
    .aw_pass_i(d_awp_q[TRK_LAT-1]),
    .ar_pass_i(d_arp_q[TRK_LAT-1]),
    .evt      (evt),
    .keep_o   (flt_keep),
    .ww_o     (flt_ww),
    .removed_o(flt_removed),
    .lost_o   (flt_lost)
  );

  assign enabled = (new_mode != BMODE_OFF) && e0.fresh;
  assign fv = enabled ? (e0.valid & chan_en_i & id_ok & flt_keep) : '0;
  assign fr = enabled ? e0.ready : '0;
  assign hs = fv & fr;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      fcode[c]  = {fv[c], fr[c]};
      bcode[c]  = {fv[c], hs[c]};
      prev_f[c] = (ctrl.sync || ctrl.mmark) ? '0 : prev_q[c];
      prev_b[c] = {prev_f[c][1], prev_f[c][1] && prev_f[c][0]};
    end
  end

  always_ff @(posedge gclk_i) begin
    if (!rst_ni) begin
      prev_q <= '0;
    end else begin
      prev_q <= fcode;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Items, marks and the recorded decision
  // ---------------------------------------------------------------------------------------
  logic [NUM_IT-1:0] items;
  logic [NUM_MK-1:0] marks;
  logic [NUM_XM-1:0] xmarks;
  logic              rec;
  logic              lvl_m;
  logic              lvl_b;

  assign lvl_m = (new_mode == BMODE_MT);
  assign lvl_b = (new_mode == BMODE_BC) || (new_mode == BMODE_BT);

  always_comb begin
    items = '0;
    if (lvl_m) begin
      items[IT_AW] = hs[CH_AW];
      items[IT_W]  = hs[CH_W] && dcap_i;
      items[IT_B]  = hs[CH_B];
      items[IT_AR] = hs[CH_AR];
      items[IT_R]  = hs[CH_R] && dcap_i;
      items[IT_RC] = hs[CH_R] && (e0.rlast || evt.rd_orphan || evt.rd_preen);
    end else if (lvl_b) begin
      items[IT_AW] = hs[CH_AW];
      items[IT_W]  = hs[CH_W];
      items[IT_B]  = hs[CH_B];
      items[IT_AR] = hs[CH_AR];
      items[IT_R]  = hs[CH_R];
    end else begin
      items[IT_AW] = fv[CH_AW];
      items[IT_W]  = fv[CH_W];
      items[IT_B]  = fv[CH_B];
      items[IT_AR] = fv[CH_AR];
      items[IT_R]  = fv[CH_R];
    end
  end

  always_comb begin
    marks             = '0;
    marks[MK_WR_UNTR] = hs[CH_AW] && evt.wr_start_valid && !evt.wr_start_tracked;
    marks[MK_RD_UNTR] = hs[CH_AR] && evt.rd_start_valid && !evt.rd_start_tracked;
    marks[MK_WR_ORPH] = hs[CH_B] && evt.wr_orphan;
    marks[MK_RD_ORPH] = hs[CH_R] && evt.rd_orphan;
  end

  always_comb begin
    xmarks              = '0;
    xmarks[XM_WR_EARLY] = hs[CH_B] && evt.wr_done_valid && evt.wr_done_early;
    xmarks[XM_WR_PRE]   = hs[CH_B] && evt.wr_preen;
    xmarks[XM_RD_PRE]   = hs[CH_R] && evt.rd_preen;
    xmarks[XM_WW+:2]    = (flt_eff_i && hs[CH_AW]) ? flt_ww : WW_NONE;
  end

  always_comb begin
    unique case (new_mode)
      BMODE_FC: rec = (|fv) || (fcode != prev_f);
      BMODE_FT: rec = (|hs) || (fcode != prev_f);
      BMODE_BC: rec = |fv;
      BMODE_BT: rec = (|hs) || (bcode != prev_b);
      BMODE_MT: rec = |items;
      default:  rec = 1'b0;
    endcase
    rec = rec && enabled;
  end

  // ---------------------------------------------------------------------------------------
  // TIME count (ungated): unrecorded cycles since the last recorded or marker cycle
  // ---------------------------------------------------------------------------------------
  logic [TIME_W-1:0] gap_q;
  logic [TIME_W-1:0] gap_inc;
  logic [TIME_W-1:0] time_v;
  logic              restart;   // SYNC or MODE in this cycle

  assign restart = ctrl.sync || ctrl.mmark;
  assign time_v = restart ? '0 : gap_q;
  assign gap_inc = (time_v == '1) ? time_v : time_v + 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (gate_en_i && rec) begin
      gap_q <= '0;
    end else begin
      gap_q <= gap_inc;
    end
  end

  // ---------------------------------------------------------------------------------------
  // C1 register (gated)
  // ---------------------------------------------------------------------------------------
  bte_cyc_t c1_d;
  logic     c1_act_d;

  always_comb begin
    c1_d.rec     = rec;
    c1_d.lvl_m   = lvl_m;
    c1_d.codes   = lvl_b ? bcode : fcode;
    c1_d.items   = rec ? items : '0;
    c1_d.marks   = marks;
    c1_d.xmarks  = xmarks;
    c1_d.time_v  = time_v;
    c1_d.dcap    = dcap_i;
    c1_d.aw_ctl  = ctl_tuple(e0.aw);
    c1_d.ar_ctl  = ctl_tuple(e0.ar);
    c1_d.awaddr  = e0.aw.addr;
    c1_d.araddr  = e0.ar.addr;
    c1_d.wdata   = e0.wdata;
    c1_d.wstrb   = e0.wstrb;
    c1_d.wlast   = e0.wlast;
    c1_d.bid     = e0.bid;
    c1_d.bresp   = e0.bresp;
    c1_d.rid     = e0.rid;
    c1_d.rdata   = e0.rdata;
    c1_d.rresp   = e0.rresp;
    c1_d.rlast   = e0.rlast;
    c1_d.rc_resp = evt.rd_done_valid ? evt.rd_done_resp : e0.rresp;
    c1_d.ctrl    = ctrl;
    c1_d.ts      = ts_i;
  end

  assign c1_act_d = rec || ctrl.sync || ctrl.mmark || ctrl.flush;

  always_ff @(posedge gclk_i) begin
    if (!rst_ni) begin
      c1_act_o     <= 1'b0;
      c1_o.rec     <= 1'b0;
      c1_o.items   <= '0;
      c1_o.ctrl    <= '0;
    end else begin
      c1_act_o     <= c1_act_d;
      c1_o.rec     <= c1_d.rec;
      c1_o.items   <= c1_d.items;
      c1_o.ctrl    <= c1_d.ctrl;
    end
  end

  always_ff @(posedge gclk_i) begin
    if (c1_act_d) begin
      c1_o.lvl_m   <= c1_d.lvl_m;
      c1_o.codes   <= c1_d.codes;
      c1_o.marks   <= c1_d.marks;
      c1_o.xmarks  <= c1_d.xmarks;
      c1_o.time_v  <= c1_d.time_v;
      c1_o.dcap    <= c1_d.dcap;
      c1_o.aw_ctl  <= c1_d.aw_ctl;
      c1_o.ar_ctl  <= c1_d.ar_ctl;
      c1_o.awaddr  <= c1_d.awaddr;
      c1_o.araddr  <= c1_d.araddr;
      c1_o.wdata   <= c1_d.wdata;
      c1_o.wstrb   <= c1_d.wstrb;
      c1_o.wlast   <= c1_d.wlast;
      c1_o.bid     <= c1_d.bid;
      c1_o.bresp   <= c1_d.bresp;
      c1_o.rid     <= c1_d.rid;
      c1_o.rdata   <= c1_d.rdata;
      c1_o.rresp   <= c1_d.rresp;
      c1_o.rlast   <= c1_d.rlast;
      c1_o.rc_resp <= c1_d.rc_resp;
      c1_o.ts      <= c1_d.ts;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------
  logic counting;  // tracker events are counted: fresh cycle in an enabled mode

  assign counting = gate_en_i && e0.fresh && (new_mode != BMODE_OFF);
  assign untracked_o = counting ? {evt.rd_start_valid && !evt.rd_start_tracked,
                                   evt.wr_start_valid && !evt.wr_start_tracked} : '0;
  assign orphans_o = counting ? {evt.rd_orphan, evt.wr_orphan} : '0;
  assign preens_o = counting ? {evt.rd_preen, evt.wr_preen} : '0;
  assign early_b_o = counting && evt.wr_done_valid && evt.wr_done_early;
  assign flt_removed_o = counting ? flt_removed : '0;
  assign flt_lost_o = gate_en_i && flt_lost;
  assign cur_mode_o = cur_q;
  assign pending_o = chg_pend;
  assign forced_o = forced;
  assign cap_en_o = (req_mode_i != BMODE_OFF) || (cur_q != BMODE_OFF);
  assign fl_reg_pend_o = fl_reg_q;
  assign fl_reg_take_o = fl_take && fl_reg_q;
  assign busy_o = cap_act || (|d_act_q) || c1_act_o || fl_if_q || fl_reg_q || rst_req_i ||
                  (req_mode_i != cur_q);

  // The tracker's other fields (done payload, bytes, latency, occupancy) serve the
  // performance monitor; the bus encoder takes only what its records carry.
  logic unused_evt;
  assign unused_evt = ^{evt.rd_done_txn, evt.rd_done_bytes, evt.rd_done_lat, evt.rd_occ,
                        evt.wr_done_txn, evt.wr_done_bytes,
                        evt.wr_done_resp, evt.wr_done_lat, evt.wr_occ, evt.rd_start_txn,
                        evt.wr_start_txn};

endmodule
