// idl_ite_trace_filter_chk: bound checker of the instruction encoder's trace filter
// (doc/filter.rst, Instruction encoder: invariants for the checkers), bound to idl_ite and
// reading its compare stage (idl_ite_fcmp) and stage 1 (idl_ite_filter). It recomputes from
// the specification, with its own state, the conditions of each slot of the condition
// register (with the filter registers and sequencer state of the cycle that compared them)
// and stage 1's decisions (traced, stop point, failing slot, on point; on and ss), and
// checks, per cycle: each slot's cond, reason (first failing condition in the order
// privilege, range, sequencer state) and start and stop hits; with the filter registers at
// reset, no slot fails and no point hits; an entry only for a traced slot or an off point
// (so none between an off point and the next on point); in the entry of a slot that is not
// traced no event, no ordinary PRIV, no SYNC_START, no on-point PRIV; a TRAP with unknown
// handler in a slot entry only at a failing slot; off records only at an off point and only
// with a SYNC_START since the last restart (enable, OVERFLOW marker, SYNC_END), with the
// reason OFF_STOP at a stop point and the slot's reason at a failing slot, and the SYNC_END
// naming the stop instruction or the last traced retired instruction; an on point's PRIV
// only with its SYNC_START, exactly when the privilege differs from the last retired
// instruction's since the enable; stage 1's on and ss equal to the recomputed ones.
// TRACE_OFF and its SYNC_END are one flag of an entry (idl_ite_pkg), so they always come
// together. Latency: none (combinational over the cycle's condition register and entries).
module idl_ite_trace_filter_chk
  import idl_pkg::*;
  import idl_ite_pkg::*;
#(
  parameter int unsigned RETIRE_WIDTH = 2,  // slots per cycle
  parameter int unsigned NW           = 3   // record-buffer writes per cycle
) (
  input logic                                clk_i,        // ungated core clock
  input logic                                rst_ni,       // reset
  // compare stage inputs of the cycle before the condition register
  input ite_filt_cfg_t                       cfg_i,        // filter registers
  input logic [SEQ_STATE_W-1:0]              seq_i,        // sequencer state (seq_q)
  // condition register
  input logic [RETIRE_WIDTH-1:0]             cv_valid,     // slot valid
  input logic [RETIRE_WIDTH-1:0][PC_W-1:0]   cv_pc,        // pc or epc
  input itype_e [RETIRE_WIDTH-1:0]           cv_itype,     // instruction type
  input priv_e [RETIRE_WIDTH-1:0]            cv_priv,      // privilege
  input logic [RETIRE_WIDTH-1:0]             cv_cond,      // conditions hold
  input trace_off_e [RETIRE_WIDTH-1:0]       cv_reason,    // first failing condition
  input logic [RETIRE_WIDTH-1:0]             cv_start,     // retired at START
  input logic [RETIRE_WIDTH-1:0]             cv_stop,      // retired at STOP
  // stage 1
  input logic                                start_en,     // ITE_SS_CTRL.START_EN
  input logic                                en_rise,      // first slots after an enable
  input logic [RETIRE_WIDTH-1:0]             slot_wr,      // slot entry written
  input logic                                drop,         // the cycle's slot entries dropped
  input logic [$clog2(NW+1)-1:0]             wr_num,       // entries written
  input ite_entry_t [NW-1:0]                 wr_entry,     // entries, packed
  input logic                                on_q,         // stage 1's trace state
  input logic                                ss_q          // stage 1's start/stop state
);

  // ---------------------------------------------------------------------------------------
  // The configuration and sequencer state that compared the condition register's slots
  // ---------------------------------------------------------------------------------------
  ite_filt_cfg_t          cfg_q;
  logic [SEQ_STATE_W-1:0] seq_q;
  logic                   cfg_ok_q;  // cfg_q holds a value (one cycle after reset)

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_ok_q <= 1'b0;
    end else begin
      cfg_ok_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
    seq_q <= seq_i;
  end

  // ---------------------------------------------------------------------------------------
  // Conditions of each slot, from the page (Instruction encoder: conditions)
  // ---------------------------------------------------------------------------------------
  function automatic logic prv_pass(input priv_e p, input logic [FLT_PRIV_W-1:0] m);
    case (p)
      PRIV_U:  prv_pass = m[0];
      PRIV_S:  prv_pass = m[1];
      default: prv_pass = m[2];  // M and the reserved level 2
    endcase
  endfunction

  function automatic logic rng_pass(input logic [PC_W-1:0] a, input ite_filt_cfg_t c);
    logic any_inc;
    logic in_inc;
    logic in_exc;
    any_inc = 1'b0;
    in_inc  = 1'b0;
    in_exc  = 1'b0;
    for (int r = 0; r < FLT_RANGES; r++) begin
      if (c.range_en[r]) begin
        if (c.range_excl[r]) begin
          in_exc = in_exc || (c.lo[r] <= a && a <= c.hi[r]);
        end else begin
          any_inc = 1'b1;
          in_inc  = in_inc || (c.lo[r] <= a && a <= c.hi[r]);
        end
      end
    end
    rng_pass = (!any_inc || in_inc) && !in_exc;
  endfunction

  logic [RETIRE_WIDTH-1:0] x_cond;
  trace_off_e [RETIRE_WIDTH-1:0] x_reason;
  logic [RETIRE_WIDTH-1:0] x_start;
  logic [RETIRE_WIDTH-1:0] x_stop;
  logic [RETIRE_WIDTH-1:0] x_ret;
  logic                    cfg_reset;  // every filter register at its reset value

  always_comb begin
    for (int k = 0; k < RETIRE_WIDTH; k++) begin
      logic p;
      logic r;
      logic s;
      x_ret[k]    = (cv_itype[k] != ITYPE_EXC) && (cv_itype[k] != ITYPE_INT);
      p           = prv_pass(cv_priv[k], cfg_q.priv_mask);
      r           = rng_pass(cv_pc[k], cfg_q);
      s           = cfg_q.seq_mask[seq_q];
      x_cond[k]   = p && r && s;
      x_reason[k] = !p ? OFF_PRIV : (!r ? OFF_RANGE : OFF_SEQ);
      x_start[k]  = x_ret[k] && cfg_q.start_en && (cv_pc[k] == cfg_q.start);
      x_stop[k]   = x_ret[k] && cfg_q.stop_en && (cv_pc[k] == cfg_q.stop);
    end
    cfg_reset = (cfg_q.priv_mask == '1) && (cfg_q.seq_mask == '1) && (cfg_q.range_en == '0) &&
                !cfg_q.start_en && !cfg_q.stop_en;
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1's decisions over the slots of the cycle (Which slots are traced; trace off and
  // on), with the checker's own on, ss, last retired privilege and last traced pc
  // ---------------------------------------------------------------------------------------
  logic            k_on_q;
  logic            k_ss_q;
  logic            k_lp_ok_q;   // a retired instruction was seen since the enable
  priv_e           k_lp_q;      // its privilege
  logic [PC_W-1:0] k_ltpc_q;    // pc of the last traced retired instruction
  priv_e           k_ltpv_q;    // and its privilege
  logic            k_ok_q;      // the state is known (an enable was seen since reset)

  logic [RETIRE_WIDTH-1:0] d_trc;
  logic [RETIRE_WIDTH-1:0] d_stop;
  logic [RETIRE_WIDTH-1:0] d_fail;
  logic [RETIRE_WIDTH-1:0] d_onp;      // on point
  logic [RETIRE_WIDTH-1:0] d_onpriv;   // on point with a privilege change
  logic [RETIRE_WIDTH-1:0][PC_W-1:0] d_endpc;  // SYNC_END pc of an off point
  priv_e [RETIRE_WIDTH-1:0] d_endpv;
  logic            n_on;
  logic            n_ss;
  logic            n_lp_ok;
  priv_e           n_lp;
  logic [PC_W-1:0] n_ltpc;
  priv_e           n_ltpv;

  always_comb begin
    n_on    = k_on_q && !en_rise;
    n_ss    = en_rise ? !start_en : k_ss_q;
    n_lp_ok = k_lp_ok_q && !en_rise;
    n_lp    = k_lp_q;
    n_ltpc  = k_ltpc_q;
    n_ltpv  = k_ltpv_q;
    for (int k = 0; k < RETIRE_WIDTH; k++) begin
      logic ssb;
      d_trc[k]    = 1'b0;
      d_stop[k]   = 1'b0;
      d_fail[k]   = 1'b0;
      d_onp[k]    = 1'b0;
      d_onpriv[k] = 1'b0;
      d_endpc[k]  = n_ltpc;
      d_endpv[k]  = n_ltpv;
      if (cv_valid[k]) begin
        ssb         = n_ss || cv_start[k];
        d_trc[k]    = cv_cond[k] && (x_ret[k] ? ssb : n_on);
        d_stop[k]   = d_trc[k] && cv_stop[k];
        d_fail[k]   = !d_trc[k] && n_on;
        d_onp[k]    = d_trc[k] && x_ret[k] && !n_on;
        d_onpriv[k] = d_onp[k] && n_lp_ok && (cv_priv[k] != n_lp);
        if (d_trc[k] && x_ret[k]) begin
          n_ltpc = cv_pc[k];
          n_ltpv = cv_priv[k];
        end
        if (d_stop[k]) begin
          d_endpc[k] = cv_pc[k];
          d_endpv[k] = cv_priv[k];
        end
        n_on = d_trc[k] && !d_stop[k];
        if (x_ret[k]) begin
          n_ss    = ssb && !cv_stop[k];
          n_lp_ok = 1'b1;
          n_lp    = cv_priv[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      k_ok_q    <= 1'b0;
      k_on_q    <= 1'b0;
      k_ss_q    <= 1'b0;
      k_lp_ok_q <= 1'b0;
      k_lp_q    <= PRIV_M;
      k_ltpc_q  <= '0;
      k_ltpv_q  <= PRIV_M;
    end else begin
      k_ok_q    <= k_ok_q || en_rise;
      k_on_q    <= n_on;
      k_ss_q    <= n_ss;
      k_lp_ok_q <= n_lp_ok;
      k_lp_q    <= n_lp;
      k_ltpc_q  <= n_ltpc;
      k_ltpv_q  <= n_ltpv;
    end
  end

  // ---------------------------------------------------------------------------------------
  // The entries written, in order: an OVERFLOW marker first, the slot entries in slot order,
  // a flush entry last. synced: a SYNC_START written since the last restart.
  // ---------------------------------------------------------------------------------------
  logic synced_q;
  logic synced_d;
  logic bad_map;      // entries and written slots do not line up
  logic bad_entry;    // an entry of a slot that is neither traced nor an off point
  logic bad_untr;     // event, PRIV or SYNC_START in the entry of a slot not traced
  logic bad_nh;       // TRAP with unknown handler not at a failing slot
  logic bad_off;      // off records not at an off point, or without a SYNC_START before
  logic bad_rsn;      // off reason wrong
  logic bad_end;      // off SYNC_END pc or privilege wrong
  logic bad_onpriv;   // on point PRIV wrong or missing
  logic miss_off;     // an off point with a SYNC_START before it writes no off records

  always_comb begin
    int unsigned e;
    synced_d   = synced_q && !en_rise;
    bad_map    = 1'b0;
    bad_entry  = 1'b0;
    bad_untr   = 1'b0;
    bad_nh     = 1'b0;
    bad_off    = 1'b0;
    bad_rsn    = 1'b0;
    bad_end    = 1'b0;
    bad_onpriv = 1'b0;
    miss_off   = 1'b0;
    e          = 0;
    if (wr_num != '0 && wr_entry[0].ovf) begin
      synced_d = 1'b0;
      e = 1;
    end
    for (int k = 0; k < RETIRE_WIDTH; k++) begin
      if (slot_wr[k]) begin
        ite_entry_t x;
        if (e >= 32'(wr_num)) begin
          bad_map = 1'b1;
          x = '0;
        end else begin
          x = wr_entry[e];
        end
        e++;
        if (x.ovf || x.flush) bad_map = 1'b1;
        if (!d_trc[k] && !d_stop[k] && !d_fail[k]) bad_entry = 1'b1;
        if (!d_trc[k] && ((x.ev && !x.ev_nh) || x.priv_chg || x.sync || x.on_priv)) bad_untr = 1'b1;
        if (x.ev_nh && !(d_fail[k] && x.ev && x.ev_trap)) bad_nh = 1'b1;
        // SYNC_START of the slot comes first in its entry
        if (x.sync) synced_d = 1'b1;
        if (x.on_priv != d_onpriv[k] || (x.on_priv && !x.sync)) bad_onpriv = 1'b1;
        if (x.off) begin
          if (!(d_stop[k] || d_fail[k]) || !synced_d) bad_off = 1'b1;
          if (x.off_reason != (d_stop[k] ? OFF_STOP : cv_reason[k])) bad_rsn = 1'b1;
          if (x.a1 != d_endpc[k] || x.priv != d_endpv[k]) bad_end = 1'b1;
          synced_d = 1'b0;
        end else if ((d_stop[k] || d_fail[k]) && synced_d) begin
          miss_off = 1'b1;
        end
      end else if ((d_stop[k] || d_fail[k]) && synced_d && cv_valid[k] && !drop) begin
        // an off point whose cycle is not dropped (overflow) carries its off records
        miss_off = 1'b1;
      end
      // an off point ends the synchronization whether or not its records are written
      if (d_stop[k] || d_fail[k]) synced_d = 1'b0;
    end
    if (e < 32'(wr_num)) begin
      if (!wr_entry[e].flush) bad_map = 1'b1;
      else if (wr_entry[e].flush_sync && synced_d) synced_d = 1'b0;
      if (e + 1 < 32'(wr_num)) bad_map = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
    end else begin
      synced_q <= synced_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------
  for (genvar k = 0; k < RETIRE_WIDTH; k++) begin : g_slot
    a_cond :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !cfg_ok_q)
      cv_valid[k] |-> (cv_cond[k] == x_cond[k]))
    else
      $error(
        "idl_ite_trace_filter_chk: slot %0d cond %0b, the conditions give %0b",
        k,
        cv_cond[k],
        x_cond[k]
      );

    a_reason :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !cfg_ok_q)
      (cv_valid[k] && !x_cond[k]) |-> (cv_reason[k] == x_reason[k]))
    else
      $error(
        "idl_ite_trace_filter_chk: slot %0d reason %0d, first failing condition %0d",
        k,
        cv_reason[k],
        x_reason[k]
      );

    a_points :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !cfg_ok_q)
      cv_valid[k] |-> (cv_start[k] == x_start[k] && cv_stop[k] == x_stop[k]))
    else
      $error(
        "idl_ite_trace_filter_chk: slot %0d start/stop hits %0b%0b, expected %0b%0b",
        k,
        cv_start[k],
        cv_stop[k],
        x_start[k],
        x_stop[k]
      );

    a_reset :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !cfg_ok_q)
      (cv_valid[k] && cfg_reset) |-> (cv_cond[k] && !cv_start[k] && !cv_stop[k]))
    else $error("idl_ite_trace_filter_chk: slot %0d fails with the filter registers at reset", k);
  end

  a_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !k_ok_q) !bad_map)
  else $error("idl_ite_trace_filter_chk: entries do not line up with the slots written");

  a_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !k_ok_q) !bad_entry)
  else $error("idl_ite_trace_filter_chk: entry of a slot neither traced nor an off point");

  a_untraced :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !k_ok_q) !bad_untr)
  else $error("idl_ite_trace_filter_chk: event, PRIV or SYNC_START of a slot not traced");

  a_trap_nh :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !k_ok_q) !bad_nh)
  else $error("idl_ite_trace_filter_chk: TRAP with unknown handler not at a failing slot");

  a_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !k_ok_q) !bad_off)
  else
    $error(
      "idl_ite_trace_filter_chk: TRACE_OFF not at an off point or with no SYNC_START "
      , "since the last restart"
    );

  a_off_missing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !k_ok_q) !miss_off)
  else $error("idl_ite_trace_filter_chk: off point after a SYNC_START without TRACE_OFF");

  a_off_reason :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !k_ok_q) !bad_rsn)
  else $error("idl_ite_trace_filter_chk: TRACE_OFF reason not that of its off point");

  a_off_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !k_ok_q) !bad_end)
  else $error("idl_ite_trace_filter_chk: off SYNC_END not at the last traced instruction");

  a_on_priv :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !k_ok_q) !bad_onpriv)
  else $error("idl_ite_trace_filter_chk: on-point PRIV missing, extra or without SYNC_START");

  a_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !k_ok_q)
    (on_q == k_on_q) && (ss_q == k_ss_q))
  else
    $error(
      "idl_ite_trace_filter_chk: on %0b ss %0b, recomputed %0b %0b", on_q, ss_q, k_on_q, k_ss_q
    );

endmodule
