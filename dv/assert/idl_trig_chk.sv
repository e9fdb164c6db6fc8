// idl_trig_chk: bound checker of idl_trig (unit top, system domain), through bind_trig.sv.
// Checks: the register bus acks only a request, for one cycle; a comparator's quasi-static
//   configuration (mode, A, B, source, index) does not change while it is locked (enabled
//   or a slice active); at most one slice of a comparator is selected (one-hot select);
//   trig_o fires only from the armed state and never in two consecutive cycles, and
//   disarms; the sequencer state changes only while armed or at an arm; a comparator's
//   hit total stays within the bound its width assumes; the sink trigger is offered to the
//   pulse synchronizer only while it is free.
module idl_trig_chk
  import idl_pkg::*;
  import idl_trig_pkg::*;
#(
  parameter int unsigned NC = 4,  // cores
  parameter int unsigned RW = 2   // retirement slots per core
) (
  input logic                             sys_clk_i,   // system clock
  input logic                             sys_rst_ni,  // system reset
  input logic                             reg_req,     // regs.req
  input logic                             reg_ack,     // regs.ack
  input logic [NUM_CMP-1:0]               cmp_en,      // CMP_CTRL.EN
  input logic [NUM_CMP-1:0]               cmp_active,  // synchronized active flags
  input cmp_src_e [NUM_CMP-1:0]           cmp_src,     // CMP_CTRL.SRC
  input logic [NUM_CMP-1:0][CIDX_W-1:0]   cmp_idx,     // CMP_CTRL.IDX
  input cmp_cfg_t [NUM_CMP-1:0]           cmp_cfg,     // MODE, A, B
  input logic [NC-1:0][NUM_CMP-1:0]       sel_core_d,  // core slice selects
  input logic [NUM_CMP-1:0]               sel_sys,     // system slice selects
  input logic [NUM_CMP-1:0][HSUM_W-1:0]   hits,        // hit totals this cycle
  input logic                             arm,         // arm at the end of the cycle
  input logic                             armed,       // armed
  input logic [SEQ_W-1:0]                 state,       // sequencer state
  input logic                             trig_o,      // trigger pulse
  input logic                             sink_send,   // pulse into the synchronizer
  input logic                             sink_busy    // synchronizer busy
);

  localparam int unsigned HIT_MAX = NC * RW * ((1 << HCNT_W) - 1) + 1;

  // verilog_format: off
  a_ack_only_on_req: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    reg_ack |-> reg_req)
    else $error("idl_trig_chk: ack without a request");

  a_ack_one_cycle: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    reg_ack |=> !reg_ack)
    else $error("idl_trig_chk: ack longer than one cycle");

  for (genvar k = 0; k < NUM_CMP; k++) begin : g_cmp
    logic [NC:0] sel_all;  // every slice select of comparator k

    for (genvar i = 0; i < NC; i++) begin : g_sel
      assign sel_all[i] = sel_core_d[i][k];
    end
    assign sel_all[NC] = sel_sys[k];

    a_cfg_locked: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
      (cmp_en[k] || cmp_active[k]) |=> ($stable(cmp_cfg[k]) && $stable(cmp_src[k])
                                        && $stable(cmp_idx[k])))
      else $error("idl_trig_chk: comparator %0d configuration changed while locked", k);

    a_sel_onehot: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
      $onehot0(sel_all))
      else $error("idl_trig_chk: comparator %0d has more than one slice selected", k);

    a_sel_needs_en: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
      (sel_all != '0) |-> cmp_en[k])
      else $error("idl_trig_chk: comparator %0d slice selected while disabled", k);

    a_hits_bound: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
      32'(hits[k]) <= HIT_MAX)
      else $error("idl_trig_chk: comparator %0d hit total %0d above its bound", k, hits[k]);
  end

  a_trig_from_armed: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    trig_o |-> $past(armed))
    else $error("idl_trig_chk: trigger fired while not armed");

  a_trig_disarms: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    (trig_o && !$past(arm)) |-> !armed)
    else $error("idl_trig_chk: still armed after the trigger");

  a_trig_pulse: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    trig_o |=> !trig_o)
    else $error("idl_trig_chk: trigger high two cycles in a row");

  a_state_frozen: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    (!armed && !arm) |=> $stable(state))
    else $error("idl_trig_chk: sequencer state changed while not armed");

  a_sink_free: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    sink_send |-> !sink_busy)
    else $error("idl_trig_chk: sink trigger offered while the synchronizer is busy");
  // verilog_format: on

endmodule
