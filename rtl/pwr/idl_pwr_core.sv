// idl_pwr_core: core-domain always-on slice of the power and clock controller for one core
//   (doc/pwr.rst, Isolation and Clock-gate map). One clock: core_clk_i.
// Function: takes the trace domain's isolation and gate requests and the source gating policy
//   into the core domain; isolates the core's retirement valid bits (rt_valid_o) and its
//   halted level (halted_iso_o, the wake source) and closes the core root gate.
// Latency: a request takes effect 2 to 3 core edges after it changes in the trace domain
//   (idl_sync_2ff); the isolation itself is combinational on the synchronized requests. The
//   returned gate request rises one core edge after the gate closes and falls only once the
//   reopened gate has passed OPEN_EDGES core edges, which the core's timestamp receiver needs
//   to show a fresh count (doc/pwr.rst, Core quiesce, Exit).
// Handshakes: the synchronized requests (iso_core_o, iso_sys_o) and the gate state
//   (gate_off_o) are returned to the trace domain, which synchronizes them back: a returned
//   level means that the core domain applies it.
// Crossings: iso_core_i, iso_sys_i, gate_off_i (trace registers) and cg_en_i (frame 7) enter
//   one idl_sync_2ff at this module's port; every output that reaches a synchronizer is a
//   register (halted_iso_o feeds only the clockless wake OR).
// State: the registered halted level, the returned gate level and its open-edge counter.
module idl_pwr_core
  import idl_pwr_pkg::*;
#(
  parameter int unsigned RETIRE_WIDTH = 2  // slots
) (
  // clock and reset (core always-on), DFT
  input  logic                    core_clk_i,    // core clock
  input  logic                    core_rst_ni,   // core domain reset
  input  logic                    scan_en_i,     // DFT: gate open
  output logic                    core_gclk_o,   // core root-gated clock
  // requests from the trace domain (registers there, async here)
  input  logic                    iso_core_i,    // isolation of this core
  input  logic                    iso_sys_i,     // isolation of every core
  input  logic                    gate_off_i,    // root gate request
  input  logic                    cg_en_i,       // PWR_CTRL.SRC_CG_EN (frame 7)
  // requests as applied (synchronizer registers), back to the trace domain
  output logic                    iso_core_o,    // iso_core_i synchronized
  output logic                    iso_sys_o,     // iso_sys_i synchronized
  output logic                    gate_off_o,    // gate closed or not yet open OPEN_EDGES edges
  // core inputs and their isolated copies
  input  logic [RETIRE_WIDTH-1:0] rt_valid_i,    // retirement slot valid
  output logic [RETIRE_WIDTH-1:0] rt_valid_o,    // isolated
  input  logic                    rc_halted_i,   // core halted
  output logic                    halted_iso_o,  // rc_halted_i, 0 while the core is isolated
  output logic                    halted_reg_o,  // halted_iso_o registered, for a synchronizer
  // policy of the instruction encoder's own gate
  output logic                    cg_force_o     // keep the encoder's gate open
);

  if (RETIRE_WIDTH < 1 || RETIRE_WIDTH > 2) begin : g_check_retire
    $error("idl_pwr_core: RETIRE_WIDTH must be 1 or 2");
  end

  // Edges of the reopened root gate before the gate request is returned low: idl_ts_sync's
  // two synchronizer flops and two conversion registers, and its hold after a jump-flag change
  // that it sees only once the gate reopened (a load or step while the gate was closed).
  localparam int unsigned OPEN_EDGES = idl_pkg::TS_OPEN_EDGES;
  localparam int unsigned OPEN_W = $clog2(OPEN_EDGES);

  logic              cg_en_c;     // PWR_CTRL.SRC_CG_EN in the core domain
  logic              gate_s;      // gate request synchronized: the root gate's stop
  logic              iso;         // either isolation applied
  logic              halted_q;    // halted_iso_o, registered
  logic              gate_ret_q;  // gate request as returned: closed, or not yet open enough
  logic [OPEN_W-1:0] open_cnt_q;  // edges the reopened gate has passed, less one

  idl_sync_2ff #(
    .W        (4),
    .RESET_VAL({CTRL_RESET[CTRL_SRC_CG_EN], 3'b0})
  ) u_sync_t2c (
    .clk_i (core_clk_i),
    .rst_ni(core_rst_ni),
    .d_i   ({cg_en_i, gate_off_i, iso_sys_i, iso_core_i}),
    .q_o   ({cg_en_c, gate_s, iso_sys_o, iso_core_o})
  );

  // The run control needs no isolation: it runs on core_gclk_o, which is closed while the
  // core is quiesced, so it samples nothing from the core then.
  assign iso          = iso_core_o || iso_sys_o;
  assign rt_valid_o   = rt_valid_i & ~{RETIRE_WIDTH{iso}};
  assign halted_iso_o = rc_halted_i && !iso_core_o;
  assign cg_force_o   = !cg_en_c;

  always_ff @(posedge core_clk_i) begin
    if (!core_rst_ni) begin
      halted_q <= 1'b0;
    end else begin
      halted_q <= halted_iso_o;
    end
  end

  assign halted_reg_o = halted_q;

  // The returned level rises at the edge after the gate closed and falls at the edge that is
  // the gate's OPEN_EDGES-th edge since it reopened: the core may retire at the first core edge
  // after QACCEPTn rises, which the trace domain raises only once it has seen this level low,
  // so by then the timestamp receiver has sampled the running count through the open gate.
  always_ff @(posedge core_clk_i) begin
    if (!core_rst_ni) begin
      gate_ret_q <= 1'b0;
      open_cnt_q <= '0;
    end else if (gate_s) begin
      gate_ret_q <= 1'b1;
      open_cnt_q <= '0;
    end else if (gate_ret_q) begin
      if (open_cnt_q == OPEN_W'(OPEN_EDGES - 1)) begin
        gate_ret_q <= 1'b0;
        open_cnt_q <= '0;
      end else begin
        open_cnt_q <= open_cnt_q + OPEN_W'(1);
      end
    end
  end

  assign gate_off_o = gate_ret_q;

  idl_pwr_rgate u_cg_core (
    .clk_i    (core_clk_i),
    .rst_ni   (core_rst_ni),
    .scan_en_i(scan_en_i),
    .stop_i   (gate_s),
    .clk_o    (core_gclk_o)
  );

endmodule
