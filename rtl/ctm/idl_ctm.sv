// idl_ctm: cross-trigger hub (system domain, doc/ctm.rst): frame 6, the event vector, four
//   gated channels, output routing, halt and resume groups, the per-core command queue and
//   the single arbiter between a run-control command and a quiesce of each core.
// Function: the event vector (comparator hits, trigger, core halted, monitor overflow) and
//   the software pulses go onto the channels through CTM_IN_CH and CTM_GATE; CTM_OUT_CH routes
//   channels to per-core halt and resume events, the trigger unit's ext_trig and the
//   interrupt. Halt events spread over the halt group (also from a member's own halt),
//   resume events over the resume group. Per core, pending halt, resume and step flags feed
//   the command crossing of idl_runctl, halt first; nothing is sent while the core's quiesce
//   is granted. A quiesce request is granted or denied once, at its first cycle. With the
//   SoC's invasive debug enable low (synchronized here) every request is dropped.
// Latency: hit pulse to the command crossing's request register 1 cycle (all parallel logic);
//   ext_trig_o and irq_o 1 cycle after the channel event; grant or deny 1 cycle after the
//   request; busy_o 1 cycle after the event, the pending flag or the crossing that makes it
//   (a register); the run-control events to the system source pass through unregistered.
// Handshakes: regs is the frame-6 device; cmd_valid_o only while cmd_busy_i is low; every
//   other input and output is a level or a one-cycle pulse (doc/ctm.rst, Ports).
module idl_ctm
  import idl_pkg::*;
  import idl_ctm_pkg::*;
#(
  parameter int unsigned  NUM_CORES = 4,  // cores, 1 to 4
  parameter int unsigned  NUM_TAPS  = 4,  // AXI taps, 1 to 4
  localparam int unsigned NC        = NUM_CORES,
  localparam int unsigned NT        = NUM_TAPS
) (
  // clock, reset, registers
  input  logic                        clk_i,           // system clock
  input  logic                        rst_ni,          // synchronous reset
  idl_reg_if.dev                      regs,            // frame 6, AW = FRAME_OFS_W
  // event inputs (one-cycle pulses)
  input  logic [NC-1:0][NUM_CMP-1:0]  cmp_hit_core_i,  // comparator hits of core i, crossed
  input  logic [NUM_CMP-1:0]          cmp_hit_sys_i,   // comparator hits of the system slice
  input  logic                        trig_i,          // trigger fired
  input  logic [NT-1:0]               mon_ovf_i,       // monitor j counter overflow
  // per-core run control (idl_runctl, system side)
  output logic [NC-1:0]               cmd_valid_o,     // command request
  output rc_cmd_e [NC-1:0]            cmd_o,           // command, with cmd_valid_o
  input  logic [NC-1:0]               cmd_busy_i,      // command crossing in progress
  input  logic [NC-1:0]               evt_halted_i,    // pulse: halted, not at a step's end
  input  logic [NC-1:0]               evt_step_i,      // pulse: halted at a step's end
  input  logic [NC-1:0]               evt_resumed_i,   // pulse: resumed
  input  rc_status_t [NC-1:0]         status_i,        // synchronized status
  // outputs to the other units
  output logic [NC-1:0]               halted_evt_o,    // pulse: core i halted (system source)
  output logic [NC-1:0]               resumed_evt_o,   // pulse: core i resumed (system source)
  output logic [NUM_CTI_CH-1:0]       ext_trig_o,      // pulse: channel ch to the trigger unit
  output logic                        irq_o,           // pulse: channel event to the interrupt
  // quiesce arbitration with the power controller
  input  logic [NC-1:0]               pwr_q_req_i,     // quiesce of core i wanted (level)
  input  logic [NC-1:0]               pwr_q_active_i,  // core i quiesced
  output logic [NC-1:0]               q_grant_o,       // quiesce granted
  output logic [NC-1:0]               q_deny_o,        // quiesce denied
  output logic [NC-1:0]               wake_o,          // halt held for quiesced core i
  output logic                        busy_o,          // run control busy on any core
  // SoC invasive debug enable (doc/auth.rst)
  input  logic                        dbgen_i          // auth_dbgen_i (asynchronous)
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : g_check_cores
    $error("idl_ctm: NUM_CORES must be 1 to 4");
  end
  if (NUM_TAPS < 1 || NUM_TAPS > MAX_TAPS) begin : g_check_taps
    $error("idl_ctm: NUM_TAPS must be 1 to 4");
  end

  // ---- registers -----------------------------------------------------------------------
  logic [NUM_CTI_CH-1:0]                  gate;
  logic [NUM_CTI_CH-1:0][CTM_NUM_EVT-1:0] in_mask;
  logic [NUM_CTI_CH-1:0][CTM_OUT_W-1:0]   out_mask;
  logic [NC-1:0][GRP_W-1:0]               hgrp;
  logic [NC-1:0]                          hgrp_en;
  logic [NC-1:0][GRP_W-1:0]               rgrp;
  logic [NC-1:0]                          rgrp_en;
  logic [NUM_CTI_CH-1:0]                  swpulse;
  logic [NC-1:0]                          sw_halt;
  logic [NC-1:0]                          sw_resume;
  logic [NC-1:0]                          sw_step;
  logic [NUM_CTI_CH-1:0]                  chan;      // channel events after the gate
  logic [NUM_CTI_CH-1:0]                  irq_chan;  // channel events routed to the irq
  logic [NC-1:0]                          rc_busy;   // run control busy per core
  logic [NC-1:0]                          grant_q;
  logic [NC-1:0]                          deny_q;

  idl_ctm_regs #(
    .NUM_CORES(NUM_CORES)
  ) u_regs (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .reg_req_i    (regs.req),
    .reg_we_i     (regs.we),
    .reg_addr_i   (regs.addr),
    .reg_wdata_i  (regs.wdata),
    .reg_wstrb_i  (regs.wstrb),
    .reg_ack_o    (regs.ack),
    .reg_rdata_o  (regs.rdata),
    .reg_err_o    (regs.err),
    .gate_o       (gate),
    .in_mask_o    (in_mask),
    .out_mask_o   (out_mask),
    .hgrp_o       (hgrp),
    .hgrp_en_o    (hgrp_en),
    .rgrp_o       (rgrp),
    .rgrp_en_o    (rgrp_en),
    .swpulse_o    (swpulse),
    .sw_halt_o    (sw_halt),
    .sw_resume_o  (sw_resume),
    .sw_step_o    (sw_step),
    .chan_i       (chan),
    .irq_chan_i   (irq_chan),
    .status_i     (status_i),
    .rc_busy_i    (rc_busy),
    .q_grant_i    (grant_q),
    .q_deny_i     (deny_q),
    .q_active_i   (pwr_q_active_i),
    .wake_i       (wake_o),
    .evt_halted_i (evt_halted_i),
    .evt_step_i   (evt_step_i),
    .evt_resumed_i(evt_resumed_i)
  );

  // ---- event vector ----------------------------------------------------------------------
  // A comparator's hits come from at most one slice (one core or the system), so the OR
  // over sources never merges two different hits of one cycle that matter to the matrix.
  logic [CTM_NUM_EVT-1:0] evt;

  always_comb begin
    evt = '0;
    for (int unsigned k = 0; k < NUM_CMP; k++) begin
      evt[CTM_EVT_CMP0+k] = cmp_hit_sys_i[k];
      for (int unsigned i = 0; i < NC; i++) begin
        evt[CTM_EVT_CMP0+k] = evt[CTM_EVT_CMP0+k] | cmp_hit_core_i[i][k];
      end
    end
    evt[CTM_EVT_TRIG] = trig_i;
    for (int unsigned i = 0; i < NC; i++) begin
      evt[CTM_EVT_HALT0+i] = evt_halted_i[i];
    end
    for (int unsigned j = 0; j < NT; j++) begin
      evt[CTM_EVT_MON0+j] = mon_ovf_i[j];
    end
  end

  // ---- channels and output routing -------------------------------------------------------
  logic [NC-1:0] chan_halt;  // some channel routed to halt core m
  logic [NC-1:0] chan_res;   // some channel routed to resume core m

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CTI_CH; ch++) begin
      chan[ch]     = gate[ch] && (((evt & in_mask[ch]) != '0) || swpulse[ch]);
      irq_chan[ch] = chan[ch] && out_mask[ch][CTM_OUT_IRQ];
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < NC; m++) begin
      chan_halt[m] = 1'b0;
      chan_res[m]  = 1'b0;
      for (int unsigned ch = 0; ch < NUM_CTI_CH; ch++) begin
        chan_halt[m] = chan_halt[m] | (chan[ch] && out_mask[ch][CTM_OUT_HALT0+m]);
        chan_res[m]  = chan_res[m] | (chan[ch] && out_mask[ch][CTM_OUT_RES0+m]);
      end
    end
  end

  logic [NUM_CTI_CH-1:0] ext_trig_q;
  logic                  irq_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ext_trig_q <= '0;
      irq_q      <= 1'b0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CTI_CH; ch++) begin
        ext_trig_q[ch] <= chan[ch] && out_mask[ch][CTM_OUT_EXT];
      end
      irq_q <= irq_chan != '0;
    end
  end

  assign ext_trig_o = ext_trig_q;
  assign irq_o      = irq_q;

  // ---- halt and resume groups ------------------------------------------------------------
  // same_h[i][m]: core m's halt requests are core i's (i == m or one enabled group).
  logic [NC-1:0][NC-1:0] same_h;
  logic [NC-1:0][NC-1:0] same_r;
  logic [NC-1:0]         req_halt;  // halt asked for core m by a channel or software
  logic [NC-1:0]         req_res;   // resume asked for core m
  logic [NC-1:0]         halt_evt;  // halt event of core i after the group
  logic [NC-1:0]         res_evt;   // resume event of core i after the group
  logic [NC-1:0]         step_evt;  // step event of core i

  always_comb begin
    for (int unsigned i = 0; i < NC; i++) begin
      for (int unsigned m = 0; m < NC; m++) begin
        same_h[i][m] = (i == m) || (hgrp_en[i] && hgrp_en[m] && (hgrp[i] == hgrp[m]));
        same_r[i][m] = (i == m) || (rgrp_en[i] && rgrp_en[m] && (rgrp[i] == rgrp[m]));
      end
    end
  end

  assign req_halt = chan_halt | sw_halt;
  assign req_res  = chan_res | sw_resume;
  assign step_evt = sw_step;

  // A member's own halt (not at a step's end) halts the other members.
  always_comb begin
    for (int unsigned i = 0; i < NC; i++) begin
      halt_evt[i] = 1'b0;
      res_evt[i]  = 1'b0;
      for (int unsigned m = 0; m < NC; m++) begin
        halt_evt[i] = halt_evt[i] | (same_h[i][m] && req_halt[m])
                      | ((i != m) && same_h[i][m] && evt_halted_i[m]);
        res_evt[i]  = res_evt[i] | (same_r[i][m] && req_res[m]);
      end
    end
  end

  // ---- invasive debug gate (doc/auth.rst) -----------------------------------------------
  // With the enable low every halt, resume and step request is dropped, and the queue is
  // emptied, so nothing asked for meanwhile is sent when the enable returns.
  logic          dbgen;       // synchronized enable
  logic [NC-1:0] halt_evt_g;  // halt_evt, res_evt and step_evt allowed by the enable
  logic [NC-1:0] res_evt_g;
  logic [NC-1:0] step_evt_g;

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b1)
  ) u_sync_dbgen (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (dbgen_i),
    .q_o   (dbgen)
  );

  assign halt_evt_g = dbgen ? halt_evt : '0;
  assign res_evt_g  = dbgen ? res_evt : '0;
  assign step_evt_g = dbgen ? step_evt : '0;

  // ---- command queue per core --------------------------------------------------------------
  logic [NC-1:0] halt_pend_q;
  logic [NC-1:0] res_pend_q;
  logic [NC-1:0] step_pend_q;
  logic [NC-1:0] halt_pend_d;
  logic [NC-1:0] res_pend_d;
  logic [NC-1:0] step_pend_d;
  logic [NC-1:0] want_halt;  // halt pending or arriving
  logic [NC-1:0] want_res;   // resume after this cycle's events
  logic [NC-1:0] want_step;  // step after this cycle's events
  logic [NC-1:0] can_send;   // crossing free and quiesce not granted

  // A halt cancels an unsent resume or step; a resume replaces an unsent step and a step an
  // unsent resume; a resume and a step of one cycle: the resume.
  always_comb begin
    for (int unsigned i = 0; i < NC; i++) begin
      want_halt[i] = dbgen && (halt_pend_q[i] || halt_evt_g[i]);
      want_res[i]  = dbgen && !halt_evt_g[i]
                     && ((res_pend_q[i] && !step_evt_g[i]) || res_evt_g[i]);
      want_step[i] = dbgen && !halt_evt_g[i] && !res_evt_g[i]
                     && (step_pend_q[i] || step_evt_g[i]);
      can_send[i]  = !cmd_busy_i[i] && !grant_q[i];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NC; i++) begin
      cmd_valid_o[i] = can_send[i] && (want_halt[i] || want_res[i] || want_step[i]);
      if (want_halt[i]) begin
        cmd_o[i] = RC_CMD_HALT;
      end else if (want_res[i]) begin
        cmd_o[i] = RC_CMD_RESUME;
      end else begin
        cmd_o[i] = RC_CMD_STEP;
      end
      halt_pend_d[i] = want_halt[i] && !(cmd_valid_o[i] && (cmd_o[i] == RC_CMD_HALT));
      res_pend_d[i]  = want_res[i] && !(cmd_valid_o[i] && (cmd_o[i] == RC_CMD_RESUME));
      step_pend_d[i] = want_step[i] && !(cmd_valid_o[i] && (cmd_o[i] == RC_CMD_STEP));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      halt_pend_q <= '0;
      res_pend_q  <= '0;
      step_pend_q <= '0;
    end else begin
      halt_pend_q <= halt_pend_d;
      res_pend_q  <= res_pend_d;
      step_pend_q <= step_pend_d;
    end
  end

  // ---- quiesce arbitration -----------------------------------------------------------------
  // Decided once, in the request's first cycle: a command pending, in the crossing or open,
  // or any event of this cycle denies it; otherwise it is granted and holds the queue.
  logic [NC-1:0] decide;
  logic [NC-1:0] busy_now;

  always_comb begin
    for (int unsigned i = 0; i < NC; i++) begin
      rc_busy[i]  = halt_pend_q[i] || res_pend_q[i] || step_pend_q[i] || cmd_busy_i[i]
                    || status_i[i].busy;
      busy_now[i] = rc_busy[i] || halt_evt_g[i] || res_evt_g[i] || step_evt_g[i];
      decide[i]   = pwr_q_req_i[i] && !grant_q[i] && !deny_q[i];
    end
  end

  // busy_o crosses into the power controller's synchronizer, so it is a register: the OR of
  // busy_now, which holds this cycle's events, rises at the edge at which the pending flag or
  // the crossing's request takes an event, and falls one cycle after the last term.
  logic busy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grant_q <= '0;
      deny_q  <= '0;
      busy_q  <= 1'b0;
    end else begin
      grant_q <= pwr_q_req_i & (grant_q | (decide & ~busy_now));
      deny_q  <= pwr_q_req_i & (deny_q | (decide & busy_now));
      busy_q  <= busy_now != '0;
    end
  end

  assign q_grant_o = grant_q;
  assign q_deny_o  = deny_q;
  assign wake_o    = grant_q & pwr_q_active_i & halt_pend_q;
  assign busy_o    = busy_q;

  // ---- run-control events to the system message source ------------------------------------
  assign halted_evt_o  = evt_halted_i | evt_step_i;
  assign resumed_evt_o = evt_resumed_i;

endmodule
