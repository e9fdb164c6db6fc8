// idl_ite_fcmp: ingress register and filter compare stage of the instruction trace encoder.
// Function: registers the RETIRE_WIDTH retirement slots and the effective EN every cycle
//   (ingress register, ungated), compares every slot with the trace filter in parallel
//   (four address ranges, start and stop points, privilege mask, sequencer-state mask) and
//   registers the slots with their condition, failing reason and start and stop hits
//   (condition register), which stage 1 (idl_ite_filter) reads. The flush requests are
//   delayed by one flop alongside, so stage 1 takes them behind the same slots as without
//   this stage. While the flush of a disable waits in stage 1, no slot enters the condition
//   register (as the ingress register took none before this stage was added).
// Latency: a slot sampled into the ingress register at edge 0 is in the condition register
//   at edge 1; a flush request at edge 0 is offered to stage 1 after edge 1. now_ts_o is the
//   timestamp of the cycle that the ingress register sampled (ts_i one cycle later).
// Handshakes: none (no ready toward the core; the stage takes every slot every cycle).
module idl_ite_fcmp
  import idl_pkg::*;
  import idl_ite_pkg::*;
#(
  parameter int unsigned RETIRE_WIDTH = 2  // slots per cycle
) (
  // clock and reset
  input  logic                                 clk_i,            // ungated core clock
  input  logic                                 rst_ni,           // synchronous reset
  // retirement ingress
  input  logic [RETIRE_WIDTH-1:0]              rt_valid_i,       // slot valid
  input  logic [RETIRE_WIDTH-1:0][PC_W-1:0]    rt_pc_i,          // pc or epc
  input  itype_e [RETIRE_WIDTH-1:0]            rt_itype_i,       // instruction type
  input  priv_e [RETIRE_WIDTH-1:0]             rt_priv_i,        // privilege level
  input  logic [RETIRE_WIDTH-1:0][CAUSE_W-1:0] rt_cause_i,       // trap cause
  input  logic [TS_W-1:0]                      ts_i,             // timestamp, core domain
  // configuration and state
  input  logic                                 en_i,             // effective ITE_CTRL.EN
  input  ite_filt_cfg_t                        cfg_i,            // filter registers
  input  logic [SEQ_STATE_W-1:0]               seq_i,            // sequencer state (seq_q)
  input  logic                                 dis_wait_i,       // disable's flush waits
  input  logic                                 ovf_i,            // stage 1: overflow open
  // flush requests, in and delayed
  input  logic                                 flush_if_req_i,   // flush interface pulse
  input  logic                                 flush_if_sync_i,  // with SYNC_END
  input  logic                                 flush_reg_req_i,  // ITE_FLUSH write pulse
  input  logic                                 flush_reg_sync_i, // with SYNC_END
  input  logic                                 flush_dis_req_i,  // EN cleared: with SYNC
  output logic                                 fl_if_req_o,      // delayed requests
  output logic                                 fl_if_sync_o,
  output logic                                 fl_reg_req_o,
  output logic                                 fl_reg_sync_o,
  output logic                                 fl_dis_req_o,
  // condition register
  output logic [RETIRE_WIDTH-1:0]              cv_valid_o,       // slot valid
  output logic                                 cv_en_o,          // EN registered with them
  output logic [RETIRE_WIDTH-1:0][PC_W-1:0]    cv_pc_o,          // pc or epc
  output itype_e [RETIRE_WIDTH-1:0]            cv_itype_o,       // instruction type
  output priv_e [RETIRE_WIDTH-1:0]             cv_priv_o,        // privilege level
  output logic [RETIRE_WIDTH-1:0][CAUSE_W-1:0] cv_cause_o,       // trap cause
  output logic [RETIRE_WIDTH-1:0]              cv_cond_o,        // range, priv, seq hold
  output trace_off_e [RETIRE_WIDTH-1:0]        cv_reason_o,      // first failing condition
  output logic [RETIRE_WIDTH-1:0]              cv_start_o,       // retired at START
  output logic [RETIRE_WIDTH-1:0]              cv_stop_o,        // retired at STOP
  output logic [TS_W-1:0]                      cv_ts_o,          // the slots' cycle
  output logic [TS_W-1:0]                      now_ts_o,         // stage 1's cycle
  // status
  output logic                                 busy_o            // slots or requests inside
);

  if ((RETIRE_WIDTH < 1) || (RETIRE_WIDTH > 2)) begin : g_rw_chk
    $error("idl_ite_fcmp: RETIRE_WIDTH must be 1 or 2");
  end
  if ((FLT_RANGES != 4) || (FLT_SEQ_W != 4) || (FLT_PRIV_W != 3)) begin : g_flt_chk
    $error("idl_ite_fcmp: the filter fields must match ITE_FILT_CTRL (doc/registers.rst)");
  end

  // ---------------------------------------------------------------------------------------
  // Ingress register (clocked every cycle: the first slot after idle is not lost). EN is
  // registered with the slots, so every slot sampled while EN is set is traced, also in the
  // cycle in which EN falls.
  // ---------------------------------------------------------------------------------------
  logic                                 in_on;       // slots are taken this cycle
  logic [RETIRE_WIDTH-1:0]              in_valid_q;
  logic                                 in_en_q;
  logic [RETIRE_WIDTH-1:0][PC_W-1:0]    in_pc_q;
  itype_e [RETIRE_WIDTH-1:0]            in_itype_q;
  priv_e [RETIRE_WIDTH-1:0]             in_priv_q;
  logic [RETIRE_WIDTH-1:0][CAUSE_W-1:0] in_cause_q;
  logic [TS_W-1:0]                      now_ts_q;    // timestamp of the cycle sampled
  logic                                 fl_dis_q;    // delayed disable request

  assign in_on = en_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
      in_en_q    <= 1'b0;
    end else begin
      in_valid_q <= rt_valid_i & {RETIRE_WIDTH{in_on}};
      in_en_q    <= in_on;
    end
  end

  for (genvar k = 0; k < RETIRE_WIDTH; k++) begin : g_ingress
    always_ff @(posedge clk_i) begin
      if (rt_valid_i[k] && in_on) begin
        in_pc_q[k]    <= rt_pc_i[k];
        in_itype_q[k] <= rt_itype_i[k];
        in_priv_q[k]  <= rt_priv_i[k];
        in_cause_q[k] <= rt_cause_i[k];
      end
    end
  end

  // Stage 1's time: its flush entries take the timestamp release 1 gave them (the cycle after
  // the slots they follow), so this register is loaded in every cycle.
  always_ff @(posedge clk_i) begin
    now_ts_q <= ts_i;
  end

  // ---------------------------------------------------------------------------------------
  // Compares, every slot in parallel: eight 64-bit magnitude compares and two equalities per
  // slot, then the masks and the reason priority. Nothing here depends on stage 1.
  // ---------------------------------------------------------------------------------------
  logic [RETIRE_WIDTH-1:0] c_cond;
  trace_off_e [RETIRE_WIDTH-1:0] c_reason;
  logic [RETIRE_WIDTH-1:0] c_start;
  logic [RETIRE_WIDTH-1:0] c_stop;
  logic                    incl_any;  // some include range is enabled
  logic                    seq_ok;    // the sequencer condition, one for the cycle

  assign incl_any = |(cfg_i.range_en & ~cfg_i.range_excl);
  assign seq_ok   = cfg_i.seq_mask[seq_i];

  // Privilege mask bit of a level: the reserved encoding 2 is taken as M.
  function automatic logic priv_pass(input priv_e p, input logic [FLT_PRIV_W-1:0] mask);
    unique case (p)
      PRIV_U:  priv_pass = mask[0];
      PRIV_S:  priv_pass = mask[1];
      default: priv_pass = mask[2];
    endcase
  endfunction

  for (genvar k = 0; k < RETIRE_WIDTH; k++) begin : g_cmp
    logic [FLT_RANGES-1:0] in_rng;    // pc inside range r (bounds inclusive)
    logic                  range_ok;
    logic                  priv_ok;
    logic                  retired;   // a retired instruction (not a trap slot)

    for (genvar r = 0; r < FLT_RANGES; r++) begin : g_rng
      assign in_rng[r] = (in_pc_q[k] >= cfg_i.lo[r]) && (in_pc_q[k] <= cfg_i.hi[r]);
    end

    assign range_ok = (!incl_any || (|(cfg_i.range_en & ~cfg_i.range_excl & in_rng))) &&
                      !(|(cfg_i.range_en & cfg_i.range_excl & in_rng));
    assign priv_ok  = priv_pass(in_priv_q[k], cfg_i.priv_mask);
    assign retired  = (in_itype_q[k] != ITYPE_EXC) && (in_itype_q[k] != ITYPE_INT);

    assign c_cond[k]   = range_ok && priv_ok && seq_ok;
    // the first failing condition in the order privilege, range, sequencer state
    assign c_reason[k] = !priv_ok ? OFF_PRIV : (!range_ok ? OFF_RANGE : OFF_SEQ);
    assign c_start[k]  = cfg_i.start_en && retired && (in_pc_q[k] == cfg_i.start);
    assign c_stop[k]   = cfg_i.stop_en && retired && (in_pc_q[k] == cfg_i.stop);
  end

  // ---------------------------------------------------------------------------------------
  // Condition register. While the flush requested by clearing EN waits in stage 1
  // (dis_wait_i, a flop), no slot enters it even if EN is set again: slots of the new enable
  // would otherwise be written ahead of the SYNC_END that ends the previous one. Stage 1
  // runs one cycle behind the ingress register, so its state in this cycle is the state
  // that blocked the ingress register before this stage was added, and a re-enable takes
  // effect for the same retirement cycle. Its timestamp is that of the slots' cycle; it is
  // also the timestamp
  // of an OVERFLOW marker written ahead of them, so it is loaded with valid slots and in
  // every cycle in which an overflow is open or may open in the next (one needs valid slots
  // in this register).
  // ---------------------------------------------------------------------------------------
  logic [RETIRE_WIDTH-1:0]              cv_valid_q;
  logic                                 cv_en_q;
  logic [RETIRE_WIDTH-1:0][PC_W-1:0]    cv_pc_q;
  itype_e [RETIRE_WIDTH-1:0]            cv_itype_q;
  priv_e [RETIRE_WIDTH-1:0]             cv_priv_q;
  logic [RETIRE_WIDTH-1:0][CAUSE_W-1:0] cv_cause_q;
  logic [RETIRE_WIDTH-1:0]              cv_cond_q;
  trace_off_e [RETIRE_WIDTH-1:0]        cv_reason_q;
  logic [RETIRE_WIDTH-1:0]              cv_start_q;
  logic [RETIRE_WIDTH-1:0]              cv_stop_q;
  logic [TS_W-1:0]                      cv_ts_q;
  logic                                 ts_ld;

  assign ts_ld = (|in_valid_q) || (|cv_valid_q) || ovf_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cv_valid_q <= '0;
      cv_en_q    <= 1'b0;
    end else begin
      cv_valid_q <= in_valid_q & {RETIRE_WIDTH{!dis_wait_i}};
      cv_en_q    <= in_en_q && !dis_wait_i;
    end
  end

  for (genvar k = 0; k < RETIRE_WIDTH; k++) begin : g_cond
    always_ff @(posedge clk_i) begin
      if (in_valid_q[k] && !dis_wait_i) begin
        cv_pc_q[k]     <= in_pc_q[k];
        cv_itype_q[k]  <= in_itype_q[k];
        cv_priv_q[k]   <= in_priv_q[k];
        cv_cause_q[k]  <= in_cause_q[k];
        cv_cond_q[k]   <= c_cond[k];
        cv_reason_q[k] <= c_reason[k];
        cv_start_q[k]  <= c_start[k];
        cv_stop_q[k]   <= c_stop[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ts_ld) begin
      cv_ts_q <= now_ts_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Flush requests, delayed with the slots
  // ---------------------------------------------------------------------------------------
  logic fl_if_q;
  logic fl_if_sync_q;
  logic fl_reg_q;
  logic fl_reg_sync_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fl_if_q  <= 1'b0;
      fl_reg_q <= 1'b0;
      fl_dis_q <= 1'b0;
    end else begin
      fl_if_q  <= flush_if_req_i;
      fl_reg_q <= flush_reg_req_i;
      fl_dis_q <= flush_dis_req_i;
    end
  end

  // SYNC flags: datapath, read only with their request
  always_ff @(posedge clk_i) begin
    if (flush_if_req_i) begin
      fl_if_sync_q <= flush_if_sync_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flush_reg_req_i) begin
      fl_reg_sync_q <= flush_reg_sync_i;
    end
  end

  assign fl_if_req_o   = fl_if_q;
  assign fl_if_sync_o  = fl_if_sync_q;
  assign fl_reg_req_o  = fl_reg_q;
  assign fl_reg_sync_o = fl_reg_sync_q;
  assign fl_dis_req_o  = fl_dis_q;
  assign cv_valid_o    = cv_valid_q;
  assign cv_en_o       = cv_en_q;
  assign cv_pc_o       = cv_pc_q;
  assign cv_itype_o    = cv_itype_q;
  assign cv_priv_o     = cv_priv_q;
  assign cv_cause_o    = cv_cause_q;
  assign cv_cond_o     = cv_cond_q;
  assign cv_reason_o   = cv_reason_q;
  assign cv_start_o    = cv_start_q;
  assign cv_stop_o     = cv_stop_q;
  assign cv_ts_o       = cv_ts_q;
  assign now_ts_o      = now_ts_q;
  assign busy_o        = (|in_valid_q) || (|cv_valid_q) || fl_if_q || fl_reg_q || fl_dis_q;

endmodule
