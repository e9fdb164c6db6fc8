// idl_ite_filter: stage 1 of the instruction trace encoder, on the ungated core clock.
// Function: registers the RETIRE_WIDTH retirement slots and ITE_CTRL.EN every cycle (ingress
//   register), pairs each discontinuity or trap with its target (the pc of the next valid
//   slot), marks privilege changes and SYNC_START points, and writes one record-buffer entry
//   per slot that carries any of them, in slot order, behind an OVERFLOW marker when one is
//   due and ahead of a flush entry. A cycle whose entries do not all fit in the buffer drops
//   them all and counts their events (overflow); the OVERFLOW marker is written once NW
//   entries are free, the next retired instruction then gets a SYNC_START, and a flush that
//   waited for the marker ends with it. A flush with SYNC_END carries a pending trap, which
//   becomes a TRAP record with unknown handler. Clearing ITE_CTRL.EN requests a flush with
//   SYNC behind the last slots sampled with EN set; until its entry is written no slot is
//   taken, also if EN is set again meanwhile.
// Latency: slots are registered at the clock edge after retirement; their entries are
//   written into the record buffer at the next edge (one cycle in the ingress register).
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
  // retirement ingress
  input  logic [RETIRE_WIDTH-1:0]             rt_valid_i,        // slot valid
  input  logic [RETIRE_WIDTH-1:0][PC_W-1:0]   rt_pc_i,           // pc or epc
  input  itype_e [RETIRE_WIDTH-1:0]           rt_itype_i,        // instruction type
  input  priv_e [RETIRE_WIDTH-1:0]            rt_priv_i,         // privilege level
  input  logic [RETIRE_WIDTH-1:0][CAUSE_W-1:0] rt_cause_i,       // trap cause
  input  logic [TS_W-1:0]                     ts_i,              // timestamp, core domain
  // configuration
  input  logic                                en_i,              // ITE_CTRL.EN
  input  logic [CFG16_W-1:0]                  sync_period_i,     // ITE_SYNC_PERIOD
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
  output logic                                fl_reg_wr_o        // pulse: its entry written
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

  // ---------------------------------------------------------------------------------------
  // Ingress register (stays clocked: the first slot after idle is not lost). EN is registered
  // with the slots, so every slot sampled while EN is set is traced, also in the cycle in
  // which EN falls. While the flush requested by clearing EN waits for its entry, no slot is
  // taken even if EN is set again: slots of the new enable would otherwise be written ahead
  // of the SYNC_END that ends the previous one. The enable then takes effect once the entry
  // is written.
  // ---------------------------------------------------------------------------------------
  logic                                 fl_dis_q;    // the flush of a disable waits
  logic                                 in_on;       // slots are taken this cycle
  logic [RETIRE_WIDTH-1:0]              in_valid_q;
  logic                                 in_en_q;
  logic [RETIRE_WIDTH-1:0][PC_W-1:0]    in_pc_q;
  itype_e [RETIRE_WIDTH-1:0]            in_itype_q;
  priv_e [RETIRE_WIDTH-1:0]             in_priv_q;
  logic [RETIRE_WIDTH-1:0][CAUSE_W-1:0] in_cause_q;
  logic [TS_W-1:0]                      in_ts_q;

  assign in_on = en_i && !fl_dis_q;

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

  // ---------------------------------------------------------------------------------------
  // Filter state
  // ---------------------------------------------------------------------------------------
  logic                 en_q;          // in_en_q in the previous cycle (enable edge)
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
  logic                 fl_dis_d;      // next fl_dis_q (declared with the ingress register)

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

  // The timestamp of the cycle sampled: the slots' retirement cycle, and the timestamp of an
  // OVERFLOW marker written ahead of them. The marker must not take ts_i: the slots behind it
  // retired one cycle earlier, so their SYNC_START would be stamped below the OVERFLOW. It is
  // loaded with valid slots and in every cycle in which an overflow is open or may open in the
  // next one (one needs valid slots in the ingress register), so it is current whenever a
  // marker can be written.
  logic ts_ld;  // in_ts_q loads

  assign ts_ld = ((|rt_valid_i) && in_on) || ovf_q || (|in_valid_q);

  always_ff @(posedge clk_i) begin
    if (ts_ld) begin
      in_ts_q <= ts_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Start of cycle: enable edge and overflow exit act before this cycle's slots. While EN is
  // 0 no slot arrives and the state waits for the enable edge, which restarts; the pending
  // event is kept until then, so a flush with SYNC that is written after EN fell (the
  // disable's own flush when it had to wait) still carries a pending trap.
  // ---------------------------------------------------------------------------------------
  logic en_rise;
  logic ovf_exit;   // OVERFLOW marker is written this cycle
  logic restart;    // pending event discarded and a SYNC_START due, from this cycle on

  assign en_rise  = in_en_q && !en_q;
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
  // Slot chain: each slot sees the state left by the slots before it in the same cycle
  // ---------------------------------------------------------------------------------------
  logic [RETIRE_WIDTH-1:0]  slot_v;      // slot processed
  logic [RETIRE_WIDTH-1:0]  slot_need;   // slot has something to write
  logic [RETIRE_WIDTH-1:0]  slot_ev;     // slot completes an event
  logic [RETIRE_WIDTH-1:0]  slot_pchg;   // slot changes privilege
  logic [RETIRE_WIDTH-1:0]  slot_sync;   // slot is a SYNC_START point
  ite_entry_t [RETIRE_WIDTH-1:0] slot_entry;

  // running state through the slot chain
  logic                 c_pend;
  logic                 c_pend_trap;
  logic                 c_pend_irq;
  logic [CAUSE_W-1:0]   c_pend_cause;
  logic [PC_W-1:0]      c_pend_addr;
  logic                 c_lpriv_vld;
  priv_e                c_lpriv;
  logic [PC_W-1:0]      c_lpc;
  logic                 c_start;
  logic                 c_cnt_zero;  // event count restarted from 0 at a slot this cycle
  logic                 c_cnt_held;  // event count held at the period
  logic [DROP_W-1:0]    c_cnt_add;   // events added to the base since
  logic [DROP_W-1:0]    c_cnt_sum;   // the same, including this slot's
  logic                 c_reach;
  logic                 c_is_trap;
  logic                 c_is_disc;
  logic [DROP_W-1:0]    ev_num;      // events (completions and privilege changes) this cycle

  always_comb begin
    c_pend       = pend_q && !restart;
    c_pend_trap  = pend_trap_q;
    c_pend_irq   = pend_irq_q;
    c_pend_cause = pend_cause_q;
    c_pend_addr  = pend_addr_q;
    c_lpriv_vld  = lpriv_vld_q && !restart;
    c_lpriv      = lpriv_q;
    c_lpc        = lpc_q;
    c_start      = start_q || restart;
    c_cnt_zero   = 1'b0;
    c_cnt_held   = 1'b0;
    c_cnt_add    = '0;
    c_cnt_sum    = '0;
    c_reach      = 1'b0;
    c_is_trap    = 1'b0;
    c_is_disc    = 1'b0;
    ev_num       = '0;
    slot_v       = in_valid_q;
    slot_ev      = '0;
    slot_pchg    = '0;
    slot_sync    = '0;
    slot_entry   = '0;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      c_is_trap = (in_itype_q[k] == ITYPE_EXC) || (in_itype_q[k] == ITYPE_INT);
      c_is_disc = (in_itype_q[k] == ITYPE_BR_T) || (in_itype_q[k] == ITYPE_JUMP) ||
                  (in_itype_q[k] == ITYPE_JUMP_IND) || (in_itype_q[k] == ITYPE_XRET);
      if (slot_v[k]) begin
        // completion of the pending event and privilege change; discarded while a restart
        // SYNC_START is due (also at its own slot), since the decoder has no state for them
        slot_ev[k]   = c_pend && !c_start;
        slot_pchg[k] = !c_is_trap && c_lpriv_vld && !c_start && (in_priv_q[k] != c_lpriv);
        ev_num       = ev_num + DROP_W'(slot_ev[k]) + DROP_W'(slot_pchg[k]);
        // the event count including this slot's events reaches the period
        c_cnt_sum    = c_cnt_add + DROP_W'(slot_ev[k]) + DROP_W'(slot_pchg[k]);
        c_reach      = per_on && (c_cnt_held || (c_cnt_zero ? pick(per_le, c_cnt_sum) :
                                                 pick(ev_reach, c_cnt_sum)));
        // SYNC point: a restart, or SYNC_PERIOD events counted including this slot's; a trap
        // slot passes it on to the next retired instruction
        slot_sync[k] = !c_is_trap && (c_start || c_reach);
        slot_entry[k].ev       = slot_ev[k];
        slot_entry[k].ev_trap  = c_pend_trap;
        slot_entry[k].irq      = c_pend_irq;
        slot_entry[k].cause    = c_pend_cause;
        slot_entry[k].a0       = c_pend_addr;
        slot_entry[k].a1       = in_pc_q[k];
        slot_entry[k].priv     = in_priv_q[k];
        slot_entry[k].priv_chg = slot_pchg[k];
        slot_entry[k].sync     = slot_sync[k];
        slot_entry[k].ts       = in_ts_q;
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
        // a SYNC point clears a due restart; while one is due every non-trap slot is one
        c_start = c_start && c_is_trap;
        if (!c_is_trap) begin
          c_lpriv     = in_priv_q[k];
          c_lpriv_vld = 1'b1;
          c_lpc       = in_pc_q[k];
        end
        c_pend = c_is_trap || c_is_disc;
        if (c_is_trap || c_is_disc) begin
          c_pend_trap  = c_is_trap;
          c_pend_irq   = (in_itype_q[k] == ITYPE_INT);
          c_pend_cause = in_cause_q[k];
          c_pend_addr  = in_pc_q[k];
        end
      end
    end
    slot_need = slot_ev | slot_pchg | slot_sync;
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
  logic fl_started;   // a SYNC_START was written since enable, OVERFLOW or SYNC_END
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
  assign fl_started  = (started_q && !en_rise) || (|slot_sync);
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
    cand[0].ts            = in_ts_q;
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
    cand[NC-1].ts         = ts_i;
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
    started_d    = (started_q && !en_rise && !ovf_exit) || (|(slot_sync & slot_wr));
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
    end else begin
      en_q        <= in_en_q;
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

  assign active_o      = (|in_valid_q) || fl_if_q || fl_reg_q || ovf_q;
  assign ovf_start_o   = ovf_begin;
  assign ovf_msg_o     = ovf_exit;
  assign fl_reg_wait_o = fl_reg_q;
  assign fl_reg_wr_o   = (fl_write || fl_with_ovf) && fl_reg_any;

endmodule
