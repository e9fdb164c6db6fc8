// idl_ite_filter: stage 1 of the instruction trace encoder, on the ungated core clock.
// Function: takes the RETIRE_WIDTH slots of the condition register (idl_ite_fcmp) with their
//   filter conditions, decides which slots are traced and where tracing goes off and on
//   (doc/filter.rst), pairs each discontinuity or trap with its target, marks privilege
//   changes, SYNC_START points and off and on points, and writes one record-buffer entry per
//   slot that carries any of them, in slot order, behind an OVERFLOW marker when one is due
//   and ahead of a flush entry. A cycle whose entries do not all fit drops them all and
//   counts their events (overflow); the OVERFLOW marker is written once NW entries are free,
//   the next traced retired instruction then gets a SYNC_START, and a flush that waited for
//   the marker ends with it. A flush with SYNC_END, or an off point, carries a pending trap
//   as a TRAP record with unknown handler. Until the flush of a disable is written no slot is
//   taken (idl_ite_fcmp reads dis_wait_o).
// Latency: the entries of the slots in the condition register are written at the next edge.
// Handshakes: none toward the core (no ready). Toward the record buffer, wr_num_o entries
//   (0..NW, packed from index 0) are written per cycle; free_ge_i are the buffer's registered
//   free-space flags (bit k: k or more entries free), so a write never exceeds the space.
module idl_ite_filter
  import idl_pkg::*;
  import idl_ite_pkg::*;
#(
  parameter int unsigned RETIRE_WIDTH = 2,                // slots per cycle
  parameter int unsigned NW           = RETIRE_WIDTH + 1  // buffer writes per cycle
) (
  // clock and reset
  input  logic                                clk_i,             // ungated core clock
  input  logic                                rst_ni,            // synchronous reset
  // condition register (idl_ite_fcmp)
  input  logic [RETIRE_WIDTH-1:0]             cv_valid_i,        // slot valid
  input  logic                                cv_en_i,           // EN registered with them
  input  logic [RETIRE_WIDTH-1:0][PC_W-1:0]   cv_pc_i,           // pc or epc
  input  itype_e [RETIRE_WIDTH-1:0]           cv_itype_i,        // instruction type
  input  priv_e [RETIRE_WIDTH-1:0]            cv_priv_i,         // privilege level
  input  logic [RETIRE_WIDTH-1:0][CAUSE_W-1:0] cv_cause_i,       // trap cause
  input  logic [RETIRE_WIDTH-1:0]             cv_cond_i,         // filter conditions hold
  input  trace_off_e [RETIRE_WIDTH-1:0]       cv_reason_i,       // first failing condition
  input  logic [RETIRE_WIDTH-1:0]             cv_start_i,        // retired at START
  input  logic [RETIRE_WIDTH-1:0]             cv_stop_i,         // retired at STOP
  input  logic [TS_W-1:0]                     cv_ts_i,           // the slots' cycle
  input  logic [TS_W-1:0]                     now_ts_i,          // this stage's cycle
  // configuration
  input  logic [CFG16_W-1:0]                  sync_period_i,     // ITE_SYNC_PERIOD
  input  logic                                start_en_i,        // ITE_SS_CTRL.START_EN
  // flush requests
  input  logic                                flush_if_req_i,    // flush interface pulse
  input  logic                                flush_if_sync_i,   // with SYNC_END
  input  logic                                flush_reg_req_i,   // ITE_FLUSH write pulse
  input  logic                                flush_reg_sync_i,  // with SYNC_END
  input  logic                                flush_dis_req_i,   // EN cleared: with SYNC_END
  // record buffer write
  input  logic [NW:0]                         free_ge_i,         // bit k: k entries free
  output logic [$clog2(NW+1)-1:0]             wr_num_o,          // entries written
  output ite_entry_t [NW-1:0]                 wr_entry_o,        // entries, packed
  // status
  output logic                                active_o,          // slots or a flush waiting
  output logic                                ovf_start_o,       // pulse: overflow began
  output logic                                ovf_msg_o,         // pulse: OVERFLOW written
  output logic [$clog2(2*RETIRE_WIDTH+1)-1:0] drop_num_o,        // events dropped now
  output logic                                fl_reg_wait_o,     // register flush waits
  output logic                                fl_reg_wr_o,       // pulse: its entry written
  output logic                                dis_wait_o,        // disable's flush waits
  output logic                                ovf_o,             // overflow open
  output logic                                on_o,              // trace state on
  output logic                                ss_o,              // start/stop state
  output logic [$clog2(RETIRE_WIDTH+1)-1:0]   off_num_o,         // TRACE_OFF written now
  output trace_off_e                          off_reason_o       // reason of the last one
);

  localparam int unsigned NC = RETIRE_WIDTH + 2;  // candidate entries per cycle
  localparam int unsigned NUM_W = $clog2(NW + 1);
  localparam int unsigned DROP_W = $clog2(2 * RETIRE_WIDTH + 1);
  // The event count is one bit wider than ITE_SYNC_PERIOD: it is held at the period once it
  // reaches it (a trap slot defers the SYNC point to the next retired instruction), a slot
  // adds at most 2, so it never wraps; it is held at 0 while periodic SYNC is off.
  localparam int unsigned CNT_W = CFG16_W + 1;
  localparam int unsigned NADD = 2 * RETIRE_WIDTH;  // events a cycle adds at most

  if (NW != RETIRE_WIDTH + 1) begin : g_nw_chk
    $error("idl_ite_filter: NW must be RETIRE_WIDTH + 1");
  end

  localparam int unsigned OFF_W = $clog2(RETIRE_WIDTH + 1);

  logic fl_dis_q;  // the flush of a disable waits

  // ---------------------------------------------------------------------------------------
  // Filter state
  // ---------------------------------------------------------------------------------------
  logic                 en_q;          // cv_en_i in the previous cycle (enable edge)
  logic                 pend_q;        // a discontinuity or trap waits for its target
  logic                 pend_trap_q;   // the pending event is a trap
  logic                 pend_irq_q;    // pending trap is an interrupt
  logic [CAUSE_W-1:0]   pend_cause_q;  // pending trap cause
  logic [PC_W-1:0]      pend_addr_q;   // branch address or epc of the pending event
  logic                 lpriv_vld_q;   // lpriv_q is known since the last SYNC_START
  priv_e                lpriv_q;       // privilege of the last retired instruction
  logic [PC_W-1:0]      lpc_q;         // pc of the last retired instruction
  logic                 start_q;       // a restarting SYNC_START is due
  logic                 started_q;     // SYNC_START written since enable, OVERFLOW, SYNC_END
  logic [CNT_W-1:0]     evcnt_q;       // events since the last SYNC (held 0 if no period)
  logic                 ovf_q;         // overflow: entries are being dropped
  logic [OVF_CNT_W-1:0] ovf_cnt_q;     // events dropped in this overflow
  logic                 fl_if_q;       // flush interface request waiting
  logic                 fl_reg_q;      // register flush waiting (ITE_FLUSH or disable)
  logic                 fl_sync_q;     // a waiting request asks for SYNC_END
  logic                 fl_dis_d;      // next fl_dis_q
  logic                 on_q;          // trace state: the last slot was traced
  logic                 ss_q;          // start/stop state
  logic                 lpriv_any_q;   // a retired instruction was seen since the enable

  // next-state values
  logic                 pend_d;
  logic                 pend_trap_d;
  logic                 pend_irq_d;
  logic [CAUSE_W-1:0]   pend_cause_d;
  logic [PC_W-1:0]      pend_addr_d;
  logic                 lpriv_vld_d;
  priv_e                lpriv_d;
  logic [PC_W-1:0]      lpc_d;
  logic                 start_d;
  logic                 started_d;
  logic [CNT_W-1:0]     evcnt_d;
  logic                 ovf_d;
  logic [OVF_CNT_W-1:0] ovf_cnt_d;
  logic                 fl_if_d;
  logic                 fl_reg_d;
  logic                 fl_sync_d;
  logic                 on_d;
  logic                 ss_d;
  logic                 lpriv_any_d;

  // ---------------------------------------------------------------------------------------
  // Start of cycle: enable edge and overflow exit act before this cycle's slots. While EN is
  // 0 no slot arrives and the state waits for the enable edge, which restarts; the pending
  // event is kept until then, so a flush with SYNC that is written after EN fell (the
  // disable's own flush when it had to wait) still carries a pending trap.
  // ---------------------------------------------------------------------------------------
  logic en_rise;
  logic ovf_exit;   // OVERFLOW marker is written this cycle
  logic restart;    // pending event discarded and a SYNC_START due, from this cycle on

  assign en_rise  = cv_en_i && !en_q;
  assign ovf_exit = ovf_q && free_ge_i[NW];
  assign restart  = ovf_exit || en_rise;

  // ---------------------------------------------------------------------------------------
  // Periodic SYNC count, precomputed: the slots of a cycle add at most NADD events to the
  // registered count, so every sum the slot chain can reach, and its compare with
  // ITE_SYNC_PERIOD, is formed from registers beside the chain, which only selects among
  // them. The chain carries the count as a base (evcnt_q, 0 after a SYNC point, or the
  // period once reached) and the events added since.
  // ---------------------------------------------------------------------------------------
  logic                     per_on;    // periodic SYNC enabled (ITE_SYNC_PERIOD != 0)
  logic [NADD:0][CNT_W-1:0] ev_sum;    // evcnt_q + j
  logic [NADD:0]            ev_reach;  // evcnt_q + j reaches the period
  logic [NADD:0]            per_le;    // the period is at most j (count restarted from 0)

  assign per_on = (sync_period_i != '0);

  for (genvar j = 0; j <= NADD; j++) begin : g_ev_pre
    assign ev_sum[j]   = evcnt_q + CNT_W'(j);
    assign ev_reach[j] = (ev_sum[j] >= CNT_W'(sync_period_i));
    assign per_le[j]   = (sync_period_i <= CFG16_W'(j));
  end

  // Bit idx of vec (idx never exceeds NADD here), as an AND-OR select.
  function automatic logic pick(input logic [NADD:0] vec, input logic [DROP_W-1:0] idx);
    pick = 1'b0;
    for (int unsigned j = 0; j <= NADD; j++) begin
      pick = pick | (vec[j] && (32'(idx) == j));
    end
  endfunction

  // Entry j of ev_sum (j never exceeds NADD here), as an AND-OR select.
  function automatic logic [CNT_W-1:0] pick_sum(input logic [NADD:0][CNT_W-1:0] sums,
                                                input logic [DROP_W-1:0] idx);
    pick_sum = '0;
    for (int unsigned j = 0; j <= NADD; j++) begin
      pick_sum = pick_sum | (sums[j] & {CNT_W{32'(idx) == j}});
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Slot chain: each slot sees the state left by the slots before it in the same cycle. The
  // filter adds the trace state (on), the start/stop state (ss) and the started flag to the
  // chain; the conditions and the start and stop hits come registered from idl_ite_fcmp.
  // A retired instruction is traced when its condition holds and ss (after its own start
  // point) is 1, a trap slot when on is 1 and its condition holds. An untraced slot while on
  // is 1 is a failing slot, a traced retired instruction at STOP a stop point: both are off
  // points, whose entry carries TRACE_OFF and SYNC_END when a SYNC_START was written since
  // the restart, and which set the restart flag. A traced retired instruction while on is 0
  // is an on point, always a SYNC_START point (on is 0 only with the restart flag set).
  // Pairing and privilege tracking follow every slot, traced or not.
  // ---------------------------------------------------------------------------------------
  logic [RETIRE_WIDTH-1:0]  slot_v;      // slot processed
  logic [RETIRE_WIDTH-1:0]  slot_need;   // slot has something to write
  logic [RETIRE_WIDTH-1:0]  slot_ev;     // slot completes an event
  logic [RETIRE_WIDTH-1:0]  slot_pchg;   // slot changes privilege
  logic [RETIRE_WIDTH-1:0]  slot_sync;   // slot is a SYNC_START point
  logic [RETIRE_WIDTH-1:0]  slot_onp;    // on point with a privilege change: PRIV after SYNC
  logic [RETIRE_WIDTH-1:0]  slot_off;    // off point whose off records are written
  logic [RETIRE_WIDTH-1:0]  slot_otrap;  // failing slot carrying the pending trap
  ite_entry_t [RETIRE_WIDTH-1:0] slot_entry;

  // running state through the slot chain
  logic                 c_pend;
  logic                 c_pend_trap;
  logic                 c_pend_irq;
  logic [CAUSE_W-1:0]   c_pend_cause;
  logic [PC_W-1:0]      c_pend_addr;
  logic                 c_lpriv_vld;
  logic                 c_lpriv_any;
  priv_e                c_lpriv;
  logic [PC_W-1:0]      c_lpc;
  logic                 c_start;
  logic                 c_started;   // a SYNC_START written since the restart
  logic                 c_on;
  logic                 c_ss;
  logic                 c_cnt_zero;  // event count restarted from 0 at a slot this cycle
  logic                 c_cnt_held;  // event count held at the period
  logic [DROP_W-1:0]    c_cnt_add;   // events added to the base since
  logic [DROP_W-1:0]    c_cnt_sum;   // the same, including this slot's
  logic                 c_reach;
  logic                 c_is_trap;
  logic                 c_is_disc;
  logic                 c_ss_b;      // ss after the slot's start point
  logic                 c_traced;    // the slot is traced
  logic                 c_stop_pt;   // the slot is a stop point
  logic                 c_fail;      // the slot is a failing slot
  logic                 c_started_s; // started, including the slot's SYNC_START
  logic [DROP_W-1:0]    ev_num;      // events (completions and privilege changes) this cycle

  always_comb begin
    c_pend       = pend_q && !restart;
    c_pend_trap  = pend_trap_q;
    c_pend_irq   = pend_irq_q;
    c_pend_cause = pend_cause_q;
    c_pend_addr  = pend_addr_q;
    c_lpriv_vld  = lpriv_vld_q && !restart;
    c_lpriv_any  = lpriv_any_q && !en_rise;
    c_lpriv      = lpriv_q;
    c_lpc        = lpc_q;
    c_start      = start_q || restart;
    c_started    = started_q && !restart;
    // at an enable tracing is off, and ss waits for a start point when one is enabled
    c_on         = on_q && !en_rise;
    c_ss         = en_rise ? !start_en_i : ss_q;
    c_cnt_zero   = 1'b0;
    c_cnt_held   = 1'b0;
    c_cnt_add    = '0;
    c_cnt_sum    = '0;
    c_reach      = 1'b0;
    c_is_trap    = 1'b0;
    c_is_disc    = 1'b0;
    c_ss_b       = 1'b0;
    c_traced     = 1'b0;
    c_stop_pt    = 1'b0;
    c_fail       = 1'b0;
    c_started_s  = 1'b0;
    ev_num       = '0;
    slot_v       = cv_valid_i;
    slot_ev      = '0;
    slot_pchg    = '0;
    slot_sync    = '0;
    slot_onp     = '0;
    slot_off     = '0;
    slot_otrap   = '0;
    slot_entry   = '0;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      c_is_trap = (cv_itype_i[k] == ITYPE_EXC) || (cv_itype_i[k] == ITYPE_INT);
      c_is_disc = (cv_itype_i[k] == ITYPE_BR_T) || (cv_itype_i[k] == ITYPE_JUMP) ||
                  (cv_itype_i[k] == ITYPE_JUMP_IND) || (cv_itype_i[k] == ITYPE_XRET);
      if (slot_v[k]) begin
        // which slots are traced; cv_start_i and cv_stop_i are set for retired ones only
        c_ss_b    = c_ss || cv_start_i[k];
        c_traced  = cv_cond_i[k] && (c_is_trap ? c_on : c_ss_b);
        c_stop_pt = c_traced && cv_stop_i[k];
        c_fail    = !c_traced && c_on;
        // completion of the pending event and privilege change, at traced slots only;
        // discarded while a restart SYNC_START is due (also at its own slot), since the
        // decoder has no state for them
        slot_ev[k]    = c_traced && c_pend && !c_start;
        slot_pchg[k]  = c_traced && !c_is_trap && c_lpriv_vld && !c_start &&
                        (cv_priv_i[k] != c_lpriv);
        // a failing slot completes a pending trap as TRAP with unknown handler (when its off
        // records are written); a pending discontinuity is covered by the SYNC_END
        slot_otrap[k] = c_fail && c_started && c_pend && c_pend_trap && !c_start;
        ev_num        = ev_num + DROP_W'(slot_ev[k]) + DROP_W'(slot_pchg[k]) +
                        DROP_W'(slot_otrap[k]);
        // the event count including this slot's events reaches the period
        c_cnt_sum    = c_cnt_add + DROP_W'(slot_ev[k]) + DROP_W'(slot_pchg[k]);
        c_reach      = per_on && (c_cnt_held || (c_cnt_zero ? pick(per_le, c_cnt_sum) :
                                                 pick(ev_reach, c_cnt_sum)));
        // SYNC point: a restart, or SYNC_PERIOD events counted including this slot's; a trap
        // slot passes it on to the next retired instruction
        slot_sync[k] = c_traced && !c_is_trap && (c_start || c_reach);
        // on point: PRIV after its SYNC_START when the level differs from the last retired
        // instruction's since the enable (traced or not)
        slot_onp[k]  = c_traced && !c_is_trap && !c_on && c_lpriv_any &&
                       (cv_priv_i[k] != c_lpriv);
        c_started_s  = c_started || slot_sync[k];
        slot_off[k]  = (c_stop_pt || c_fail) && c_started_s;
        slot_entry[k].ev         = slot_ev[k] || slot_otrap[k];
        slot_entry[k].ev_trap    = c_pend_trap;
        slot_entry[k].ev_nh      = slot_otrap[k];
        slot_entry[k].irq        = c_pend_irq;
        slot_entry[k].cause      = c_pend_cause;
        slot_entry[k].a0         = c_pend_addr;
        // a failing slot's SYNC_END names the last traced retired instruction: while on is
        // 1 that is the last retired one
        slot_entry[k].a1         = c_fail ? c_lpc : cv_pc_i[k];
        slot_entry[k].priv       = c_fail ? c_lpriv : cv_priv_i[k];
        slot_entry[k].priv_chg   = slot_pchg[k];
        slot_entry[k].sync       = slot_sync[k];
        slot_entry[k].on_priv    = slot_onp[k];
        slot_entry[k].off        = slot_off[k];
        slot_entry[k].off_reason = c_stop_pt ? OFF_STOP : cv_reason_i[k];
        slot_entry[k].ts         = cv_ts_i;
        // state after the slot: the count restarts at a SYNC point (and stays 0 while
        // periodic SYNC is off), is held at the period once reached, else adds the events
        if (slot_sync[k] || !per_on) begin
          c_cnt_zero = 1'b1;
          c_cnt_held = 1'b0;
          c_cnt_add  = '0;
        end else if (c_reach) begin
          c_cnt_held = 1'b1;
          c_cnt_add  = '0;
        end else begin
          c_cnt_add = c_cnt_sum;
        end
        // a SYNC point clears a due restart, an off point sets it (whether or not its
        // records are written), so the next on point is a SYNC_START point
        c_start   = (c_start && !slot_sync[k]) || c_stop_pt || c_fail;
        c_started = c_started_s && !slot_off[k];
        c_on      = c_traced && !c_stop_pt;
        if (!c_is_trap) begin
          c_ss        = c_ss_b && !cv_stop_i[k];
          c_lpriv     = cv_priv_i[k];
          c_lpriv_vld = 1'b1;
          c_lpriv_any = 1'b1;
          c_lpc       = cv_pc_i[k];
        end
        c_pend = c_is_trap || c_is_disc;
        if (c_is_trap || c_is_disc) begin
          c_pend_trap  = c_is_trap;
          c_pend_irq   = (cv_itype_i[k] == ITYPE_INT);
          c_pend_cause = cv_cause_i[k];
          c_pend_addr  = cv_pc_i[k];
        end
      end
    end
    slot_need = slot_ev | slot_pchg | slot_sync | slot_onp | slot_off;
  end

  // event count after the cycle's slots
  logic [CNT_W-1:0] c_evcnt;

  always_comb begin
    if (c_cnt_held) begin
      c_evcnt = CNT_W'(sync_period_i);
    end else if (c_cnt_zero) begin
      c_evcnt = CNT_W'(c_cnt_add);
    end else begin
      c_evcnt = pick_sum(ev_sum, c_cnt_add);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Space check and overflow: the slots' entries of a cycle are written all or none
  // ---------------------------------------------------------------------------------------
  logic [NUM_W-1:0]        need_num;   // entries the slots need this cycle
  logic                    cyc_fit;    // they are written
  logic                    cyc_drop;   // they are dropped
  logic [RETIRE_WIDTH-1:0] slot_wr;    // slot entry written
  logic                    ovf_begin;  // an overflow opens this cycle

  always_comb begin
    need_num = '0;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      need_num = need_num + NUM_W'(slot_need[k]);
    end
  end

  // In the exit cycle the marker and at most RETIRE_WIDTH entries fit in the NW free ones.
  assign cyc_fit   = (!ovf_q || ovf_exit) && free_ge_i[need_num];
  assign cyc_drop  = (need_num != '0) && !cyc_fit;
  assign ovf_begin = !ovf_q && cyc_drop;
  assign slot_wr   = slot_need & {RETIRE_WIDTH{cyc_fit}};

  // events lost with the dropped entries (SYNC points are not counted)
  assign drop_num_o = cyc_drop ? ev_num : '0;

  // ---------------------------------------------------------------------------------------
  // Flush: an entry behind the cycle's slots when it fits; while an overflow is open the
  // request waits and is ended by the OVERFLOW marker, with no SYNC_END (no SYNC_START has
  // been written since that OVERFLOW). The request of a disable arrives in the cycle of the
  // last slots sampled with EN set and is an ITE_FLUSH request with SYNC from there on.
  // ---------------------------------------------------------------------------------------
  logic fl_want;      // a flush request is waiting or arrives now
  logic fl_sync;      // it asks for SYNC_END
  logic fl_if_any;    // it includes a flush-interface request
  logic fl_reg_any;   // it includes an ITE_FLUSH request
  logic fl_write;     // the flush entry is written this cycle
  logic fl_with_ovf;  // the OVERFLOW marker written this cycle ends the flush
  logic fl_started;   // a SYNC_START was written since the restart, after the slots
  logic fl_end;       // the flush entry emits SYNC_END
  logic fl_trap;      // the flush entry carries the pending trap

  assign fl_if_any   = fl_if_q || flush_if_req_i;
  assign fl_reg_any  = fl_reg_q || flush_reg_req_i || flush_dis_req_i;
  assign fl_want     = fl_if_any || fl_reg_any;
  assign fl_sync     = fl_sync_q || (flush_if_req_i && flush_if_sync_i) ||
                       (flush_reg_req_i && flush_reg_sync_i) || flush_dis_req_i;
  assign fl_with_ovf = fl_want && ovf_exit;
  assign fl_write    = fl_want && !ovf_q && free_ge_i[need_num+1'b1];
  // Read only with fl_write, which implies that the cycle's slot entries are written.
  assign fl_started  = c_started;
  assign fl_end      = fl_sync && fl_started;
  assign fl_trap     = fl_end && c_pend && c_pend_trap && !c_start;

  // ---------------------------------------------------------------------------------------
  // Entries: candidates in order {OVERFLOW, slot 0..RW-1, flush}. A cycle writes all of its
  // slot entries or none, so the position of each candidate follows from the slots' needs
  // and ovf_q alone: the marker at 0, slot k behind the marker (written with slots only in
  // the exit cycle) and the earlier slots that need an entry, the flush entry (never with
  // ovf_q) behind all slots. The free-space flags then only decide wr_num_o.
  // ---------------------------------------------------------------------------------------
  logic [NC-1:0]                  cand_on;   // candidate present (written if wr_num_o covers it)
  ite_entry_t [NC-1:0]            cand;      // candidate entries
  logic [NC-1:0][NUM_W-1:0]       cand_pos;  // its position among the entries written

  always_comb begin
    cand                  = '0;
    cand[0].ovf           = 1'b1;
    cand[0].flush_if      = fl_with_ovf && fl_if_any;
    cand[0].flush_reg     = fl_with_ovf && fl_reg_any;
    cand[0].a0            = PC_W'(ovf_cnt_q);
    // the slots' cycle: the marker is ahead of them (a later cycle would stamp it above the
    // SYNC_START behind it)
    cand[0].ts            = cv_ts_i;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      cand[k+1] = slot_entry[k];
    end
    cand[NC-1].flush      = 1'b1;
    cand[NC-1].flush_sync = fl_end;
    cand[NC-1].flush_if   = fl_if_any;
    cand[NC-1].flush_reg  = fl_reg_any;
    cand[NC-1].ev         = fl_trap;
    cand[NC-1].ev_trap    = 1'b1;
    cand[NC-1].irq        = c_pend_irq;
    cand[NC-1].cause      = c_pend_cause;
    cand[NC-1].a0         = c_pend_addr;
    cand[NC-1].a1         = c_lpc;
    cand[NC-1].priv       = c_lpriv;
    cand[NC-1].ts         = now_ts_i;
  end

  always_comb begin
    logic [NUM_W-1:0] pos;
    pos         = NUM_W'(ovf_q);
    cand_on     = '0;
    cand_pos    = '0;
    cand_on[0]  = ovf_q;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      cand_on[k+1]  = slot_need[k];
      cand_pos[k+1] = pos;
      pos           = pos + NUM_W'(slot_need[k]);
    end
    cand_on[NC-1]  = fl_want && !ovf_q;
    cand_pos[NC-1] = pos;
  end

  // Place the candidates (at most one per position) and count the entries written: the
  // marker and the slots in the exit cycle, else the slots when they fit and the flush entry
  // when it fits behind them (the marker and a flush entry never share a cycle).
  always_comb begin
    wr_entry_o = '0;
    for (int unsigned p = 0; p < NW; p++) begin
      for (int unsigned j = 0; j < NC; j++) begin
        wr_entry_o[p] = wr_entry_o[p] |
          (cand[j] & {$bits(ite_entry_t) {cand_on[j] && (32'(cand_pos[j]) == p)}});
      end
    end
    wr_num_o = cyc_fit ? (NUM_W'(ovf_exit) + need_num + NUM_W'(fl_write)) : '0;
  end

  // ---------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------
  // pairing and privilege tracking follow the slot chain, also while dropping
  always_comb begin
    pend_d       = c_pend;
    pend_trap_d  = c_pend_trap;
    pend_irq_d   = c_pend_irq;
    pend_cause_d = c_pend_cause;
    pend_addr_d  = c_pend_addr;
    lpriv_vld_d  = c_lpriv_vld;
    lpriv_d      = c_lpriv;
    lpc_d        = c_lpc;
    evcnt_d      = c_evcnt;
    start_d      = c_start;
    // the started flag follows the slot chain also in a dropping cycle, as if its entries
    // were written: a TRAP with unknown handler met while dropping is then counted exactly
    // when the stream without the overflow carries it. Nothing written reads the flag while
    // the overflow is open (no flush entry is written then), and the OVERFLOW marker's
    // restart clears it.
    started_d    = c_started;
    on_d         = c_on;
    ss_d         = c_ss;
    lpriv_any_d  = c_lpriv_any;
    // a SYNC_END discards a pending discontinuity (a pending trap went into the flush entry)
    // and restarts the decoder
    if (fl_write && fl_end) begin
      pend_d      = 1'b0;
      start_d     = 1'b1;
      started_d   = 1'b0;
      lpriv_vld_d = 1'b0;
    end
  end

  // Overflow episode and its dropped-event count, saturating. The sums ovf_cnt_q + j are
  // formed from the register beside the slot chain and selected by the late drop number.
  // A cycle that writes the marker drops nothing (the marker needs NW free entries, more
  // than the slots need), so the count restarts at 0 there.
  logic [NADD:0][OVF_CNT_W-1:0] ovf_cnt_inc;  // ovf_cnt_q + j, saturating

  assign ovf_cnt_inc[0] = ovf_cnt_q;

  for (genvar j = 1; j <= NADD; j++) begin : g_ovf_inc
    assign ovf_cnt_inc[j] = (ovf_cnt_q > ~OVF_CNT_W'(j)) ? '1 : ovf_cnt_q + OVF_CNT_W'(j);
  end

  always_comb begin
    ovf_d     = (ovf_q && !ovf_exit) || ovf_begin;
    ovf_cnt_d = '0;
    if (!ovf_exit) begin
      for (int unsigned j = 0; j <= NADD; j++) begin
        ovf_cnt_d = ovf_cnt_d | (ovf_cnt_inc[j] & {OVF_CNT_W{32'(drop_num_o) == j}});
      end
    end
  end

  // flush requests wait here until their entry or the OVERFLOW marker is written
  always_comb begin
    fl_if_d   = fl_if_any && !(fl_write || fl_with_ovf);
    fl_reg_d  = fl_reg_any && !(fl_write || fl_with_ovf);
    fl_sync_d = fl_sync && !(fl_write || fl_with_ovf);
    fl_dis_d  = (fl_dis_q || flush_dis_req_i) && !(fl_write || fl_with_ovf);
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_q        <= 1'b0;
      pend_q      <= 1'b0;
      lpriv_vld_q <= 1'b0;
      lpriv_q     <= PRIV_M;
      lpc_q       <= '0;
      start_q     <= 1'b1;
      started_q   <= 1'b0;
      evcnt_q     <= '0;
      ovf_q       <= 1'b0;
      ovf_cnt_q   <= '0;
      fl_if_q     <= 1'b0;
      fl_reg_q    <= 1'b0;
      fl_sync_q   <= 1'b0;
      fl_dis_q    <= 1'b0;
      on_q        <= 1'b0;
      ss_q        <= 1'b0;
      lpriv_any_q <= 1'b0;
    end else begin
      en_q        <= cv_en_i;
      pend_q      <= pend_d;
      lpriv_vld_q <= lpriv_vld_d;
      lpriv_q     <= lpriv_d;
      lpc_q       <= lpc_d;
      start_q     <= start_d;
      started_q   <= started_d;
      evcnt_q     <= evcnt_d;
      ovf_q       <= ovf_d;
      ovf_cnt_q   <= ovf_cnt_d;
      fl_if_q     <= fl_if_d;
      fl_reg_q    <= fl_reg_d;
      fl_sync_q   <= fl_sync_d;
      fl_dis_q    <= fl_dis_d;
      on_q        <= on_d;
      ss_q        <= ss_d;
      lpriv_any_q <= lpriv_any_d;
    end
  end

  // pending-event payload: datapath, loaded when a slot starts a new pending event
  always_ff @(posedge clk_i) begin
    if (|slot_v) begin
      pend_trap_q  <= pend_trap_d;
      pend_irq_q   <= pend_irq_d;
      pend_cause_q <= pend_cause_d;
      pend_addr_q  <= pend_addr_d;
    end
  end

  assign active_o      = (|cv_valid_i) || fl_if_q || fl_reg_q || ovf_q;
  assign ovf_start_o   = ovf_begin;
  assign ovf_msg_o     = ovf_exit;
  // TRACE_OFF records written this cycle, and the reason of the last of them
  always_comb begin
    off_num_o    = '0;
    off_reason_o = OFF_RANGE;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      if (slot_off[k] && slot_wr[k]) begin
        off_num_o    = off_num_o + OFF_W'(1);
        off_reason_o = slot_entry[k].off_reason;
      end
    end
  end

  // A register flush also counts as waiting in the cycle it arrives from the delay flop, so
  // ITE_FLUSH[0] reads 1 without a gap between the request and its entry.
  assign fl_reg_wait_o = fl_reg_q || flush_reg_req_i || flush_dis_req_i;
  assign fl_reg_wr_o   = (fl_write || fl_with_ovf) && fl_reg_any;
  assign dis_wait_o    = fl_dis_q;
  assign ovf_o         = ovf_q;
  assign on_o          = on_q;
  assign ss_o          = ss_q;

endmodule
