// idl_pwr_core_chk: bound checker of idl_pwr_core, the core-domain slice of the power and
//   clock controller (doc/pwr.rst, Isolation and Assertions).
// Checks: while either isolation is applied no retirement valid bit reaches the encoder, and
//   without it every bit passes unchanged; the halted wake source is 0 under the core's own
//   isolation, and the synchronizer's copy of it is that source one cycle later (a register,
//   so no gate output enters the trace domain's synchronizer); the root gate closes only on a
//   core whose retirement is isolated (the trace domain asks for the gate only once the
//   isolation came back); the returned gate level is high in every cycle after one in which
//   the gate was asked closed, and falls only at the TS_OPEN_EDGES-th (idl_pkg, 20) edge that
//   the reopened gate passed (doc/pwr.rst, Core quiesce, Exit), which the timestamp receiver
//   needs (TS_SYNC_EDGES 4 for its flops and conversion registers, TS_JUMP_HOLD 16 for its
//   hold after a jump-flag change seen only then): not before, and low once the gate passed
//   that many edges in a row. The gate itself is checked by idl_clk_gate_chk.
module idl_pwr_core_chk #(
  parameter  int unsigned RETIRE_WIDTH = 2,  // slots
  localparam int unsigned OPEN_EDGES   = idl_pkg::TS_OPEN_EDGES,  // open edges before the return
  localparam int unsigned OPEN_CW      = $clog2(OPEN_EDGES + 1)
) (
  input logic                    core_clk_i,    // core clock
  input logic                    core_rst_ni,   // core domain reset
  input logic                    iso_core_o,    // core isolation applied
  input logic                    iso_sys_o,     // subsystem isolation applied
  input logic                    gate_s,        // gate request synchronized (the gate's stop)
  input logic                    gate_off_o,    // gate state as returned
  input logic [RETIRE_WIDTH-1:0] rt_valid_i,    // slots from the core
  input logic [RETIRE_WIDTH-1:0] rt_valid_o,    // slots to the encoder
  input logic                    rc_halted_i,   // halted from the core
  input logic                    halted_iso_o,  // halted wake source
  input logic                    halted_reg_o   // its registered copy, to the trace domain
);

  // Edges the gate has passed in a row, counted on the ungated clock, saturating at
  // OPEN_EDGES: the gate passes an edge whose stop (gate_s) was low before it.
  logic [OPEN_CW-1:0] open_q;

  always_ff @(posedge core_clk_i) begin
    if (!core_rst_ni) begin
      open_q <= '0;
    end else if (gate_s) begin
      open_q <= '0;
    end else if (open_q != OPEN_CW'(OPEN_EDGES)) begin
      open_q <= open_q + OPEN_CW'(1);
    end
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_iso_blocks: assert property (@(posedge core_clk_i) disable iff (!core_rst_ni)
    (iso_core_o || iso_sys_o) |-> (rt_valid_o == '0))
    else $error("idl_pwr_core_chk: a retirement slot passed the isolation");

  a_iso_passes: assert property (@(posedge core_clk_i) disable iff (!core_rst_ni)
    !(iso_core_o || iso_sys_o) |-> (rt_valid_o == rt_valid_i))
    else $error("idl_pwr_core_chk: a retirement slot changed without isolation");

  a_halted_iso: assert property (@(posedge core_clk_i) disable iff (!core_rst_ni)
    halted_iso_o == (rc_halted_i && !iso_core_o))
    else $error("idl_pwr_core_chk: halted wake source wrong under the isolation");

  a_halted_reg: assert property (@(posedge core_clk_i) disable iff (!core_rst_ni)
    ##1 (halted_reg_o == $past(halted_iso_o)))
    else $error("idl_pwr_core_chk: halted copy to the trace domain is not the registered source");

  a_gate_on_iso: assert property (@(posedge core_clk_i) disable iff (!core_rst_ni)
    $rose(gate_s) |-> (iso_core_o || iso_sys_o))
    else $error("idl_pwr_core_chk: root gate closed on a core that is not isolated");

  a_gate_ret_high: assert property (@(posedge core_clk_i) disable iff (!core_rst_ni)
    gate_s |=> gate_off_o)
    else $error("idl_pwr_core_chk: gate closed but not returned");

  // Falls at an edge that the gate passed as its OPEN_EDGES-th open edge or later.
  a_gate_ret_open: assert property (@(posedge core_clk_i) disable iff (!core_rst_ni)
    $fell(gate_off_o) |-> (open_q == OPEN_CW'(OPEN_EDGES)))
    else $error("idl_pwr_core_chk: gate returned open after %0d open edges, fewer than %0d",
                open_q, OPEN_EDGES);

  // Low once the gate passed OPEN_EDGES edges in a row ("only at the 20th edge": not later).
  a_gate_ret_low: assert property (@(posedge core_clk_i) disable iff (!core_rst_ni)
    (open_q == OPEN_CW'(OPEN_EDGES)) |-> !gate_off_o)
    else $error("idl_pwr_core_chk: gate still returned closed after %0d open edges",
                OPEN_EDGES);
  // verilog_format: on

endmodule
