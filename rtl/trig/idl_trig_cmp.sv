// idl_trig_cmp: one comparator slice of the trigger unit, in the clock domain of its source.
// Function: the run enable is sel_i through idl_sync_2ff (SYNC_EN = 1, core slice) or
//   sel_i registered once (SYNC_EN = 0, system slice). Stage 1 registers each lane's valid
//   ANDed with the run enable; the lane values are registered at the same edge outside the
//   slice, in an idl_trig_in_reg shared by the slices of one source, whose gate run_en_o
//   holds open. Stage 2 compares each valid lane against the quasi-static configuration
//   (doc/trig.rst, match modes), registers the OR of the lane hits as hit_o and adds each
//   lane's hit to its 4-bit hit count (modulo 16). Stages 1 and 2 run on a gated clock that
//   is open in reset, while the run enable is set and while the pipeline holds a lane or a hit.
// Latency: lane pins sampled at edge 0, hit_o and the counts change at edge 1 (two source
//   cycles); the run enable follows sel_i after 2 to 3 cycles (SYNC_EN) or 1.
// Handshakes: none. cfg_i is quasi-static: it must not change while active_o is high or
//   sel_i is high (idl_trig_regs locks it), and it changes at least two cycles before the
//   run enable rises. in_value_i must hold, after every edge at which lane_valid_i[l] and
//   run_en_o are high, the value of lane l at that edge (the shared input register).
// active_o: registered; high while the run enable is set, the pipeline holds a lane or a
//   hit, and CMP_TAIL cycles after the last hit, so it covers the Gray crossing of the last
//   count (doc/trig.rst, Crossings).
module idl_trig_cmp
  import idl_pkg::*;
  import idl_trig_pkg::*;
#(
  parameter int unsigned LANES   = 2,  // lanes compared per cycle
  parameter bit          SYNC_EN = 1   // sel_i comes from another clock domain
) (
  // clock and reset (source domain)
  input  logic                              clk_i,         // free-running source clock
  input  logic                              rst_ni,        // synchronous reset, active low
  input  logic                              scan_en_i,     // DFT: clock gate open
  // control (sel_i from the system domain, cfg_i quasi-static)
  input  logic                              sel_i,         // slice selected and enabled
  input  cmp_cfg_t                          cfg_i,         // mode, A, B
  // lanes (source domain)
  input  logic [LANES-1:0]                  lane_valid_i,  // lane holds a value to compare
  input  logic [LANES-1:0][CMP_W-1:0]       in_value_i,    // lane values, registered
  // results (source domain)
  output logic                              run_en_o,      // run enable: input register on
  output logic                              hit_o,         // pulse: at least one lane hit
  output logic [LANES-1:0][HCNT_W-1:0]      hcnt_o,        // hit count per lane, modulo 16
  output logic                              active_o       // running or draining
);

  logic                         run_en;       // run enable (free clock)
  logic                         gclk;         // gated slice clock
  logic                         gate_en;      // clock-gate enable
  logic [LANES-1:0]             in_vld_q;     // stage 1: lane valid
  logic [LANES-1:0]             lane_hit;     // stage 2 compare result
  logic                         hit_q;
  logic [LANES-1:0][HCNT_W-1:0] hcnt_q;
  logic [LANES-1:0][HCNT_W-1:0] hcnt_d;
  logic [CMP_TAIL-1:0]          tail_q;       // hit_q delayed, for the active flag
  logic                         active_q;
  logic                         active_d;

  if (LANES < 1 || LANES > 2) begin : g_param_check_lanes
    $error("idl_trig_cmp: LANES must be 1 or 2");
  end

  // ---- run enable ----------------------------------------------------------------------
  if (SYNC_EN) begin : g_sync_en
    idl_sync_2ff #(
      .W        (1),
      .RESET_VAL(1'b0)
    ) u_sync_sel (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sel_i),
      .q_o   (run_en)
    );
  end else begin : g_reg_en
    logic run_en_q;
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        run_en_q <= 1'b0;
      end else begin
        run_en_q <= sel_i;
      end
    end
    assign run_en = run_en_q;
  end

  // ---- clock gate: open while running or while the pipeline drains -------------------
  assign gate_en = !rst_ni || run_en || (|in_vld_q) || hit_q;

  idl_clk_gate u_clk_gate (
    .clk_i    (clk_i),
    .en_i     (gate_en),
    .scan_en_i(scan_en_i),
    .clk_o    (gclk)
  );

  // ---- stage 1: lane valid (the values are in the shared input register) ---------------
  always_ff @(posedge gclk) begin
    if (!rst_ni) begin
      in_vld_q <= '0;
    end else begin
      in_vld_q <= lane_valid_i & {LANES{run_en}};
    end
  end

  // ---- stage 2: compare ------------------------------------------------------------------
  // Two magnitude compares and two equalities per lane; the mode selects one result.
  for (genvar l = 0; l < LANES; l++) begin : g_cmp
    logic lt_a;     // x < A
    logic eq_a;     // x == A
    logic gt_b;     // x > B
    logic mask_eq;  // (x & B) == (A & B)
    logic match;

    assign lt_a    = in_value_i[l] < cfg_i.a;
    assign eq_a    = in_value_i[l] == cfg_i.a;
    assign gt_b    = in_value_i[l] > cfg_i.b;
    assign mask_eq = ((in_value_i[l] ^ cfg_i.a) & cfg_i.b) == '0;

    always_comb begin
      unique case (cfg_i.mode)
        CMODE_MASK: match = mask_eq;
        CMODE_IN:   match = !lt_a && !gt_b;
        CMODE_OUT:  match = lt_a || gt_b;
        CMODE_GT:   match = !lt_a && !eq_a;
        CMODE_LT:   match = lt_a;
        default:    match = 1'b0;
      endcase
    end

    assign lane_hit[l] = in_vld_q[l] && match;
  end

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      hcnt_d[l] = hcnt_q[l] + HCNT_W'(lane_hit[l]);
    end
  end

  always_ff @(posedge gclk) begin
    if (!rst_ni) begin
      hit_q  <= 1'b0;
      hcnt_q <= '0;
    end else begin
      hit_q  <= |lane_hit;
      hcnt_q <= hcnt_d;
    end
  end

  // ---- active flag (free clock, crosses to the system domain) --------------------------
  assign active_d = run_en || (|in_vld_q) || hit_q || (|tail_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tail_q   <= '0;
      active_q <= 1'b0;
    end else begin
      tail_q   <= {tail_q[CMP_TAIL-2:0], hit_q};
      active_q <= active_d;
    end
  end

  assign run_en_o = run_en;
  assign hit_o    = hit_q;
  assign hcnt_o   = hcnt_q;
  assign active_o = active_q;

endmodule
