// idl_ite_filter: stage 1 of the instruction trace encoder, on the ungated core clock.
// Function: registers the RETIRE_WIDTH retirement slots every cycle (ingress register),
//   pairs each discontinuity or trap with its target (the pc of the next valid slot), marks
//   privilege changes and SYNC_START points, and writes one record-buffer entry per slot
//   that carries any of them, in slot order, behind an OVERFLOW marker when one is due and
//   ahead of a flush request. When the buffer lacks space the entry and every later one are
//   dropped and counted (overflow); the OVERFLOW marker is written once NW entries are
//   free, and the next retired instruction then gets a SYNC_START.
// Latency: slots are registered at the clock edge after retirement; their entries are
//   written into the record buffer at the next edge (one cycle in the ingress register).
// Handshakes: none toward the core (no ready). Toward the record buffer, wr_num_o entries
//   (0..NW, packed from index 0) are written per cycle; free_i is the buffer's registered
//   free count, so a write never exceeds the space.
module idl_ite_filter
  import idl_pkg::*;
  import idl_ite_pkg::*;
#(
  parameter int unsigned RETIRE_WIDTH = 2,                 // slots per cycle
  parameter int unsigned NW           = RETIRE_WIDTH + 1,  // buffer writes per cycle
  parameter int unsigned FREE_W       = 5                  // width of free_i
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
  // record buffer write
  input  logic [FREE_W-1:0]                   free_i,            // free entries
  output logic [$clog2(NW+1)-1:0]             wr_num_o,          // entries written
  output ite_entry_t [NW-1:0]                 wr_entry_o,        // entries, packed
  // status
  output logic                                active_o,          // slots or a flush waiting
  output logic                                ovf_start_o,       // pulse: overflow began
  output logic                                ovf_msg_o,         // pulse: OVERFLOW written
  output logic [$clog2(2*RETIRE_WIDTH+1)-1:0] drop_num_o         // events dropped now
);

  localparam int unsigned NC = RETIRE_WIDTH + 2;  // candidate entries per cycle
  localparam int unsigned NUM_W = $clog2(NW + 1);
  localparam int unsigned DROP_W = $clog2(2 * RETIRE_WIDTH + 1);
  localparam int unsigned POS_W = $clog2(NC + 1);
  // The event count is one bit wider than ITE_SYNC_PERIOD: a slot adds at most 2 to a count
  // below the period, so it cannot wrap; it is held at 0 while periodic SYNC is off.
  localparam int unsigned CNT_W = CFG16_W + 1;

  if (NW != RETIRE_WIDTH + 1) begin : g_nw_chk
    $error("idl_ite_filter: NW must be RETIRE_WIDTH + 1");
  end
  if ((1 << FREE_W) <= NW) begin : g_free_chk
    $error("idl_ite_filter: FREE_W too small for NW");
  end

  // ---------------------------------------------------------------------------------------
  // Ingress register (stays clocked: the first slot after idle is not lost)
  // ---------------------------------------------------------------------------------------
  logic [RETIRE_WIDTH-1:0]              in_valid_q;
  logic [RETIRE_WIDTH-1:0][PC_W-1:0]    in_pc_q;
  itype_e [RETIRE_WIDTH-1:0]            in_itype_q;
  priv_e [RETIRE_WIDTH-1:0]             in_priv_q;
  logic [RETIRE_WIDTH-1:0][CAUSE_W-1:0] in_cause_q;
  logic [TS_W-1:0]                      in_ts_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= rt_valid_i & {RETIRE_WIDTH{en_i}};
    end
  end

  for (genvar k = 0; k < RETIRE_WIDTH; k++) begin : g_ingress
    always_ff @(posedge clk_i) begin
      if (rt_valid_i[k] && en_i) begin
        in_pc_q[k]    <= rt_pc_i[k];
        in_itype_q[k] <= rt_itype_i[k];
        in_priv_q[k]  <= rt_priv_i[k];
        in_cause_q[k] <= rt_cause_i[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((|rt_valid_i) && en_i) begin
      in_ts_q <= ts_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Filter state
  // ---------------------------------------------------------------------------------------
  logic                 en_q;          // EN in the previous cycle (enable edge)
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
  logic                 fl_reg_q;      // ITE_FLUSH request waiting
  logic                 fl_sync_q;     // a waiting request asks for SYNC_END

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

  // ---------------------------------------------------------------------------------------
  // Start of cycle: enable edge and overflow exit act before this cycle's slots
  // ---------------------------------------------------------------------------------------
  logic en_rise;
  logic ovf_exit;   // OVERFLOW marker is written this cycle
  logic restart;    // pending event discarded and a SYNC_START due, from this cycle on

  assign en_rise   = en_i && !en_q;
  assign ovf_exit  = ovf_q && (free_i >= FREE_W'(NW));
  assign restart = ovf_exit || en_rise || !en_i;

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
  logic [CNT_W-1:0]     c_evcnt;
  logic [CNT_W-1:0]     c_cnt_after;
  logic                 c_is_trap;
  logic                 c_is_disc;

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
    c_evcnt      = evcnt_q;
    c_cnt_after  = '0;
    c_is_trap    = 1'b0;
    c_is_disc    = 1'b0;
    slot_v       = in_valid_q & {RETIRE_WIDTH{en_i}};
    slot_ev      = '0;
    slot_pchg    = '0;
    slot_sync    = '0;
    slot_entry   = '0;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      c_is_trap = (in_itype_q[k] == ITYPE_EXC) || (in_itype_q[k] == ITYPE_INT);
      c_is_disc = (in_itype_q[k] == ITYPE_BR_T) || (in_itype_q[k] == ITYPE_JUMP) ||
                  (in_itype_q[k] == ITYPE_JUMP_IND) || (in_itype_q[k] == ITYPE_XRET);
      if (slot_v[k]) begin
        // completion of the pending event; suppressed while a restart SYNC is due, since
        // the decoder has no state to apply it to
        slot_ev[k]   = c_pend && !c_start;
        slot_pchg[k] = !c_is_trap && c_lpriv_vld && !c_start && (in_priv_q[k] != c_lpriv);
        c_cnt_after  = c_evcnt + CNT_W'(slot_ev[k]) + CNT_W'(slot_pchg[k]);
        if (sync_period_i == '0) begin
          c_cnt_after = '0;
        end
        // SYNC point: a restart, or SYNC_PERIOD events counted including this slot's
        slot_sync[k] = !c_is_trap &&
                       (c_start || ((sync_period_i != '0) &&
                                    (c_cnt_after >= CNT_W'(sync_period_i))));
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
        // state after the slot
        c_evcnt = slot_sync[k] ? '0 : c_cnt_after;
        if (slot_sync[k]) begin
          c_start = 1'b0;
        end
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

  // ---------------------------------------------------------------------------------------
  // Space check and overflow: candidates in order {OVERFLOW, slot 0..RW-1, flush}
  // ---------------------------------------------------------------------------------------
  logic [NC-1:0]           cand_v;     // candidate written
  ite_entry_t [NC-1:0]     cand;       // candidate entries
  logic [RETIRE_WIDTH-1:0] slot_fit;   // slot entry fits in the free space
  logic                    ovf_begin;  // a slot entry does not fit this cycle
  logic                    fl_want;    // a flush request is waiting or arrives now
  logic                    fl_sync;    // it asks for SYNC_END
  logic                    fl_write;   // the flush entry is written this cycle
  logic [POS_W-1:0]        used;       // entries before the flush candidate

  always_comb begin
    used      = POS_W'(ovf_exit);
    slot_fit  = '0;
    ovf_begin = 1'b0;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      if (slot_need[k]) begin
        // once an entry is dropped every later entry of the cycle is dropped too
        slot_fit[k] = !ovf_begin && (!ovf_q || ovf_exit) && (FREE_W'(used) + FREE_W'(1) <= free_i);
        if (slot_fit[k]) begin
          used = used + 1'b1;
        end else begin
          ovf_begin = !ovf_q || ovf_exit;
        end
      end
    end
  end

  assign fl_want  = fl_if_q || fl_reg_q || flush_if_req_i || flush_reg_req_i;
  assign fl_sync  = fl_sync_q || (flush_if_req_i && flush_if_sync_i) ||
                    (flush_reg_req_i && flush_reg_sync_i);
  // a flush waits while an overflow is open, and behind the OVERFLOW marker
  assign fl_write = fl_want && !ovf_q && !ovf_begin &&
                    (FREE_W'(used) + FREE_W'(1) <= free_i);

  always_comb begin
    cand                   = '0;
    cand_v                 = '0;
    cand_v[0]              = ovf_exit;
    cand[0].ovf            = 1'b1;
    cand[0].a0             = PC_W'(ovf_cnt_q);
    cand[0].ts             = ts_i;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      cand_v[k+1] = slot_need[k] && slot_fit[k];
      cand[k+1]   = slot_entry[k];
    end
    cand_v[NC-1]           = fl_write;
    cand[NC-1].flush       = 1'b1;
    cand[NC-1].flush_sync  = fl_sync && ((started_q && !en_rise) || (|(slot_sync & slot_fit)));
    cand[NC-1].flush_if    = fl_if_q || flush_if_req_i;
    cand[NC-1].flush_reg   = fl_reg_q || flush_reg_req_i;
    cand[NC-1].a1          = c_lpc;
    cand[NC-1].priv        = c_lpriv;
    cand[NC-1].ts          = ts_i;
  end

  // Pack the written candidates to positions 0.. (OVERFLOW and flush never share a cycle,
  // so at most NW are written).
  always_comb begin
    logic [NUM_W-1:0] pos;
    pos        = '0;
    wr_entry_o = '0;
    for (int unsigned j = 0; j < NC; j++) begin
      if (cand_v[j] && (pos < NUM_W'(NW))) begin
        wr_entry_o[pos[$clog2(NW)-1:0]] = cand[j];
        pos = pos + 1'b1;
      end
    end
    wr_num_o = pos;
  end

  // events lost with the dropped entries
  always_comb begin
    drop_num_o = '0;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      if (slot_need[k] && !slot_fit[k]) begin
        drop_num_o = drop_num_o + DROP_W'(slot_ev[k]) + DROP_W'(slot_pchg[k]);
      end
    end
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
    started_d    = (started_q && !en_rise) || (|(slot_sync & slot_fit));
    if (ovf_begin) begin
      start_d   = 1'b1;
      started_d = 1'b0;
    end
    // a SYNC_END discards the pending event and restarts the decoder
    if (fl_write && cand[NC-1].flush_sync) begin
      pend_d      = 1'b0;
      start_d     = 1'b1;
      started_d   = 1'b0;
      lpriv_vld_d = 1'b0;
    end
  end

  // overflow episode and its dropped-event count
  always_comb begin
    ovf_d     = (ovf_q && !ovf_exit) || ovf_begin;
    ovf_cnt_d = ovf_exit ? '0 : ovf_cnt_q;
    if (OVF_CNT_W'(drop_num_o) > ~ovf_cnt_d) begin
      ovf_cnt_d = '1;
    end else begin
      ovf_cnt_d = ovf_cnt_d + OVF_CNT_W'(drop_num_o);
    end
  end

  // flush requests wait here until their entry is written
  always_comb begin
    fl_if_d   = (fl_if_q || flush_if_req_i) && !fl_write;
    fl_reg_d  = (fl_reg_q || flush_reg_req_i) && !fl_write;
    fl_sync_d = fl_sync && !fl_write;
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
    end else begin
      en_q        <= en_i;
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

  assign active_o    = (|in_valid_q) || fl_if_q || fl_reg_q || ovf_q;
  assign ovf_start_o = ovf_begin;
  assign ovf_msg_o   = ovf_exit;

endmodule
