// idl_trig: trigger unit: eight comparators, four counters, a four-state sequencer and the
//   trigger output (doc/trig.rst). Frame 5, counters and sequencer in the system domain.
// Function: per comparator one idl_trig_cmp slice in each core domain (retirement slots,
//   both lanes) and one in the system domain (the tap channel SRC/IDX selects). The lane
//   values are registered once per core domain and, with TAP_REG, once per tap field (else
//   once per system slice) in idl_trig_in_reg, gated while a slice it feeds runs. The select
//   of a core slice is registered in the system domain and synchronized in the slice; its
//   per-lane hit counts cross back through idl_sync_gray and its active flag through
//   idl_sync_2ff. The system side adds the count deltas and the system slice's hit into one
//   hit total per comparator and cycle, which idl_trig_seq turns into events. The trigger
//   pulse reaches the on-chip sink through idl_sync_pulse, with a pending flag while busy.
//   The SoC's non-invasive debug enable, synchronized in each slice's domain, masks the
//   lanes: with it low no slice matches (doc/auth.rst).
// Latency: doc/trig.rst (Latency): core slot to cmp_hit_core_o 2 core cycles; tap handshake
//   to cmp_hit_sys_o 2 system cycles and to trig_o 4; core slot to trig_o 3 core cycles plus
//   5 to 6 system cycles; trig_o to sink_trig_o 3 to 4 trace cycles.
// Handshakes: regs is the frame-5 device; every other input and output is a level or a
//   one-cycle pulse in the domain named at the port. Comparator configuration reaches the
//   core slices as quasi-static signals (locked while used, doc/trig.rst).
module idl_trig
  import idl_pkg::*;
  import idl_trig_pkg::*;
#(
  parameter int unsigned  NUM_CORES    = 4,               // cores, 1 to 4
  parameter int unsigned  RETIRE_WIDTH = 2,               // retirement slots per core, 1 or 2
  parameter int unsigned  NUM_TAPS     = 4,               // AXI taps, 1 to 4
  localparam int unsigned NC           = NUM_CORES,
  localparam int unsigned RW           = RETIRE_WIDTH,
  localparam int unsigned NT           = NUM_TAPS,
  localparam int unsigned ITYPE_W      = $bits(itype_e),  // retirement instruction type
  // Tap fields registered once per tap when that needs fewer flip-flops than one register
  // per system slice (doc/trig.rst, Input registers).
  localparam bit          TAP_REG      = NT * (2 * AXI_ADDR_W + 2 * AXI_DATA_W) < NUM_CMP * CMP_W
) (
  // system domain: clock, reset, DFT
  input  logic                               sys_clk_i,       // system clock
  input  logic                               sys_rst_ni,      // synchronous reset
  input  logic                               scan_en_i,       // DFT: clock gates open
  // register frame 5 (system domain)
  idl_reg_if.dev                             regs,            // AW = FRAME_OFS_W
  // core domains: clocks, resets, retirement pins
  input  logic [NC-1:0]                      core_clk_i,      // core clock per core
  input  logic [NC-1:0]                      core_rst_ni,     // core synchronous reset
  input  logic [NC-1:0][RW-1:0]              rt_valid_i,      // slot valid
  input  logic [NC-1:0][RW-1:0][PC_W-1:0]    rt_pc_i,         // pc or epc
  input  logic [NC-1:0][RW-1:0][ITYPE_W-1:0] rt_itype_i,      // instruction type
  // AXI tap pins (system domain)
  input  logic [NT-1:0]                      tap_arvalid_i,   // read address valid
  input  logic [NT-1:0]                      tap_arready_i,   // read address ready
  input  logic [NT-1:0][AXI_ADDR_W-1:0]      tap_araddr_i,    // read address
  input  logic [NT-1:0]                      tap_awvalid_i,   // write address valid
  input  logic [NT-1:0]                      tap_awready_i,   // write address ready
  input  logic [NT-1:0][AXI_ADDR_W-1:0]      tap_awaddr_i,    // write address
  input  logic [NT-1:0]                      tap_rvalid_i,    // read data valid
  input  logic [NT-1:0]                      tap_rready_i,    // read data ready
  input  logic [NT-1:0][AXI_DATA_W-1:0]      tap_rdata_i,     // read data
  input  logic [NT-1:0]                      tap_wvalid_i,    // write data valid
  input  logic [NT-1:0]                      tap_wready_i,    // write data ready
  input  logic [NT-1:0][AXI_DATA_W-1:0]      tap_wdata_i,     // write data
  // SoC non-invasive debug enable (asynchronous, doc/auth.rst): 0 stops every slice's match
  input  logic                               niden_i,         // auth_niden_i
  // event inputs (system domain, one-cycle pulses)
  input  logic [NUM_CTI_CH-1:0]              ext_trig_i,      // cross-trigger channels
  input  logic [NT*MON_PER_TAP-1:0]          mon_evt_i,       // monitor events, 4 j + w
  // comparator hit pulses for the cross-trigger matrix
  output logic [NC-1:0][NUM_CMP-1:0]         cmp_hit_core_o,  // core i domain
  output logic [NUM_CMP-1:0]                 cmp_hit_sys_o,   // system domain
  // trigger and sequencer outputs (system domain)
  output logic                               trig_o,          // pulse: trigger fired
  output logic [7:0]                         trig_cause_o,    // PKT_TRIGGER byte
  output logic                               seq_chg_o,       // pulse: state change or arm
  output logic [7:0]                         seq_byte_o,      // PKT_SEQ byte
  output logic [TSTATE_W-1:0]                state_o,         // {triggered, armed, state}
  // on-chip sink trigger (trace domain)
  input  logic                               trace_clk_i,     // trace clock
  input  logic                               trace_rst_ni,    // trace synchronous reset
  output logic                               sink_trig_o      // pulse: trigger
);

  // ---- parameter checks ----------------------------------------------------------------
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : g_check_cores
    $error("idl_trig: NUM_CORES must be 1 to 4");
  end
  if (RETIRE_WIDTH < 1 || RETIRE_WIDTH > 2) begin : g_check_retire
    $error("idl_trig: RETIRE_WIDTH must be 1 or 2");
  end
  if (NUM_TAPS < 1 || NUM_TAPS > MAX_TAPS) begin : g_check_taps
    $error("idl_trig: NUM_TAPS must be 1 to 4");
  end
  if (PC_W != CMP_W || AXI_ADDR_W > CMP_W || AXI_DATA_W > CMP_W) begin : g_check_widths
    $error("idl_trig: a compared value must fit CMP_W, and a pc be CMP_W wide");
  end
  if (NC * RW * ((1 << HCNT_W) - 1) + 1 >= (1 << HSUM_W)) begin : g_check_hsum
    $error("idl_trig: HSUM_W cannot carry one cycle's hits");
  end

  // ---- registers -----------------------------------------------------------------------
  logic [NUM_CMP-1:0]              cmp_en;
  cmp_src_e [NUM_CMP-1:0]          cmp_src;
  logic [NUM_CMP-1:0][CIDX_W-1:0]  cmp_idx;
  cmp_cfg_t [NUM_CMP-1:0]          cmp_cfg;
  logic [NUM_CMP-1:0]              cmp_active;
  logic [NUM_CMP-1:0][HSUM_W-1:0]  hits;        // hit totals this cycle
  logic [NUM_CMP-1:0][HSUM_W-1:0]  hits_ev;     // hit totals of the event stage
  trig_cfg_t                       trig_cfg;
  logic                            arm;
  seq_trans_t [NUM_SEQ-1:0]        seq_trans;
  cnt_cfg_t [NUM_CNT-1:0]          cnt_cfg;
  logic                            armed;
  logic                            triggered;
  logic [SEQ_W-1:0]                state;
  logic                            cause_seq;
  logic                            cause_evt;
  logic [NUM_CNT-1:0][CNT_W-1:0]   cnt_value;

  idl_trig_regs u_regs (
    .clk_i       (sys_clk_i),
    .rst_ni      (sys_rst_ni),
    .reg_req_i   (regs.req),
    .reg_we_i    (regs.we),
    .reg_addr_i  (regs.addr),
    .reg_wdata_i (regs.wdata),
    .reg_wstrb_i (regs.wstrb),
    .reg_ack_o   (regs.ack),
    .reg_rdata_o (regs.rdata),
    .reg_err_o   (regs.err),
    .cmp_en_o    (cmp_en),
    .cmp_src_o   (cmp_src),
    .cmp_idx_o   (cmp_idx),
    .cmp_cfg_o   (cmp_cfg),
    .cmp_active_i(cmp_active),
    .cmp_hits_i  (hits_ev),
    .trig_cfg_o  (trig_cfg),
    .arm_o       (arm),
    .seq_trans_o (seq_trans),
    .cnt_cfg_o   (cnt_cfg),
    .armed_i     (armed),
    .triggered_i (triggered),
    .state_i     (state),
    .cause_seq_i (cause_seq),
    .cause_evt_i (cause_evt),
    .trig_i      (trig_o),
    .cnt_value_i (cnt_value)
  );

  // ---- slice selects (system domain) -----------------------------------------------------
  // A core slice's select crosses into its core domain, so it leaves a register.
  logic [NC-1:0][NUM_CMP-1:0] sel_core_q;
  logic [NC-1:0][NUM_CMP-1:0] sel_core_d;
  logic [NUM_CMP-1:0]         sel_sys;      // registered inside the system slice

  always_comb begin
    for (int unsigned k = 0; k < NUM_CMP; k++) begin
      for (int unsigned i = 0; i < NC; i++) begin
        sel_core_d[i][k] = cmp_en[k] && (cmp_src[k] == CSRC_PC) && (32'(cmp_idx[k]) == i);
      end
      unique case (cmp_src[k])
        CSRC_AR, CSRC_AW, CSRC_R, CSRC_W: sel_sys[k] = cmp_en[k] && (32'(cmp_idx[k]) < NT);
        default:                          sel_sys[k] = 1'b0;
      endcase
    end
  end

  always_ff @(posedge sys_clk_i) begin
    if (!sys_rst_ni) begin
      sel_core_q <= '0;
    end else begin
      sel_core_q <= sel_core_d;
    end
  end

  // ---- core-domain slices and their crossings ------------------------------------------
  logic [NC-1:0][NUM_CMP-1:0][RW-1:0][HCNT_W-1:0] hcnt_sys;    // counts, system domain
  logic [NC-1:0][NUM_CMP-1:0][RW-1:0][HCNT_W-1:0] hcnt_prev_q; // previous samples
  logic [NC-1:0][NUM_CMP-1:0]                     core_active; // synchronized flags

  for (genvar i = 0; i < NC; i++) begin : g_core
    logic [RW-1:0]            lane_valid;  // retired instruction (not a trap slot)
    logic [RW-1:0][PC_W-1:0]  in_pc;       // slots' pcs, registered once for all slices
    logic [NUM_CMP-1:0]       run_en;      // slices' run enables (core clock)
    logic                     niden_core;  // non-invasive debug enable in core domain i

    // With the enable low no lane is valid: nothing matches, nothing is counted.
    idl_sync_2ff #(
      .W        (1),
      .RESET_VAL(1'b1)
    ) u_sync_niden (
      .clk_i (core_clk_i[i]),
      .rst_ni(core_rst_ni[i]),
      .d_i   (niden_i),
      .q_o   (niden_core)
    );

    always_comb begin
      for (int unsigned s = 0; s < RW; s++) begin
        lane_valid[s] = niden_core && rt_valid_i[i][s]
                        && (itype_e'(rt_itype_i[i][s]) != ITYPE_EXC)
                        && (itype_e'(rt_itype_i[i][s]) != ITYPE_INT);
      end
    end

    // One register of the slots for the eight slices of this core, on a gate open while any
    // of them runs: a slice sees a valid lane only at an edge at which its own run enable,
    // and so this gate, was on.
    idl_trig_in_reg #(
      .LANES(RW),
      .W    (PC_W)
    ) u_in_reg (
      .clk_i    (core_clk_i[i]),
      .scan_en_i(scan_en_i),
      .en_i     (|run_en),
      .valid_i  (lane_valid),
      .value_i  (rt_pc_i[i]),
      .value_o  (in_pc)
    );

    for (genvar k = 0; k < NUM_CMP; k++) begin : g_cmp
      logic [RW-1:0][HCNT_W-1:0] hcnt;
      logic                      active;

      idl_trig_cmp #(
        .LANES  (RW),
        .SYNC_EN(1'b1)
      ) u_cmp (
        .clk_i       (core_clk_i[i]),
        .rst_ni      (core_rst_ni[i]),
        .scan_en_i   (scan_en_i),
        .sel_i       (sel_core_q[i][k]),
        .cfg_i       (cmp_cfg[k]),
        .lane_valid_i(lane_valid),
        .in_value_i  (in_pc),
        .run_en_o    (run_en[k]),
        .hit_o       (cmp_hit_core_o[i][k]),
        .hcnt_o      (hcnt),
        .active_o    (active)
      );

      for (genvar s = 0; s < RW; s++) begin : g_lane
        idl_sync_gray #(
          .W(HCNT_W)
        ) u_sync_hcnt (
          .src_clk_i (core_clk_i[i]),
          .src_rst_ni(core_rst_ni[i]),
          .src_bin_i (hcnt[s]),
          .dst_clk_i (sys_clk_i),
          .dst_rst_ni(sys_rst_ni),
          .dst_bin_o (hcnt_sys[i][k][s])
        );
      end

      idl_sync_2ff #(
        .W        (1),
        .RESET_VAL(1'b0)
      ) u_sync_active (
        .clk_i (sys_clk_i),
        .rst_ni(sys_rst_ni),
        .d_i   (active),
        .q_o   (core_active[i][k])
      );
    end
  end

  always_ff @(posedge sys_clk_i) begin
    if (!sys_rst_ni) begin
      hcnt_prev_q <= '0;
    end else begin
      hcnt_prev_q <= hcnt_sys;
    end
  end

  // ---- system-domain input registers and slices ----------------------------------------
  // The tap values the slices compare are registered once, on gates open only while a slice
  // that compares them runs. With few taps each tap's four compared fields are registered
  // (TAP_REG, the smallest configuration: 4 NT fields of 40 or 64 bits) and each slice
  // selects its field behind the register; with more taps that would take more flip-flops
  // than one 64-bit register per slice, so each slice's selected field is registered
  // instead (main configuration). A slice's lane valid is selected from the handshakes at
  // the pins and registered in the slice in both cases.
  logic [NUM_CMP-1:0]                       sys_run;  // system slices' run enables
  logic [NT-1:0][NUM_TAP_CH-1:0]            tap_hs;   // handshake of each tap channel
  logic [NT-1:0][NUM_TAP_CH-1:0][CMP_W-1:0] tap_val;  // its field at the pins, zero-extended
  logic [NT-1:0][NUM_TAP_CH-1:0][CMP_W-1:0] fld_val;  // the field the slices select from

  always_comb begin
    for (int unsigned t = 0; t < NT; t++) begin
      tap_hs[t][TCH_AR]  = tap_arvalid_i[t] && tap_arready_i[t];
      tap_hs[t][TCH_AW]  = tap_awvalid_i[t] && tap_awready_i[t];
      tap_hs[t][TCH_R]   = tap_rvalid_i[t] && tap_rready_i[t];
      tap_hs[t][TCH_W]   = tap_wvalid_i[t] && tap_wready_i[t];
      tap_val[t][TCH_AR] = CMP_W'(tap_araddr_i[t]);
      tap_val[t][TCH_AW] = CMP_W'(tap_awaddr_i[t]);
      tap_val[t][TCH_R]  = CMP_W'(tap_rdata_i[t]);
      tap_val[t][TCH_W]  = CMP_W'(tap_wdata_i[t]);
    end
  end

  if (TAP_REG) begin : g_tap_reg
    for (genvar t = 0; t < NT; t++) begin : g_tap
      for (genvar ch = 0; ch < NUM_TAP_CH; ch++) begin : g_ch
        localparam int unsigned FW = tap_ch_w(ch);  // field width: address or data
        logic          fld_run;  // a slice comparing this field runs
        logic [FW-1:0] fld_q;

        always_comb begin
          fld_run = 1'b0;
          for (int unsigned k = 0; k < NUM_CMP; k++) begin
            if (sys_run[k] && (32'(cmp_idx[k]) == t) && (tap_ch(cmp_src[k]) == ch)) begin
              fld_run = 1'b1;
            end
          end
        end

        idl_trig_in_reg #(
          .LANES(1),
          .W    (FW)
        ) u_in_reg (
          .clk_i    (sys_clk_i),
          .scan_en_i(scan_en_i),
          .en_i     (fld_run),
          .valid_i  (tap_hs[t][ch]),
          .value_i  (tap_val[t][ch][FW-1:0]),
          .value_o  (fld_q)
        );

        assign fld_val[t][ch] = CMP_W'(fld_q);
      end
    end
  end else begin : g_tap_pins
    assign fld_val = tap_val;
  end

  logic [NUM_CMP-1:0] sys_active;
  logic               niden_sys;  // non-invasive debug enable in the system domain

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b1)
  ) u_sync_niden_sys (
    .clk_i (sys_clk_i),
    .rst_ni(sys_rst_ni),
    .d_i   (niden_i),
    .q_o   (niden_sys)
  );

  for (genvar k = 0; k < NUM_CMP; k++) begin : g_sys
    logic                   lane_valid;
    logic [CMP_W-1:0]       lane_value;  // selected field: registered (TAP_REG) or pins
    logic [CMP_W-1:0]       in_value;    // registered value the slice compares
    logic                   unused_hcnt;
    logic [0:0][HCNT_W-1:0] hcnt;

    // Channel select from quasi-static configuration (same domain); an index at or above
    // NUM_TAPS or a source that is no tap channel is never selected (sel_sys is low), so the
    // select only has to stay in range here.
    always_comb begin
      lane_valid = 1'b0;
      lane_value = '0;
      for (int unsigned t = 0; t < NT; t++) begin
        for (int unsigned ch = 0; ch < NUM_TAP_CH; ch++) begin
          if ((32'(cmp_idx[k]) == t) && (tap_ch(cmp_src[k]) == ch)) begin
            lane_valid = tap_hs[t][ch];
            lane_value = fld_val[t][ch];
          end
        end
      end
    end

    if (TAP_REG) begin : g_in_shared
      assign in_value = lane_value;
    end else begin : g_in_own
      idl_trig_in_reg #(
        .LANES(1),
        .W    (CMP_W)
      ) u_in_reg (
        .clk_i    (sys_clk_i),
        .scan_en_i(scan_en_i),
        .en_i     (sys_run[k]),
        .valid_i  (lane_valid),
        .value_i  (lane_value),
        .value_o  (in_value)
      );
    end

    idl_trig_cmp #(
      .LANES  (1),
      .SYNC_EN(1'b0)
    ) u_cmp (
      .clk_i       (sys_clk_i),
      .rst_ni      (sys_rst_ni),
      .scan_en_i   (scan_en_i),
      .sel_i       (sel_sys[k]),
      .cfg_i       (cmp_cfg[k]),
      .lane_valid_i(lane_valid && niden_sys),
      .in_value_i  (in_value),
      .run_en_o    (sys_run[k]),
      .hit_o       (cmp_hit_sys_o[k]),
      .hcnt_o      (hcnt),
      .active_o    (sys_active[k])
    );

    // The system slice's hit register is its contribution; its count is not needed.
    assign unused_hcnt = ^hcnt;
  end

  // ---- hit totals and comparator status ------------------------------------------------
  // The delta of a lane is taken modulo 16 in its own 4-bit variable before it is widened:
  // inside a wider expression the subtraction would not wrap.
  logic [NC-1:0][NUM_CMP-1:0][RW-1:0][HCNT_W-1:0] hcnt_delta;

  always_comb begin
    for (int unsigned k = 0; k < NUM_CMP; k++) begin
      for (int unsigned i = 0; i < NC; i++) begin
        for (int unsigned s = 0; s < RW; s++) begin
          hcnt_delta[i][k][s] = hcnt_sys[i][k][s] - hcnt_prev_q[i][k][s];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NUM_CMP; k++) begin
      hits[k]       = HSUM_W'(cmp_hit_sys_o[k]);
      cmp_active[k] = sys_active[k];
      for (int unsigned i = 0; i < NC; i++) begin
        cmp_active[k] = cmp_active[k] || core_active[i][k];
        for (int unsigned s = 0; s < RW; s++) begin
          hits[k] = hits[k] + HSUM_W'(hcnt_delta[i][k][s]);
        end
      end
    end
  end

  // ---- counters, sequencer, trigger ----------------------------------------------------
  idl_trig_seq #(
    .NUM_TAPS(NT)
  ) u_seq (
    .clk_i       (sys_clk_i),
    .rst_ni      (sys_rst_ni),
    .hits_i      (hits),
    .ext_trig_i  (ext_trig_i),
    .mon_evt_i   (mon_evt_i),
    .trig_cfg_i  (trig_cfg),
    .arm_i       (arm),
    .seq_trans_i (seq_trans),
    .cnt_cfg_i   (cnt_cfg),
    .hits_o      (hits_ev),
    .armed_o     (armed),
    .triggered_o (triggered),
    .state_o     (state),
    .cause_seq_o (cause_seq),
    .cause_evt_o (cause_evt),
    .cnt_value_o (cnt_value),
    .trig_o      (trig_o),
    .trig_byte_o (trig_cause_o),
    .seq_chg_o   (seq_chg_o),
    .seq_byte_o  (seq_byte_o)
  );

  assign state_o = {triggered, armed, state};

  // ---- trigger into the trace domain (on-chip sink) ------------------------------------
  // A trigger while the pulse synchronizer is busy waits in sink_pend_q (later ones merge).
  logic sink_busy;
  logic sink_pend_q;
  logic sink_send;

  assign sink_send = (trig_o || sink_pend_q) && !sink_busy;

  always_ff @(posedge sys_clk_i) begin
    if (!sys_rst_ni) begin
      sink_pend_q <= 1'b0;
    end else begin
      sink_pend_q <= (trig_o || sink_pend_q) && sink_busy;
    end
  end

  idl_sync_pulse u_sync_sink_trig (
    .src_clk_i  (sys_clk_i),
    .src_rst_ni (sys_rst_ni),
    .src_pulse_i(sink_send),
    .src_busy_o (sink_busy),
    .dst_clk_i  (trace_clk_i),
    .dst_rst_ni (trace_rst_ni),
    .dst_pulse_o(sink_trig_o)
  );

endmodule
