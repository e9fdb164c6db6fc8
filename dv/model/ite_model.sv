// ite_model: reference model of one instruction trace encoder (doc/stream.rst, "Instruction
// records", "Instruction messages"), and the checker of the encoder's messages.
//
// API (all calls from the testbench, in simulation order):
//   new(retire_width, dict_entries, sync_period)   configuration; idle_close via set_idle_close
//   set_enable(en)            the testbench wrote ITE_CTRL.EN (retirement quiet around it);
//                             clearing EN is also a flush with SYNC
//   disable_window_begin(), disable_window_end()
//                             a write clearing EN with retirement running: it is accepted in
//                             one of the cycles pushed between the two calls, which must give
//                             no record; the SYNC_END names the cut (0 from end: misuse)
//   untraced(cy)              the slots of cycle cy were pushed while enabled but are not
//                             traced (known once the checker has resolved the re-enable or
//                             the cut); the testbench drops them from the driven pcs
//   push_cycle(slots, ts, cy) every core cycle: the RETIRE_WIDTH slots driven in that cycle
//                             (slot 0 first) and ts_i of that cycle
//   flush(with_sync)          a flush request reaches the encoder with the slots of the next
//                             push_cycle (it follows every slot pushed so far); the flush takes
//                             the timestamp of that next cycle
//   check_msg(m, cy)          one message the encoder handed over (cy: cycle valid rose);
//                             returns 0 on the first violation, reason in err
//   final_check()             at the end: nothing expected is left
// The model expands every discontinuity, trap and privilege change into expected items
// (IT_REC with the exact record bytes, one per HIT occurrence; IT_SYNC_START; IT_SYNC_END) in
// exp_q. Message boundaries depend on timing, so check_msg compares records, not messages: it
// parses each payload, expands REPEAT and SEQ_REPEAT against the message's repeat history
// into HIT occurrences and consumes exp_q item by item. Once a message's records are known,
// their folding is predicted exactly (stream.rst, Repeat folding: rules 1 to 3, the count
// limits, the run written at the message end) and must give the payload byte for byte; the
// run left open at the close decides whether the next record fitted (Room in the message).
// It also checks the message rules: length, no record split, reserved codes, a repeat
// record only with its period's records in the history, message ts = ts
// of its first record's retirement cycle, idle close not before IDLE_CLOSE cycles, no record
// and no SYNC_END between an OVERFLOW and its SYNC_START, flush message only after everything
// before the flush. Timestamps that depend on when an entry is written (SYNC_END, a TRAP with
// nh = 7 opening a message, a flush marker, OVERFLOW) are checked against the range of cycles
// in which the entry can have been written.
// Flush with SYNC: a pending trap becomes a TRAP with nh = 7, a pending discontinuity is
// discarded, and the SYNC_END is expected only if a SYNC_START was expected since the last
// enable, OVERFLOW or SYNC_END.
// OVERFLOW: the dropped events depend on the encoder's buffer, which the ports do not show,
// so on an OVERFLOW message the checker waits for the SYNC_START, finds its slot k in the
// model's history (pc, priv, ts) and checks the dropped count against the events of an
// encoder that keeps pairing while it drops: every event completed by a slot up to the last
// retired instruction before k was dropped; an event completed by a trap slot between that
// instruction and k was dropped or discarded (the overflow closed before or after it); the
// events of k and the pending event at the close are discarded, not counted. A flush with
// SYNC during the overflow does not cut that count (it emits no SYNC_END). Of the slots that
// share pc, priv and ts, k is the first consistent with the count and with the OVERFLOW's
// timestamp. The expected stream is then regenerated from k. A flush that completes between
// an OVERFLOW and its SYNC_START needs no SYNC_START if nothing retires after it: the count is
// then checked at the end against every event since the last record (final_check), and a
// later retired instruction still gets the SYNC_START. ovf_count_strict = 0 accepts a count
// up to eight below
// (diagnosis only: the slot is then chosen by pc, priv and ts, tried in order, the next one
// taken on a later mismatch).
// Enable (registers.rst, ITE_CTRL): a re-enable written before the flush of the disable has
// ended may have been written while that flush waited for room; it then takes effect once
// the flush's entry is written, and the instructions retired before are not traced. The
// model traces from the write on and, at the SYNC_START of the re-enabled stream (or at the
// OVERFLOW resync, or before an OVERFLOW that dropped that SYNC_START), moves the restart to
// the slot named, which must be consistent with the cycle E of the flush's entry given by the
// timestamp of the SYNC_END, marker or OVERFLOW that ended the flush: untraced retired
// instructions only from cycles up to E and before the restart slot's cycle, the restart
// slot from E on. The events of an overflow that the flush of a disable ends are those
// before the disable.
// Filters (doc/filter.rst, Instruction encoder): set_filt_ctrl(v) (ITE_FILT_CTRL, live: the
// slots of the next push_cycle on are compared with it), set_filt_static(ss_ctrl, start, stop,
// lo, hi) (ITE_SS_CTRL and the bounds, quasi-static: written while disabled) and set_seq(s)
// (the sequencer state the compare stage holds from the next push_cycle on). push_cycle
// evaluates every valid slot against the conditions (range, privilege, sequencer state), the
// start/stop state ss and the trace state on, in slot order, and keeps in the history
// whether the slot is traced, whether it is an off point (stop point or failing slot, with
// its reason) and whether it is an on point with a PRIV; trc_q then holds the traced bit of
// each slot of that call. ss, on, pairing and privilege tracking follow every slot, so the
// decisions do not depend on what the encoder writes; the generator writes for an untraced
// slot only the off records of a failing slot (a pending trap as TRAP with nh = 7,
// TRACE_OFF, SYNC_END of the last traced retired instruction, all with the slot's timestamp),
// when a SYNC_START was written since the last restart, and sets the restart flag; a stop
// point's entry adds TRACE_OFF(OFF_STOP) and SYNC_END of its own pc; an on point's SYNC_START
// is followed by PRIV when its privilege differs from the last retired instruction's since
// the enable (not counted for the periodic SYNC). An untraced slot opens no pending event.
// TRACE_OFF and an on point's PRIV are not counted as dropped events (the PRIV is not an event
// of the periodic count either); a TRAP with nh = 7 at a failing slot is (the event of a
// traced trap slot): the page names neither case. The
// OVERFLOW resync takes only a traced slot. With the filter registers at reset every slot is
// traced and the stream is release 1's.
// Not checked: an upper bound on the idle close.
// Choices where the specification leaves room (reported with the testbench):
//  - the SYNC_END of a flush takes the timestamp of the cycle its entry is written (as
//    OVERFLOW and flush-only messages do); the re-enable check above relies on it;
//  - a TRAP with nh = 7 takes the timestamp of the flush entry's cycle (the flush completes
//    it), like the SYNC_END that follows it;
//  - a flush request follows the slots of earlier cycles and precedes the slots driven in its
//    own cycle.
class ite_model;
  typedef enum int {
    H_SLOT,
    H_FLUSH,
    H_ENABLE,
    H_DISABLE
  } hkind_e;
  typedef struct {
    hkind_e            kind;
    bit [PC_W-1:0]     pc;
    bit [2:0]          itype;
    bit [PRIV_W-1:0]   priv;
    bit [CAUSE_W-1:0]  cause;
    bit [TS_W-1:0]     ts;
    longint            cycle;
    bit                sync;
    bit                trc;     // slot traced by the filters
    int                offk;    // OFFK_NONE, OFFK_STOP (traced stop point), OFFK_FAIL
    bit [1:0]          rsn;     // off_reason_e of a failing slot
    bit                onp;     // on point (traced retired instruction with on 0)
    bit                onpriv;  // on point whose privilege differs from the last retired one
  } hent_t;
  mdl_fslot_t    fs_q[$];     // filter evaluations (coverage)
  bit            fcov_en;     // fill fs_q (the bench drains it)
  localparam int OFFK_NONE = 0;
  localparam int OFFK_STOP = 1;
  localparam int OFFK_FAIL = 2;
  typedef enum int {
    PEND_NONE,
    PEND_DISC,
    PEND_TRAP
  } pend_e;
  // generator state that decides which events are completed (saved at a flush with SYNC,
  // so that an overflow around the flush can be counted as if the flush were not there)
  typedef struct {
    bit               en;
    bit               need_sync;
    pend_e            pend;
    bit [PC_W-1:0]    pend_pc;
    bit [CAUSE_W-1:0] pend_cause;
    bit               pend_int;
    bit               prev_priv_ok;
    bit [PRIV_W-1:0]  prev_priv;
    bit               last_ok;
    bit [PC_W-1:0]    last_pc;
    bit [PRIV_W-1:0]  last_priv;
    int unsigned      events;
  } gstate_t;
  typedef enum int {
    CL_FULL,
    CL_IDLE,
    CL_FLUSH,
    CL_SYNC,
    CL_OVF
  } close_e;

  // filter registers (doc/registers.rst, frame 16 + i) and filter state (doc/filter.rst)
  bit [31:0]     f_ctrl;      // ITE_FILT_CTRL
  bit [1:0]      f_ssc;       // ITE_SS_CTRL [1:0] = {STOP_EN, START_EN}
  bit [PC_W-1:0] f_start;
  bit [PC_W-1:0] f_stop;
  bit [PC_W-1:0] f_lo[4];
  bit [PC_W-1:0] f_hi[4];
  bit [1:0]      f_seq;       // sequencer state of the compare stage
  bit            f_on;        // trace state after the last slot
  bit            f_ss;        // start/stop state after the last slot
  bit            f_prev_ok;   // a retired instruction was seen since the enable
  bit [PRIV_W-1:0] f_prev_priv;
  bit            trc_q[$];    // traced bit of each slot of the last push_cycle (slot order)
  int            n_off_taken; // TRACE_OFF records seen (ITE_OFF_COUNT)
  bit [1:0]      last_off_rsn;  // reason of the last one (ITE_FILT_STATUS.REASON)
  int            n_off_exp[4];  // TRACE_OFF records generated per reason (coverage)
  int            n_on_pts;    // on points generated
  int            n_on_priv;   // on points with PRIV

  // configuration
  int unsigned retire_width;
  int unsigned dict_entries;
  int unsigned sync_period;
  int unsigned idle_close;

  // history of everything traced, and the expected items still to be seen
  hent_t       hist[$];
  mdl_item_t   exp_q[$];

  // generator state (what the encoder's stage 1 and compressor hold)
  local bit              g_en;
  local bit              g_need_sync;
  local pend_e           g_pend;
  local bit [PC_W-1:0]   g_pend_pc;
  local bit [CAUSE_W-1:0] g_pend_cause;
  local bit              g_pend_int;
  local bit              g_prev_priv_ok;
  local bit [PRIV_W-1:0] g_prev_priv;
  local bit              g_last_ok;
  local bit [PC_W-1:0]   g_last_pc;
  local bit [PRIV_W-1:0] g_last_priv;
  local int unsigned     g_events;
  local bit              d_valid[64];
  local bit [PC_W-1:0]   d_br[64];
  local bit [PC_W-1:0]   d_tg[64];
  local longint          d_wcyc[64];
  local longint          d_wrec[64];
  local int unsigned     d_widx;
  local bit [PC_W-1:0]   g_ref;
  local longint          g_rec_seq;
  local longint          g_cycle;
  local bit [TS_W-1:0]   g_ts;
  local int              g_prev_disc;   // kind of the last record (0 other, 1 HIT, 2 MISS)
  local int              g_prev_idx;    // dictionary index it hit or wrote
  local int              g_prev_run;    // its ins_run (HIT)
  local int              g_gen_hwm;     // history entries generated once (coverage events)
  local longint          g_prev_cyc;    // and the cycle of its slot
  local int              g_last_ret;    // history entry of the last retired instruction
  local bit              g_evict_ok;    // the last MISS evicted a valid entry
  local bit [PC_W-1:0]   g_evict_br;
  local bit [PC_W-1:0]   g_evict_tg;
  local longint          g_evict_seq;   // record number of that MISS
  // dry run (overflow count): events are listed in dry_pos instead of exp_q
  local bit              g_dry;
  local int              dry_pos[$];
  // generator state at each flush with SYNC not yet behind the checker
  local int              snap_pos[$];
  local gstate_t         snap_st[$];
  // flushes whose timestamp is taken from the next push_cycle
  local int              fl_fix[$];
  // timestamp of each recent cycle (OVERFLOW timestamp bounds)
  localparam int TS_RING = 1 << 16;
  local bit [TS_W-1:0]   ts_ring[TS_RING];
  local longint          ts_ring_cyc[TS_RING];
  // Enable and disable (registers.rst, ITE_CTRL). A re-enable written while the flush of the
  // disable may still wait takes effect once that flush's entry is written, which the ports
  // do not show: the generator traces from the write on, and the checker moves the restart
  // to the slot the SYNC_START names (resolve_enable).
  local int              last_dis_fl;   // flush of the last disable (-1: none)
  local int              dq_pos[$];     // H_ENABLE entries still to be resolved
  local int              dq_fl[$];      // and the flush of the disable before each
  local bit [TS_W-1:0]   fl_end_ts[int];  // flush -> ts of the message that ended it, when
                                          // that ts is the one of its entry's cycle
  local int              fl_end_lag[int]; // flush -> cycles from that ts's cycle to the entry's
                                          // (1 for an OVERFLOW, 0 for a SYNC_END or marker)
  // A disable window: the write clearing EN is accepted in one of the cycles pushed between
  // disable_window_begin and disable_window_end; the SYNC_END names the last slot traced.
  local int              win_pos;       // first history entry of the open window (-1: none)
  local bit              win_ts_pend;   // its first cycle is still to be pushed
  local bit [TS_W-1:0]   win_ts;
  local longint          win_cyc;
  local int              win_items;     // entries generated when the window opened
  local int              win_of[int];   // flush of a window disable -> first entry of the window
  local int              g_item_hwm;    // history entry of the last fresh entry counted
  local string           en_why;        // slots a resync rejected by the re-enable rule

  // checker state
  string       err;
  int          n_err;
  local bit    c_ovf_wait;
  local int    c_ovf_dropped;
  local bit [TS_W-1:0] c_ovf_ts;
  local int    c_ovf_flush_max;  // last flush completed between OVERFLOW and SYNC_START
  // the previous PKT_INST message at its close (Room in the message): the bytes before its
  // open run, that run {P, C} (P = 0: none) and the repeat history, most recent last
  local int    c_prev_commit;
  local int    c_prev_run_p;
  local int    c_prev_run_c;
  local bit [7:0] c_prev_hist[$];
  local int    c_last_pos;
  local int    c_flush_pos[$];
  local bit    c_prev_ok;
  local bit    c_prev_flush;
  local int    c_prev_nbytes;
  local longint c_prev_last_cyc;
  local longint c_prev_valid_cyc;

  // statistics and coverage feed (the testbench drains cov_q and close_q)
  bit          cov_en;
  mdl_item_t   cov_q[$];
  int          close_q[$];
  mdl_event_e  ev_q[$];
  int          n_items;
  int          n_msgs[16];
  int          n_ovf_msgs;
  longint      n_dropped;
  int          n_close[5];
  int          n_repeat_recs;
  int          n_resync;
  int          n_sync_start;
  int          n_sync_end;
  int          n_trap_unknown;   // TRAP records with nh = 7
  int          n_marker;         // marker-only flush messages
  int          n_ovf_flush;      // flushes completed between an OVERFLOW and its SYNC_START
  int          n_rep_8192;       // REPEAT records of 8192
  int          n_hit_after_8192; // HIT after a run closed at 8192 that continues it (it opens
                                 // a new run at once)
  int          n_rep_grow;       // message closed because a HIT would grow the REPEAT
  // repeat folding per period P (index 1 to 4): repeat records (REPEAT for 1, SEQ_REPEAT for
  // 2 to 4), those at the count limit, HITs that continue a run closed at its limit, closes
  // because a joining HIT would grow the written run
  int          n_fold_recs[5];
  int          n_fold_limit[5];
  int          n_fold_after_limit[5];
  int          n_fold_grow[5];
  int          n_close_run[5][5];  // PKT_INST closes by reason (close_e) and open run's P
  int          fold_q[$];        // coverage: (P << 24) | (two-byte form << 20) | count, per
                                 // repeat record
  int          grow_q[$];        // coverage: P of each growth close
  int          lim_q[$];         // coverage: P of each HIT after a run closed at its limit
  int          close_run_q[$];   // coverage: (close reason << 4) | P of the run open at the
                                 // close (0: none), per PKT_INST message closed
  int          n_entries;        // history entries that produced items when first generated
                                 // (one record-buffer entry each), not counting regeneration
  int          n_en_skip;        // re-enables that took effect after untraced retirements
  longint      n_en_skipped;     // retired instructions not traced for those
  int          n_dis_cut;        // disables whose cut a SYNC_END located in a window
  int          cut_slots;        // retired slots in the cycle of the last such cut
  longint      untr_lo[$];       // cycles whose slots were driven with EN set (or set again)
  longint      untr_hi[$];       // but are not traced: [untr_lo[i], untr_hi[i]]
  // the flush of each disable, once the message that ends it was checked
  typedef struct {
    int            fpos;
    bit [TS_W-1:0] req_ts;       // earliest timestamp of the request
    bit [TS_W-1:0] end_ts;       // ts of the message that ended the flush
    bit            by_ovf;       // ended by the OVERFLOW message
    bit            sync_end;     // ended by a SYNC_END
  } dis_rec_t;
  dis_rec_t    dis_q[$];
  mdl_item_t   last_q[$];  // the last items matched, for failure reports
  string       err_detail;
  bit          ovf_count_strict = 1;  // 0: accept an OVERFLOW count below the events skipped
  // lenient mode: alternative resync slots, and the messages since the resync to replay
  local int       rs_cands[$];
  local int       rs_force;
  local bit       rs_active;
  local bit       rs_replay;
  local mdl_msg_t rs_msgs[$];
  local longint   rs_cycs[$];
  local bit       sn_ovf_wait;
  local int       sn_ovf_dropped;
  local bit [TS_W-1:0] sn_ovf_ts;
  local int       sn_ovf_flush_max;
  local int       sn_last_pos;
  local int       sn_flush_pos[$];
  local bit       sn_prev_ok;
  local bit       sn_prev_flush;
  local int       sn_prev_nbytes;
  local int       sn_prev_commit;
  local int       sn_prev_run_p;
  local int       sn_prev_run_c;
  local bit [7:0] sn_prev_hist[$];
  local longint   sn_prev_last_cyc;
  local longint   sn_prev_valid_cyc;

  function new(int unsigned rw, int unsigned de, int unsigned sp);
    retire_width = rw;
    dict_entries = de;
    sync_period = sp;
    this.idle_close = 64;
    err = "";
    n_err = 0;
    c_last_pos = 0;
    c_ovf_flush_max = -1;
    g_last_ret = -1;
    last_dis_fl = -1;
    win_pos = -1;
    win_ts_pend = 0;
    g_item_hwm = -1;
    rs_force = -1;
    g_en = 0;
    g_dry = 0;
    g_cycle = 0;
    f_ctrl = 32'h0000_00F7;
    f_ssc = 2'b00;
    f_start = '0;
    f_stop = '0;
    foreach (f_lo[r]) begin
      f_lo[r] = '0;
      f_hi[r] = '0;
    end
    f_seq = 2'd0;
    f_on = 0;
    f_ss = 0;
    f_prev_ok = 0;
    g_ts = 0;
    foreach (ts_ring_cyc[i]) ts_ring_cyc[i] = -1;
    gen_restart();
  endfunction

  function bit is_enabled();
    return g_en;
  endfunction

  function void set_idle_close(int unsigned n);
    idle_close = n;
  endfunction

  function void set_sync_period(int unsigned n);
    sync_period = n;
  endfunction

  // ITE_FILT_CTRL written (live): the slots of the next push_cycle on are compared with it.
  function void set_filt_ctrl(bit [31:0] v);
    f_ctrl = v & 32'h0000_FFF7;
  endfunction

  // ITE_SS_CTRL, START, STOP and the range bounds (quasi-static: written while disabled).
  function void set_filt_static(bit [1:0] ssc, bit [PC_W-1:0] start, bit [PC_W-1:0] stop,
                                bit [PC_W-1:0] lo[4], bit [PC_W-1:0] hi[4]);
    f_ssc = ssc;
    f_start = start;
    f_stop = stop;
    f_lo = lo;
    f_hi = hi;
  endfunction

  // The sequencer state the compare stage holds from the next push_cycle on.
  function void set_seq(bit [1:0] st);
    f_seq = st;
  endfunction

  // Range condition of an address (filter.rst, Address ranges).
  function bit range_ok(bit [PC_W-1:0] a);
    bit any_inc;
    bit in_inc;
    bit in_exc;
    any_inc = 0;
    in_inc = 0;
    in_exc = 0;
    for (int r = 0; r < 4; r++) begin
      bit in_r;
      if (!f_ctrl[8+r]) continue;
      in_r = (f_lo[r] <= a) && (a <= f_hi[r]);
      if (f_ctrl[12+r]) in_exc |= in_r;
      else begin
        any_inc = 1;
        in_inc |= in_r;
      end
    end
    return (!any_inc || in_inc) && !in_exc;
  endfunction

  // Privilege condition: bit 0 U, bit 1 S, bit 2 M and the reserved level 2.
  function bit priv_ok(bit [PRIV_W-1:0] p);
    case (p)
      2'd0: return f_ctrl[0];
      2'd1: return f_ctrl[1];
      default: return f_ctrl[2];
    endcase
  endfunction

  // The slot's conditions: cond, and the first failing one in the order privilege, range,
  // sequencer state (filter.rst, Reason).
  function bit slot_cond(bit [PC_W-1:0] pc, bit [PRIV_W-1:0] p, output bit [1:0] rsn);
    rsn = OFF_RANGE;
    if (!priv_ok(p)) begin
      rsn = OFF_PRIV;
      return 0;
    end
    if (!range_ok(pc)) begin
      rsn = OFF_RANGE;
      return 0;
    end
    if (!f_ctrl[4+f_seq]) begin
      rsn = OFF_SEQ;
      return 0;
    end
    return 1;
  endfunction

  // Stage 1's walk over one slot (filter.rst, Which slots are traced; Off points; On points).
  local function void filt_slot(ref hent_t h, input int slot);
    mdl_fslot_t fs;
    bit is_ret;
    bit st_hit;
    bit sp_hit;
    bit c;
    bit [1:0] rsn;
    is_ret = (h.itype != ITYPE_EXC && h.itype != ITYPE_INT);
    st_hit = is_ret && f_ssc[0] && h.pc == f_start;
    sp_hit = is_ret && f_ssc[1] && h.pc == f_stop;
    c = slot_cond(h.pc, h.priv, rsn);
    fs.slot = slot;
    fs.is_ret = is_ret;
    fs.rng = range_ok(h.pc);
    fs.inc_hit = 0;
    fs.exc_hit = 0;
    for (int r = 0; r < 4; r++) begin
      if (f_ctrl[8+r] && f_lo[r] <= h.pc && h.pc <= f_hi[r]) begin
        if (f_ctrl[12+r]) fs.exc_hit = 1;
        else fs.inc_hit = 1;
      end
    end
    fs.prv = priv_ok(h.priv);
    fs.priv = h.priv;
    fs.sq = f_ctrl[4+f_seq];
    fs.seq = f_seq;
    fs.st_hit = st_hit;
    fs.sp_hit = sp_hit;
    fs.ss_before = f_ss;
    fs.on_before = f_on;
    h.offk = OFFK_NONE;
    h.rsn = rsn;
    h.onp = 0;
    h.onpriv = 0;
    if (is_ret) begin
      if (st_hit) f_ss = 1;
      h.trc = c && f_ss;
      if (sp_hit) f_ss = 0;
    end else begin
      h.trc = f_on && c;
    end
    if (h.trc && is_ret && !f_on) begin
      h.onp = 1;
      h.onpriv = f_prev_ok && (h.priv != f_prev_priv);
    end
    if (h.trc && sp_hit) begin
      h.offk = OFFK_STOP;
      h.rsn = OFF_STOP;
    end else if (!h.trc && f_on) begin
      h.offk = OFFK_FAIL;
    end
    f_on = h.trc && !sp_hit;
    if (is_ret) begin
      f_prev_ok = 1;
      f_prev_priv = h.priv;
    end
    fs.trc = h.trc;
    fs.offk = h.offk;
    fs.rsn = h.rsn;
    fs.onp = h.onp;
    fs.onpriv = h.onpriv;
    if (fcov_en) fs_q.push_back(fs);
  endfunction

  // -------------------------------------------------------------------------------------
  // Inputs from the testbench
  // -------------------------------------------------------------------------------------
  function void set_enable(bit en);
    hent_t h;
    if (en == g_en) return;
    // clearing EN requests a flush with SYNC behind the last slots traced (registers.rst,
    // ITE_CTRL): its last message is flagged flush like any other
    if (!en) begin
      flush(1'b1);
      last_dis_fl = hist.size() - 1;
    end
    // every enable: on 0, ss = !START_EN, no previous retired instruction (filter.rst, Enable)
    if (en) begin
      f_on = 0;
      f_ss = !f_ssc[0];
      f_prev_ok = 0;
    end
    h = '{kind: (en ? H_ENABLE : H_DISABLE), default: 0};
    h.ts = g_ts;
    h.cycle = g_cycle;
    hist.push_back(h);
    // the flush of the disable has not ended yet, so its entry may still wait for room: the
    // enable then takes effect only once that entry is written (resolve_enable)
    if (en && last_dis_fl >= 0 && flush_open(last_dis_fl)) begin
      dq_pos.push_back(hist.size() - 1);
      dq_fl.push_back(last_dis_fl);
    end
    gen_entry(hist.size() - 1);
  endfunction

  // The write that clears EN is about to start with retirement running: it is accepted in
  // one of the cycles pushed from now until disable_window_end. The slots of those cycles
  // must give no record (straight-line code); the SYNC_END then names the last one traced.
  function void disable_window_begin();
    win_pos = hist.size();
    win_ts_pend = 1;
    win_items = n_entries;
  endfunction

  // The write has been acknowledged and retirement stopped: the disable's flush follows the
  // window. Returns 0 (reason in err) when the window's slots gave records.
  function bit disable_window_end();
    int f;
    bit any;
    if (win_pos < 0 || !g_en) return fail("disable_window_end without an open window");
    if (n_entries != win_items)
      return fail("slots of a disable window gave records (the window must be straight-line)");
    any = 0;
    for (int i = win_pos; i < hist.size(); i++) if (is_retired(i)) any = 1;
    set_enable(0);
    f = last_dis_fl;
    if (any && !win_ts_pend) begin
      // the request can reach the encoder from the window's first cycle on
      for (int i = fl_fix.size() - 1; i >= 0; i--) if (fl_fix[i] == f) fl_fix.delete(i);
      hist[f].ts = win_ts;
      hist[f].cycle = win_cyc;
      foreach (exp_q[i]) begin
        if (exp_q[i].hpos == f) begin
          exp_q[i].ts = win_ts;
          exp_q[i].cycle = win_cyc;
        end
      end
      win_of[f] = win_pos;
    end
    win_pos = -1;
    win_ts_pend = 0;
    return 1;
  endfunction

  // The slots of this cycle were driven while the model traced them, but the encoder did
  // not (a re-enable that waited for the flush of the disable, or the slots of a disable
  // window after the cut). Known once the checker resolved it.
  function bit untraced(longint cycle);
    foreach (untr_lo[i]) if (cycle >= untr_lo[i] && cycle <= untr_hi[i]) return 1;
    return 0;
  endfunction

  local function bit flush_open(int f);
    foreach (c_flush_pos[i]) if (c_flush_pos[i] == f) return 1;
    return 0;
  endfunction

  function void push_cycle(mdl_slot_t slots[$], bit [TS_W-1:0] ts, longint cycle);
    g_cycle = cycle;
    g_ts = ts;
    ts_ring[int'(cycle & (TS_RING - 1))] = ts;
    ts_ring_cyc[int'(cycle & (TS_RING - 1))] = cycle;
    if (win_ts_pend) begin
      win_ts = ts;
      win_cyc = cycle;
      win_ts_pend = 0;
    end
    // flushes requested since the last call reach the encoder in this cycle
    foreach (fl_fix[i]) begin
      int f;
      f = fl_fix[i];
      hist[f].ts = ts;
      hist[f].cycle = cycle;
      for (int j = exp_q.size() - 1; j >= 0 && exp_q[j].hpos >= f; j--) begin
        if (exp_q[j].hpos == f) begin
          exp_q[j].ts = ts;
          exp_q[j].cycle = cycle;
        end
      end
    end
    fl_fix.delete();
    trc_q.delete();
    foreach (slots[i]) trc_q.push_back(1'b0);
    if (!g_en) return;
    foreach (slots[i]) begin
      hent_t h;
      if (!slots[i].valid) continue;
      h.kind = H_SLOT;
      h.pc = slots[i].pc;
      h.itype = slots[i].itype;
      h.priv = slots[i].priv;
      h.cause = slots[i].cause;
      h.ts = ts;
      h.cycle = cycle;
      h.sync = 0;
      filt_slot(h, i);
      trc_q[i] = h.trc;
      hist.push_back(h);
      if (h.itype != ITYPE_EXC && h.itype != ITYPE_INT) g_last_ret = hist.size() - 1;
      gen_entry(hist.size() - 1);
    end
  endfunction

  function void flush(bit with_sync);
    hent_t h;
    h = '{kind: H_FLUSH, default: 0};
    h.sync = with_sync;
    h.ts = g_ts;
    h.cycle = g_cycle;
    hist.push_back(h);
    c_flush_pos.push_back(hist.size() - 1);
    fl_fix.push_back(hist.size() - 1);
    gen_entry(hist.size() - 1);
  endfunction

  // Timestamp of a recent cycle; ok = 0 when it is not (or no longer) known.
  local function bit [TS_W-1:0] ts_at(longint cycle, output bit ok);
    int i;
    i = int'(cycle & (TS_RING - 1));
    ok = (cycle >= 0) && (ts_ring_cyc[i] == cycle);
    return ts_ring[i];
  endfunction

  // ts lies in [lo, hi] (modulo 2^48: the counter may wrap).
  local function bit ts_in(bit [TS_W-1:0] ts, bit [TS_W-1:0] lo, bit [TS_W-1:0] hi);
    bit [TS_W-1:0] a;
    bit [TS_W-1:0] b;
    a = ts - lo;
    b = hi - lo;
    return a <= b;
  endfunction

  // -------------------------------------------------------------------------------------
  // Generator: one history entry at a time
  // -------------------------------------------------------------------------------------
  local function void gen_restart();
    g_need_sync = 1;
    g_pend = PEND_NONE;
    g_prev_priv_ok = 0;
    g_last_ok = 0;
    g_events = 0;
    dict_clear();
    g_rec_seq = 0;
    g_prev_disc = 0;
    g_evict_ok = 0;
  endfunction

  local function gstate_t save_state();
    gstate_t st;
    st.en = g_en;
    st.need_sync = g_need_sync;
    st.pend = g_pend;
    st.pend_pc = g_pend_pc;
    st.pend_cause = g_pend_cause;
    st.pend_int = g_pend_int;
    st.prev_priv_ok = g_prev_priv_ok;
    st.prev_priv = g_prev_priv;
    st.last_ok = g_last_ok;
    st.last_pc = g_last_pc;
    st.last_priv = g_last_priv;
    st.events = g_events;
    return st;
  endfunction

  local function void load_state(gstate_t st);
    g_en = st.en;
    g_need_sync = st.need_sync;
    g_pend = st.pend;
    g_pend_pc = st.pend_pc;
    g_pend_cause = st.pend_cause;
    g_pend_int = st.pend_int;
    g_prev_priv_ok = st.prev_priv_ok;
    g_prev_priv = st.prev_priv;
    g_last_ok = st.last_ok;
    g_last_pc = st.last_pc;
    g_last_priv = st.last_priv;
    g_events = st.events;
  endfunction

  local function void dict_clear();
    for (int i = 0; i < 64; i++) d_valid[i] = 0;
    d_widx = 0;
  endfunction

  local function void push_event(mdl_event_e e);
    if (cov_en) ev_q.push_back(e);
  endfunction

  local function void push_item(mdl_item_t it);
    if (g_dry) begin
      if (it.kind == IT_REC && !it.no_drop && hist[it.hpos].kind == H_SLOT)
        dry_pos.push_back(it.hpos);
      return;
    end
    exp_q.push_back(it);
    n_items++;
    if (it.hpos > g_item_hwm) begin
      n_entries++;
      g_item_hwm = it.hpos;
    end
  endfunction

  local function mdl_item_t new_item(mdl_item_kind_e k, int pos);
    mdl_item_t it;
    it = '{kind: k, rkind: RK_BAD, default: 0};
    it.ts = hist[pos].ts;
    it.cycle = hist[pos].cycle;
    it.hpos = pos;
    it.fwd_cyc = -1;
    it.fwd_rec = -1;
    return it;
  endfunction

  local function void put_slices(ref mdl_item_t it, input bit [PC_W-1:0] a, input int n);
    for (int i = 0; i < 2 * n; i++) begin
      it.bytes[it.len] = a[8*i+:8];
      it.len++;
    end
  endfunction

  local function void emit_disc(int pos, bit [PC_W-1:0] br, bit [PC_W-1:0] tg);
    mdl_item_t it;
    int hit;
    it = new_item(IT_REC, pos);
    hit = -1;
    for (int i = 0; i < int'(dict_entries); i++) begin
      if (d_valid[i] && d_br[i] == br && d_tg[i] == tg) hit = i;
    end
    // slices against R (emitted for a miss; for a hit they are only a coverage figure)
    it.nb = mdl_nslices(br, g_ref);
    it.nt = mdl_nslices(tg, br);
    it.prev_disc = (g_prev_cyc == hist[pos].cycle) ? g_prev_disc : 0;
    if (hit >= 0) begin
      it.rkind = RK_HIT;
      it.bytes[0] = {2'b00, 6'(hit)};
      it.len = 1;
      it.fwd_cyc = hist[pos].cycle - d_wcyc[hit];
      it.fwd_rec = g_rec_seq - d_wrec[hit];
      if (g_prev_idx == hit && g_prev_disc == 2) it.ins_run = 1;
      else if (g_prev_idx == hit && g_prev_disc == 1 && g_prev_run > 0) it.ins_run = g_prev_run + 1;
      g_prev_idx = hit;
      g_prev_run = it.ins_run;
    end else begin
      g_prev_idx = int'(d_widx);
      it.rkind = RK_MISS;
      it.evicted = g_evict_ok && (g_evict_seq == g_rec_seq - 1) && (g_evict_br == br) &&
                   (g_evict_tg == tg);
      it.bytes[0] = {2'b10, 3'(it.nb), 3'(it.nt)};
      it.len = 1;
      put_slices(it, br, it.nb);
      put_slices(it, tg, it.nt);
      g_ref = tg;
      g_evict_ok = d_valid[d_widx];
      g_evict_br = d_br[d_widx];
      g_evict_tg = d_tg[d_widx];
      g_evict_seq = g_rec_seq;
      d_valid[d_widx] = 1;
      d_br[d_widx] = br;
      d_tg[d_widx] = tg;
      d_wcyc[d_widx] = hist[pos].cycle;
      d_wrec[d_widx] = g_rec_seq;
      d_widx = (d_widx + 1) % dict_entries;
    end
    g_prev_disc = (hit >= 0) ? 1 : 2;
    g_prev_cyc = hist[pos].cycle;
    g_rec_seq++;
    g_events++;
    push_item(it);
  endfunction

  local function void emit_trap(int pos, bit [PC_W-1:0] epc, bit [CAUSE_W-1:0] cause, bit intr,
                                bit [PC_W-1:0] handler);
    mdl_item_t it;
    it = new_item(IT_REC, pos);
    it.rkind = RK_TRAP;
    it.nb = mdl_nslices(epc, g_ref);
    it.nt = mdl_nslices(handler, epc);
    it.bytes[0] = {3'b110, intr, 1'b0, 3'(it.nb)};
    it.bytes[1] = cause;
    it.bytes[2] = {5'b0, 3'(it.nt)};
    it.len = 3;
    put_slices(it, epc, it.nb);
    put_slices(it, handler, it.nt);
    g_ref = handler;
    g_prev_disc = 0;
    g_rec_seq++;
    g_events++;
    push_item(it);
  endfunction

  // The trap pending at a flush with SYNC: TRAP with nh = 7 (handler unknown), no handler
  // slices, R left at the epc. It belongs to the flush entry.
  local function void emit_trap_unknown(int pos, bit late = 1'b1);
    mdl_item_t it;
    it = new_item(IT_REC, pos);
    it.rkind = RK_TRAP;
    it.ts_late = late;
    it.nb = mdl_nslices(g_pend_pc, g_ref);
    it.nt = 7;
    it.bytes[0] = {3'b110, g_pend_int, 1'b0, 3'(it.nb)};
    it.bytes[1] = g_pend_cause;
    it.bytes[2] = {5'b0, 3'd7};
    it.len = 3;
    put_slices(it, g_pend_pc, it.nb);
    g_ref = g_pend_pc;
    g_prev_disc = 0;
    g_rec_seq++;
    g_events++;
    push_item(it);
  endfunction

  local function void emit_priv(int pos, bit [PRIV_W-1:0] p, bit on_point = 1'b0);
    mdl_item_t it;
    it = new_item(IT_REC, pos);
    it.rkind = RK_PRIV;
    it.no_drop = on_point;
    it.bytes[0] = {6'b111000, p};
    it.len = 1;
    g_prev_disc = 0;
    g_rec_seq++;
    g_events++;
    push_item(it);
  endfunction

  local function void emit_sync(int pos, bit kind_end, bit [PC_W-1:0] pc, bit [PRIV_W-1:0] p,
                                bit late = 1'b1);
    mdl_item_t it;
    it = new_item(kind_end ? IT_SYNC_END : IT_SYNC_START, pos);
    it.pc = pc;
    it.priv = p;
    it.ts_late = kind_end && late;
    push_item(it);
    dict_clear();
    g_ref = pc;
    g_events = 0;
    g_prev_disc = 0;
    g_evict_ok = 0;
  endfunction

  // TRACE_OFF with its reason: one byte, no event (not counted for the periodic SYNC).
  local function void emit_off(int pos, bit [1:0] rsn);
    mdl_item_t it;
    it = new_item(IT_REC, pos);
    it.rkind = RK_OFF;
    it.no_drop = 1;
    it.bytes[0] = {IREC_OFF_PFX, rsn};
    it.len = 1;
    it.nb = rsn;
    g_prev_disc = 0;
    g_rec_seq++;
    if (!g_dry) n_off_exp[rsn]++;
    push_item(it);
  endfunction

  // The off records of an off point (filter.rst, Off points), with the timestamp of its slot:
  // only after a SYNC_START since the last restart; the restart flag is set either way.
  local function void gen_off(int pos, bit [1:0] rsn, bit failing);
    if (!g_need_sync) begin
      if (failing && g_pend == PEND_TRAP) emit_trap_unknown(pos, 1'b0);
      emit_off(pos, rsn);
      emit_sync(pos, 1'b1, g_last_pc, g_last_priv, 1'b0);
    end
    g_need_sync = 1;
    g_pend = PEND_NONE;
  endfunction

  local function void gen_entry(int pos);
    hent_t h;
    bit is_trap;
    bit is_disc;
    h = hist[pos];
    case (h.kind)
      H_ENABLE: begin
        g_en = 1;
        gen_restart();
        return;
      end
      H_DISABLE: begin
        g_en = 0;
        g_pend = PEND_NONE;
        return;
      end
      H_FLUSH: begin
        // the dry run counts the events of an encoder that is dropping: a flush there waits
        // for the OVERFLOW and changes nothing
        if (g_dry || !h.sync) return;
        for (int i = snap_pos.size() - 1; i >= 0 && snap_pos[i] >= pos; i--) begin
          snap_pos.delete(i);
          snap_st.delete(i);
        end
        snap_pos.push_back(pos);
        snap_st.push_back(save_state());
        // SYNC_END only after a SYNC_START since the last enable, OVERFLOW or SYNC_END; a
        // pending trap is emitted first with its handler unknown, a pending discontinuity
        // is discarded (the SYNC_END covers its branch)
        if (!g_need_sync) begin
          if (g_pend == PEND_TRAP) emit_trap_unknown(pos);
          emit_sync(pos, 1'b1, g_last_pc, g_last_priv);
        end else if (pos >= g_gen_hwm) begin
          push_event(EV_END_SUPPRESSED);
        end
        if (pos >= g_gen_hwm) g_gen_hwm = pos + 1;
        g_need_sync = 1;
        g_pend = PEND_NONE;
        g_prev_priv_ok = 0;
        return;
      end
      default: ;
    endcase
    is_trap = (h.itype == ITYPE_EXC || h.itype == ITYPE_INT);
    is_disc = (h.itype == ITYPE_BR_T || h.itype == ITYPE_JUMP ||
               h.itype == ITYPE_JUMP_IND || h.itype == ITYPE_XRET);
    // 0. a slot the filters do not trace writes only the off records of a failing slot; it
    // completes no event (the pending one ends at the off point) and opens none; the
    // privilege of a retired instruction is still tracked
    if (!h.trc) begin
      if (h.offk == OFFK_FAIL) gen_off(pos, h.rsn, 1'b1);
      g_pend = PEND_NONE;
      if (!is_trap) begin
        g_prev_priv = h.priv;
        g_prev_priv_ok = 1;
      end
      return;
    end
    // 1. the slot completes the pending discontinuity or trap
    if (g_pend == PEND_DISC) emit_disc(pos, g_pend_pc, h.pc);
    else if (g_pend == PEND_TRAP) emit_trap(pos, g_pend_pc, g_pend_cause, g_pend_int, h.pc);
    g_pend = PEND_NONE;
    if (!is_trap) begin
      // 2. privilege change against the previous instruction
      if (g_prev_priv_ok && h.priv != g_prev_priv && !g_need_sync) emit_priv(pos, h.priv);
      g_prev_priv = h.priv;
      g_prev_priv_ok = 1;
      // 3. SYNC point
      if (g_need_sync || (sync_period != 0 && g_events >= sync_period)) begin
        emit_sync(pos, 1'b0, h.pc, h.priv);
        g_need_sync = 0;
        // an on point's PRIV follows its SYNC_START and is not counted for the period
        if (h.onp && h.onpriv) begin
          emit_priv(pos, h.priv, 1'b1);
          g_events = 0;
          if (!g_dry) n_on_priv++;
        end
        if (h.onp && !g_dry) n_on_pts++;
      end
      g_last_ok = 1;
      g_last_pc = h.pc;
      g_last_priv = h.priv;
    end
    // 4. the slot opens a new pending discontinuity or trap
    if (is_disc) begin
      g_pend = PEND_DISC;
      g_pend_pc = h.pc;
    end else if (is_trap && !g_need_sync) begin
      g_pend = PEND_TRAP;
      g_pend_pc = h.pc;
      g_pend_cause = h.cause;
      g_pend_int = (h.itype == ITYPE_INT);
    end
    // 5. a stop point: its off records follow its own (its discontinuity is covered)
    if (h.offk == OFFK_STOP) gen_off(pos, OFF_STOP, 1'b0);
  endfunction

  // -------------------------------------------------------------------------------------
  // Checker
  // -------------------------------------------------------------------------------------
  local function bit fail(string s);
    if (n_err == 0) err = s;
    n_err++;
    return 0;
  endfunction

  local function bit same_bytes(mdl_item_t a, mdl_item_t b);
    if (a.len != b.len) return 0;
    for (int i = 0; i < int'(a.len); i++) if (a.bytes[i] != b.bytes[i]) return 0;
    return 1;
  endfunction

  // Consume one expected item; returns 0 and sets err on mismatch.
  local function bit take(mdl_item_t got, string where, output mdl_item_t exp);
    if (exp_q.size() == 0)
      return fail($sformatf("%s: got %s, expected nothing more", where, mdl_item_str(got)));
    exp = exp_q[0];
    if (exp.kind != got.kind || (got.kind == IT_REC && !same_bytes(
        exp, got
      )) || ((got.kind == IT_SYNC_START || got.kind == IT_SYNC_END) &&
             (exp.pc != got.pc || exp.priv != got.priv))) begin
      return
        fail($sformatf("%s: expected %s, got %s", where, mdl_item_str(exp), mdl_item_str(got)));
    end
    void'(exp_q.pop_front());
    c_last_pos = exp.hpos;
    while (snap_pos.size() > 0 && snap_pos[0] < c_last_pos) begin
      void'(snap_pos.pop_front());
      void'(snap_st.pop_front());
    end
    last_q.push_back(exp);
    if (last_q.size() > 12) void'(last_q.pop_front());
    if (cov_en) cov_q.push_back(exp);
    return 1;
  endfunction

  // Events that an encoder which keeps pairing while it drops completes after the last item
  // the checker consumed: the expected items still queued, except that from the first flush
  // with SYNC not yet behind the checker on, the events are counted by a dry run from the
  // state saved at that flush, with flushes ignored (a flush during an overflow waits for
  // the OVERFLOW and then emits no SYNC_END) up to a disable. Returns their history
  // positions, in order.
  local function void drop_events(ref int ev[$]);
    int f;
    gstate_t st;
    ev.delete();
    f = -1;
    foreach (snap_pos[i]) begin
      if (snap_pos[i] > c_last_pos) begin
        f = snap_pos[i];
        st = snap_st[i];
        break;
      end
    end
    foreach (exp_q[i]) begin
      if (exp_q[i].kind == IT_REC && !exp_q[i].no_drop &&
          hist[exp_q[i].hpos].kind == H_SLOT && (f < 0 || exp_q[i].hpos < f))
        ev.push_back(exp_q[i].hpos);
    end
    if (f < 0) return;
    load_state(st);
    g_dry = 1;
    dry_pos.delete();
    // the flush of a disable ends the overflow (at the OVERFLOW message), and nothing after
    // the disable is dropped in it
    for (int j = f + 1; j < hist.size() && hist[j].kind != H_DISABLE; j++) gen_entry(j);
    g_dry = 0;
    foreach (dry_pos[i]) ev.push_back(dry_pos[i]);
  endfunction

  local function bit is_retired(int j);
    return hist[j].kind == H_SLOT && hist[j].itype != ITYPE_EXC && hist[j].itype != ITYPE_INT;
  endfunction

  // Range of dropped events for a restart at history entry j (j = hist.size(): the stream
  // ends in the overflow). With r the last retired instruction before j: the events of
  // slots up to r were dropped (r was processed before the overflow closed, or it would
  // carry the SYNC_START); those of the trap slots between r and j may have been (the
  // overflow closed before or after them); those of j and later were not.
  local function void ovf_range(ref int ev[$], input int j, output int lo, output int hi,
                                output int r);
    r = j - 1;
    // the OVERFLOW message ended the flush of a disable: the slots after the disable (those
    // of a re-enable written while that flush waited) were not traced, not dropped
    if (dis_ended_by_ovf() && j > c_ovf_flush_max) r = c_ovf_flush_max - 1;
    while (r >= 0 && !(is_retired(r) && hist[r].trc)) r--;
    lo = 0;
    hi = 0;
    foreach (ev[i]) begin
      if (ev[i] <= r) lo++;
      if (ev[i] < j) hi++;
    end
  endfunction

  local function bit ovf_count_ok(int lo, int hi);
    if (c_ovf_dropped >= 65535) return hi >= 65535;
    return lo <= c_ovf_dropped && c_ovf_dropped <= hi;
  endfunction

  // The OVERFLOW entry is written in a cycle after the one that processes r, the last
  // retired instruction before the restart slot j (r would carry the SYNC_START otherwise:
  // the marker goes ahead of its cycle's slots), and no later than the cycle that writes
  // j's entry (or, at the end of the stream, before now). A slot of cycle N is processed in
  // the cycle that ends at edge N + 1. Returns the bounds in lo_ts, hi_ts.
  local function bit ovf_ts_ok(ref int ev[$], input int j, input int lo, input int r,
                               output bit [TS_W-1:0] lo_ts, output bit [TS_W-1:0] hi_ts);
    bit lo_ok;
    bit hi_ok;
    lo_ok = 0;
    hi_ok = 0;
    // the marker takes the retirement cycle of the slots it is written ahead of (doc/ite.rst,
    // Overflow): a cycle after r's, at the latest j's
    if (r >= 0) lo_ts = ts_at(hist[r].cycle + 1, lo_ok);
    if (!lo_ok && lo > 0) lo_ts = ts_at(hist[ev[lo-1]].cycle + 1, lo_ok);
    // without a known cycle, the OVERFLOW is after the last item the checker consumed
    if (!lo_ok) lo_ts = hist[c_last_pos].ts;
    if (j < hist.size()) hi_ts = ts_at(hist[j].cycle, hi_ok);
    if (!hi_ok) hi_ts = g_ts;
    if (c_ovf_dropped >= 65535) return 1;
    return ts_in(c_ovf_ts, lo_ts, hi_ts);
  endfunction

  local function bit dis_ended_by_ovf();
    return c_ovf_flush_max >= 0 && c_ovf_flush_max + 1 < hist.size() &&
           hist[c_ovf_flush_max+1].kind == H_DISABLE;
  endfunction

  // An OVERFLOW wait that a flush closed: the flush completed after the OVERFLOW and no
  // instruction retired after the flush request, so no SYNC_START is due.
  local function bit ovf_wait_closed();
    return c_ovf_wait && c_ovf_flush_max >= 0 && g_last_ret < c_ovf_flush_max;
  endfunction

  // Overflow recovery: the SYNC_START after an OVERFLOW restarts the expected stream at the
  // slot it names.
  local function bit resync(bit [PC_W-1:0] pc, bit [PRIV_W-1:0] p, bit [TS_W-1:0] ts);
    int k;
    int k_cnt;
    int lo;
    int hi;
    int r;
    int ncand;
    int last_cand;
    int ev[$];
    bit [TS_W-1:0] lo_ts;
    bit [TS_W-1:0] hi_ts;
    ncand = 0;
    last_cand = -1;
    en_why = "";
    if (!early_enable()) return 0;
    drop_events(ev);
    // The pc, privilege and ts of the SYNC_START name a retired instruction; several slots
    // can share them (a one-instruction loop, a held timestamp), so the one taken is the
    // first whose dropped events are consistent with the count and whose cycles are
    // consistent with the OVERFLOW's timestamp.
    k = -1;
    k_cnt = -1;
    lo = 0;
    hi = 0;
    if (!rs_replay) rs_cands.delete();
    for (int j = c_last_pos; j < hist.size() && (k < 0 || !ovf_count_strict); j++) begin
      bit named;
      named = hist[j].pc == pc && hist[j].priv == p && hist[j].ts == ts;
      if (named && is_retired(j) && hist[j].trc && j > c_ovf_flush_max && resync_enable_ok(j)) begin
        ovf_range(ev, j, lo, hi, r);
        if (ovf_count_strict) begin
          if (ovf_count_ok(lo, hi)) begin
            if (k_cnt < 0) k_cnt = j;
            if (ovf_ts_ok(ev, j, lo, r, lo_ts, hi_ts)) k = j;
            if (k == j && lo < hi) push_event(EV_OVF_RANGE);
          end
        end else begin
          // lenient (diagnosis only): up to eight events may be missing from the count; the
          // last candidate within that bound is taken
          if (lo > c_ovf_dropped + 8) break;
          if (c_ovf_dropped <= hi) begin
            if (k < 0) k = j;
            else if (!rs_replay) rs_cands.push_back(j);
          end
        end
        ncand++;
        last_cand = j;
      end
    end
    if (rs_force >= 0) k = rs_force;
    if (k < 0 && k_cnt >= 0) begin
      ovf_range(ev, k_cnt, lo, hi, r);
      void'(ovf_ts_ok(ev, k_cnt, lo, r, lo_ts, hi_ts));
      return fail(
        {
          $sformatf(
            "OVERFLOW{%0d} ts %0h outside %0h..%0h for the SYNC_START slot at ",
            c_ovf_dropped,
            c_ovf_ts,
            lo_ts,
            hi_ts
          ),
          $sformatf(
            "cycle %0d: the cycles after the last dropped event up to that slot's ",
            hist[k_cnt].cycle
          ),
          "entry (stream.rst, Timestamps: OVERFLOW takes the ts of the cycle its entry is",
          " written)"
        }
      );
    end
    if (k < 0) begin
      string w;
      w = "";
      foreach (exp_q[i])
      if (exp_q[i].hpos <= last_cand && i < 40)
        w = {w, $sformatf("\n    skipped: %s", mdl_item_str(exp_q[i]))};
      if (last_cand >= 0)
        w = {w, $sformatf("\n    candidate slot: cycle %0d", hist[last_cand].cycle)};
      err_detail = {en_why, w};
      if (en_why != "")
        return fail(
          {
            $sformatf(
              "SYNC_START{pc=%h priv=%0d ts=%0h} after OVERFLOW{%0d} ", pc, p, ts, c_ovf_dropped
            ),
            "and a re-enable: no slot it names can be the first traced (registers.rst, ",
            "ITE_CTRL: a re-enable written while the flush of the disable waits takes effect ",
            "once that flush's entry is written)",
            en_why
          }
        );
      return fail(
        {
          $sformatf(
            "SYNC_START{pc=%h priv=%0d ts=%0h} after OVERFLOW{%0d}: ", pc, p, ts, c_ovf_dropped
          ),
          $sformatf("%0d candidate slots after history entry %0d, ", ncand, c_last_pos),
          $sformatf(
            "none with %0d dropped events (last candidate: %0d to %0d events dropped)",
            c_ovf_dropped,
            lo,
            hi
          ),
          " (stream.rst, Overflow: the events dropped are counted, the pending event is",
          " discarded and not counted; the next retired instruction gets SYNC_START)"
        }
      );
    end
    restart_at(k);
    begin
      int d;
      d = pending_enable(k);
      if (d >= 0) defer_done(d, k);
    end
    n_resync++;
    return 1;
  endfunction

  // -------------------------------------------------------------------------------------
  // Re-enable and disable cut points
  // -------------------------------------------------------------------------------------
  // The oldest re-enable still to be resolved that lies before history entry j (-1: none).
  // One the checker has passed, or followed by another re-enable before j, had nothing to
  // trace and is dropped.
  local function int pending_enable(int j);
    while (dq_pos.size() > 0 && (dq_pos[0] < c_last_pos || (dq_pos.size() > 1 && dq_pos[1] < j)))
    begin
      void'(dq_pos.pop_front());
      void'(dq_fl.pop_front());
    end
    if (dq_pos.size() == 0 || dq_pos[0] >= j) return -1;
    return dq_pos[0];
  endfunction

  // Slot k as the first one traced after the re-enable at history entry d (registers.rst,
  // ITE_CTRL: a write that sets EN while the flush of the disable waits for room takes effect
  // once that flush's entry is written; instructions retired before then are not traced).
  // The entry is written in a cycle E whose ts is that of the message that ended the flush
  // (SYNC_END or flush marker), or the cycle after it (OVERFLOW, which takes the retirement
  // cycle of the slots it is written ahead of; stream.rst, Timestamps). The entry at E is behind
  // the slots of cycle E - 1 and those of E may be on either side, so every retired
  // instruction between d and k is from a cycle up to E and before k's, and k is from E on.
  local function bit enable_ok(int d, int k, output string why);
    longint e_lo;
    longint e_hi;
    longint s_max;
    int f;
    why = "";
    f = dq_fl[0];
    for (int i = d + 1; i < k; i++) begin
      if (hist[i].kind != H_SLOT) begin
        why = "a flush or enable change lies between the re-enable and the slot";
        return 0;
      end
    end
    if (!fl_end_ts.exists(f)) begin
      why = {
        "the flush of the disable has not ended: the re-enabled stream starts ahead of it",
        " (registers.rst, ITE_CTRL)"
      };
      return 0;
    end
    e_lo = -1;
    e_hi = -1;
    for (longint c = hist[f].cycle; c <= g_cycle; c++) begin
      bit ok;
      bit [TS_W-1:0] t;
      t = ts_at(c, ok);
      if (ok && t == fl_end_ts[f]) begin
        if (e_lo < 0) e_lo = c + fl_end_lag[f];
        e_hi = c + fl_end_lag[f];
      end
    end
    if (e_lo < 0) begin
      why = $sformatf(
        "no cycle from the disable request (cycle %0d) on has the ts %0h of its flush's end",
        hist[f].cycle,
        fl_end_ts[f]
      );
      return 0;
    end
    s_max = -1;
    for (int i = d + 1; i < k; i++) if (is_retired(i)) s_max = hist[i].cycle;
    if (s_max >= hist[k].cycle) begin
      why = $sformatf("an instruction of cycle %0d ahead of it is not traced", s_max);
      return 0;
    end
    if (s_max > e_hi) begin
      why = $sformatf(
        "%s %0d are not traced, but the flush's entry was written by cycle %0d",
        "the instructions retired up to cycle",
        s_max,
        e_hi
      );
      return 0;
    end
    if (hist[k].cycle < e_lo) begin
      why = $sformatf(
        "it retired in cycle %0d, before the flush's entry was written (cycle %0d on)",
        hist[k].cycle,
        e_lo
      );
      return 0;
    end
    return 1;
  endfunction

  // An OVERFLOW after a re-enable whose flush ended before it (with its SYNC_END or marker):
  // the overflow dropped the re-enabled stream's own SYNC_START, so no SYNC_START names the
  // first slot traced. The re-enable took effect with the slots from the cycle of the flush's
  // entry on (enable_ok), which the flush's timestamp gives: the expected stream restarts at
  // the first instruction retired from that cycle on, and the overflow count is checked
  // against it.
  local function bit early_enable();
    int d;
    int f;
    int k;
    string why;
    d = pending_enable(hist.size());
    if (d < 0) return 1;
    f = dq_fl[0];
    if (!fl_end_ts.exists(f) || c_ovf_flush_max == f) return 1;
    if (exp_q.size() > 0 && exp_q[0].hpos < d) return 1;
    k = -1;
    for (int j = d + 1; j < hist.size() && hist[j].kind == H_SLOT && k < 0; j++)
    if (is_retired(j) && enable_ok(d, j, why)) k = j;
    if (k < 0) return 1;
    if (exp_q.size() == 0 || exp_q[0].hpos != k) restart_at(k);
    defer_done(d, k);
    return 1;
  endfunction

  local function bit resync_enable_ok(int j);
    int d;
    string why;
    d = pending_enable(j);
    if (d < 0) return 1;
    if (enable_ok(d, j, why)) return 1;
    en_why = {en_why, $sformatf("\n    slot of cycle %0d: %s", hist[j].cycle, why)};
    return 0;
  endfunction

  // The re-enable at d took effect at slot k: the retired instructions between are untraced.
  local function void defer_done(int d, int k);
    int n;
    n = 0;
    for (int i = d + 1; i < k; i++) if (is_retired(i)) n++;
    if (n > 0) begin
      n_en_skip++;
      n_en_skipped += n;
      push_event(EV_EN_DEFER);
      untr_lo.push_back(hist[d+1].cycle);
      untr_hi.push_back(hist[k].cycle - 1);
    end
    void'(dq_pos.pop_front());
    void'(dq_fl.pop_front());
  endfunction

  // The SYNC_START that restarts a re-enabled stream (outside an overflow) names the first
  // slot traced; the expected stream is regenerated from it when that is not the first
  // instruction retired after the write.
  local function bit resolve_enable(bit [PC_W-1:0] pc, bit [PRIV_W-1:0] p, bit [TS_W-1:0] ts,
                                    string where);
    int d;
    int k;
    string why;
    string w;
    d = pending_enable(hist.size());
    if (d < 0) return 1;
    // not yet at the restart of the re-enabled stream
    if (exp_q.size() > 0 && exp_q[0].hpos < d) return 1;
    k = -1;
    w = "";
    for (int j = d + 1; j < hist.size() && hist[j].kind == H_SLOT && k < 0; j++) begin
      if (is_retired(j) && hist[j].pc == pc && hist[j].priv == p && hist[j].ts == ts) begin
        if (enable_ok(d, j, why)) k = j;
        else w = {w, $sformatf("\n    slot of cycle %0d: %s", hist[j].cycle, why)};
      end
    end
    if (k < 0) begin
      err_detail = w;
      return fail(
        {
          $sformatf("%s: SYNC_START{pc=%h priv=%0d ts=%0h} after a re-enable ", where, pc, p, ts),
          "names no slot that can be the first traced (registers.rst, ITE_CTRL: a re-enable ",
          "written while the flush of the disable waits takes effect once that flush's entry ",
          "is written)",
          w
        }
      );
    end
    if (exp_q.size() == 0 || exp_q[0].hpos != k) restart_at(k);
    defer_done(d, k);
    return 1;
  endfunction

  // The SYNC_END of a disable window names the last instruction traced: it must be one
  // retired in the window and the last one of its cycle (EN is registered with a whole
  // cycle of slots).
  local function bit resolve_cut(bit [PC_W-1:0] pc, bit [PRIV_W-1:0] p, string where);
    int f;
    int w;
    int j;
    longint last;
    f = exp_q[0].hpos;
    w = win_of[f];
    j = -1;
    for (int i = f - 1; i >= w && j < 0; i--)
    if (is_retired(i) && hist[i].pc == pc && hist[i].priv == p) j = i;
    if (j < 0)
      return fail(
        {
          $sformatf(
            "%s: SYNC_END{pc=%h priv=%0d} of a disable names no instruction ", where, pc, p
          ),
          "retired while the write clearing EN was in progress (registers.rst, ITE_CTRL: the ",
          "last instruction retired while EN was set ends the stream)"
        }
      );
    for (int i = j + 1; i < f; i++) begin
      if (is_retired(i) && hist[i].cycle == hist[j].cycle)
        return fail(
          $sformatf(
            "%s: SYNC_END{pc=%h} of a disable: slot of the same cycle %0d after it not traced",
            where,
            pc,
            hist[j].cycle)
        );
    end
    exp_q[0].pc = pc;
    exp_q[0].priv = p;
    cut_slots = 0;
    last = hist[j].cycle;
    for (int i = w; i < f; i++) begin
      if (is_retired(i) && hist[i].cycle == hist[j].cycle) cut_slots++;
      if (hist[i].kind == H_SLOT) last = hist[i].cycle;
    end
    if (last > hist[j].cycle) begin
      untr_lo.push_back(hist[j].cycle + 1);
      untr_hi.push_back(last);
    end
    n_dis_cut++;
    if (cut_slots == int'(retire_width)) push_event(EV_DIS_CUT_FULL);
    win_of.delete(f);
    return 1;
  endfunction

  // The stream ends inside an OVERFLOW wait that a flush closed: check the count against
  // every event since the last item consumed, then forget them and expect a restart.
  local function bit close_ovf_wait();
    int lo;
    int hi;
    int r;
    int ev[$];
    bit [TS_W-1:0] lo_ts;
    bit [TS_W-1:0] hi_ts;
    drop_events(ev);
    ovf_range(ev, hist.size(), lo, hi, r);
    if (!ovf_count_ok(lo, hi))
      return fail(
        {
          $sformatf(
            "OVERFLOW{%0d} at the end of the stream (after its flush, nothing ", c_ovf_dropped
          ),
          $sformatf("retired): %0d to %0d events dropped", lo, hi),
          " (stream.rst, Overflow: the events dropped are counted)"
        }
      );
    if (!ovf_ts_ok(ev, hist.size(), lo, r, lo_ts, hi_ts))
      return fail($sformatf("OVERFLOW ts %0h outside %0h..%0h", c_ovf_ts, lo_ts, hi_ts));
    // the next retired instruction, if any comes, gets the restarting SYNC_START
    begin
      bit en;
      en = g_en;
      restart_at(hist.size());
      g_en = en;
    end
    c_ovf_wait = 0;
    c_ovf_flush_max = -1;
    return 1;
  endfunction

  // Regenerate the expected stream as if a restart SYNC_START were due at history entry k
  // (used by the overflow recovery; a model self-test uses it to emulate an overflow).
  function void restart_at(int k);
    exp_q.delete();
    for (int i = snap_pos.size() - 1; i >= 0 && snap_pos[i] >= k; i--) begin
      snap_pos.delete(i);
      snap_st.delete(i);
    end
    gen_restart();
    g_en = 1;
    for (int j = k; j < hist.size(); j++) gen_entry(j);
  endfunction

  // -------------------------------------------------------------------------------------
  // Repeat folding (stream.rst, Record encodings and Repeat folding)
  // -------------------------------------------------------------------------------------
  localparam int REP_PMAX = 4;  // largest period
  localparam int SEQREP_MAX = 1024;  // largest SEQ_REPEAT count

  // Record length from its first byte, SEQ_REPEAT (1111_ppcc, pp not 11) included; 0 for a
  // reserved or malformed code.
  static function int rec_len(bit [7:0] b0, bit [7:0] b2);
    if (b0[7:4] == 4'b1111) return (b0[3:2] == 2'b11) ? 0 : 2;
    return mdl_rec_len(b0, b2);
  endfunction

  // Period of a repeat record (REPEAT 1, SEQ_REPEAT pp + 2), 0 for any other record.
  static function int rep_period(bit [7:0] b0);
    if (b0[7:6] == 2'b01) return 1;
    if (b0[7:4] == 4'b1111 && b0[3:2] != 2'b11) return int'(b0[3:2]) + 2;
    return 0;
  endfunction

  // Count of a repeat record (b1: its second byte, if it has one).
  static function int rep_count(bit [7:0] b0, bit [7:0] b1);
    if (b0[7:5] == 3'b010) return int'(b0[4:0]) + 1;
    if (b0[7:5] == 3'b011) return int'({b0[4:0], b1}) + 1;
    return int'({b0[1:0], b1}) + 1;
  endfunction

  // Count limit of a run of period p: 8192 for period 1, 1024 for 2 to 4.
  static function int rep_limit(int p);
    return (p == 1) ? int'(IREC_REPEAT_LONG_MAX) : SEQREP_MAX;
  endfunction

  // Bytes of a run {p, c} as written at this moment (p = 0: no run).
  static function int run_len(int p, int c);
    if (p == 0) return 0;
    if (p == 1) return (c <= int'(IREC_REPEAT_SHORT_MAX)) ? 1 : 2;
    return (c >= 2) ? 2 : 1;
  endfunction

  // Writes the run {p, c}: REPEAT of c for period 1; SEQ_REPEAT of p and c for 2 to 4 when c
  // is 2 or more, else the one HIT it stands for (H[1]). h is the history before the record
  // that closes the run, most recent last.
  local function void fold_write(ref bit [7:0] out[$], input bit [7:0] h[$], input int p,
                                 input int c);
    bit [12:0] f;
    f = 13'(c - 1);
    if (p == 1 && c <= int'(IREC_REPEAT_SHORT_MAX)) out.push_back({3'b010, f[4:0]});
    else if (p == 1) begin
      out.push_back({3'b011, f[12:8]});
      out.push_back(f[7:0]);
    end else if (c >= 2) begin
      out.push_back({4'b1111, 2'(p - 2), f[9:8]});
      out.push_back(f[7:0]);
    end else out.push_back(h[h.size()-1]);
  endfunction

  // The payload that the folding rules give for the records of one message, the message
  // closing after the last of them, must equal the payload received. Leaves the state at
  // the close (bytes before the open run, the run, the history) for classify_prev.
  local function bit fold_check(mdl_msg_t m, mdl_item_t recs[$], string where);
    bit [7:0] out[$];
    bit [7:0] h[$];
    int p;
    int c;
    int lim_p;
    string sg;
    string se;
    p = 0;
    c = 0;
    lim_p = 0;
    foreach (recs[i]) begin
      if (recs[i].rkind == RK_HIT) begin
        bit [7:0] x;
        x = recs[i].bytes[0];
        if (p > 0 && x == h[h.size()-p]) begin
          // rule 1: X joins the run; at its limit the run is written at once
          c++;
          if (c == rep_limit(p)) begin
            fold_write(out, h, p, c);
            lim_p = p;
            p = 0;
          end
        end else begin
          // a HIT that continues a run just closed at its limit opens the next run at once
          if (lim_p > 0 && h.size() >= lim_p && x == h[h.size()-lim_p]) begin
            n_fold_after_limit[lim_p]++;
            if (cov_en) lim_q.push_back(lim_p);
            if (lim_p == 1) begin
              n_hit_after_8192++;
              push_event(EV_HIT_AFTER_8192);
            end
          end
          lim_p = 0;
          // rule 2: write the run, open {Q, 1} at the smallest Q with X = H[Q], or write X
          if (p > 0) fold_write(out, h, p, c);
          p = 0;
          for (int q = 1; q <= REP_PMAX && p == 0; q++)
          if (h.size() >= q && x == h[h.size()-q]) p = q;
          if (p > 0) c = 1;
          else out.push_back(x);
        end
        // rule 3
        h.push_back(x);
        if (h.size() > REP_PMAX) void'(h.pop_front());
      end else begin
        // MISS, TRAP, PRIV: the run first, then the record; the history empties
        if (p > 0) fold_write(out, h, p, c);
        p = 0;
        lim_p = 0;
        for (int k = 0; k < int'(recs[i].len); k++) out.push_back(recs[i].bytes[k]);
        h.delete();
      end
    end
    c_prev_commit = out.size();
    c_prev_run_p = p;
    c_prev_run_c = c;
    c_prev_hist = h;
    // the message closes: its open run is its last record
    if (p > 0) fold_write(out, h, p, c);
    sg = "";
    se = "";
    for (int i = 0; i < int'(m.nbytes); i++) sg = {sg, $sformatf("%02h", m.payload[i])};
    foreach (out[i]) se = {se, $sformatf("%02h", out[i])};
    if (sg != se)
      return fail(
        {
          $sformatf("%s: payload %s, the folding rules give %s for its records ", where, sg, se),
          "(stream.rst, Repeat folding: rules 1 to 3, count limits, the open run written at ",
          "the message's close)"
        }
      );
    return 1;
  endfunction

  // Close reason of the previous PKT_INST message, known once the next message is seen
  // (first_len and first_b0: the next message's first record). Room in the message: a HIT
  // that joins the run left open needs only the run's growth; any other record needs its
  // own bytes (a HIT one) behind the written run.
  local function bit classify_prev(bit [3:0] mtype, int first_len, bit [7:0] first_b0);
    close_e r;
    bit joins;
    bit fits;
    int p;
    if (!c_prev_ok) return 1;
    c_prev_ok = 0;
    p = c_prev_run_p;
    joins = (mtype == PKT_INST) && (mdl_rec_kind(first_b0) == RK_HIT) && (p > 0) &&
           (c_prev_hist.size() >= p) && (first_b0 == c_prev_hist[c_prev_hist.size()-p]);
    if (joins) fits = c_prev_commit + run_len(p, c_prev_run_c + 1) <= int'(MSG_BYTES);
    else fits = first_len <= int'(MSG_BYTES) - c_prev_nbytes;
    if (c_prev_flush) r = CL_FLUSH;
    else if (mtype == PKT_SYNC) r = CL_SYNC;
    else if (mtype == PKT_OVERFLOW) r = CL_OVF;
    else if (!fits) begin
      r = CL_FULL;
      if (joins) begin
        n_fold_grow[p]++;
        if (cov_en) grow_q.push_back(p);
        if (p == 1) begin
          n_rep_grow++;
          push_event(EV_REP_GROW);
        end
      end
    end else begin
      r = CL_IDLE;
      if (c_prev_valid_cyc - c_prev_last_cyc < longint'(idle_close))
        return fail(
          {
            $sformatf(
              "PKT_INST message of %0d bytes offered at cycle %0d ", c_prev_nbytes, c_prev_valid_cyc
            ),
            $sformatf(
              "closed %0d cycles after its last record (cycle %0d): ",
              c_prev_valid_cyc - c_prev_last_cyc,
              c_prev_last_cyc
            ),
            joins ? $sformatf(
              "the next record, a HIT, joins its open run {P=%0d, C=%0d} in the free bytes, ",
              p,
              c_prev_run_c
            ) : "the next record fits, ",
            "no SYNC/OVERFLOW/flush follows, ",
            $sformatf(
              "and IDLE_CLOSE is %0d (stream.rst, Instruction messages, Repeat folding)", idle_close
            )
          }
        );
    end
    n_close_run[r][p]++;
    if (cov_en) close_run_q.push_back((int'(r) << 4) | p);
    n_close[r]++;
    if (cov_en) close_q.push_back(int'(r));
    return 1;
  endfunction

  local function void snap_save();
    sn_ovf_wait = c_ovf_wait;
    sn_ovf_dropped = c_ovf_dropped;
    sn_ovf_ts = c_ovf_ts;
    sn_ovf_flush_max = c_ovf_flush_max;
    sn_last_pos = c_last_pos;
    sn_flush_pos = c_flush_pos;
    sn_prev_ok = c_prev_ok;
    sn_prev_flush = c_prev_flush;
    sn_prev_nbytes = c_prev_nbytes;
    sn_prev_commit = c_prev_commit;
    sn_prev_run_p = c_prev_run_p;
    sn_prev_run_c = c_prev_run_c;
    sn_prev_hist = c_prev_hist;
    sn_prev_last_cyc = c_prev_last_cyc;
    sn_prev_valid_cyc = c_prev_valid_cyc;
  endfunction

  local function void snap_restore();
    c_ovf_wait = sn_ovf_wait;
    c_ovf_dropped = sn_ovf_dropped;
    c_ovf_ts = sn_ovf_ts;
    c_ovf_flush_max = sn_ovf_flush_max;
    c_last_pos = sn_last_pos;
    c_flush_pos = sn_flush_pos;
    c_prev_ok = sn_prev_ok;
    c_prev_flush = sn_prev_flush;
    c_prev_nbytes = sn_prev_nbytes;
    c_prev_commit = sn_prev_commit;
    c_prev_run_p = sn_prev_run_p;
    c_prev_run_c = sn_prev_run_c;
    c_prev_hist = sn_prev_hist;
    c_prev_last_cyc = sn_prev_last_cyc;
    c_prev_valid_cyc = sn_prev_valid_cyc;
  endfunction

  // Check one message. In lenient mode an ambiguous resync slot is revisited: on a mismatch
  // within 64 messages of the resync the next candidate slot is tried and the messages
  // since the resync are replayed.
  function bit check_msg(mdl_msg_t m, longint cycle);
    bit ok;
    if (ovf_count_strict) return check_msg_one(m, cycle);
    if (c_ovf_wait && m.mtype == PKT_SYNC) begin
      snap_save();
      ok = check_msg_one(m, cycle);
      rs_active = ok && (rs_cands.size() > 0);
      rs_msgs.delete();
      rs_cycs.delete();
      rs_msgs.push_back(m);
      rs_cycs.push_back(cycle);
      return ok;
    end
    ok = check_msg_one(m, cycle);
    if (!rs_active) return ok;
    rs_msgs.push_back(m);
    rs_cycs.push_back(cycle);
    if (ok) begin
      if (rs_msgs.size() > 64) rs_active = 0;
      return 1;
    end
    while (rs_cands.size() > 0) begin
      ok = 1;
      snap_restore();
      n_err = 0;
      err = "";
      rs_force = rs_cands.pop_front();
      rs_replay = 1;
      foreach (rs_msgs[i]) if (ok) ok = check_msg_one(rs_msgs[i], rs_cycs[i]);
      rs_replay = 0;
      rs_force = -1;
      if (ok) return 1;
    end
    rs_active = 0;
    return 0;
  endfunction

  local function bit check_msg_one(mdl_msg_t m, longint cycle);
    mdl_item_t got;
    mdl_item_t exp;
    string where;
    where = $sformatf("message %0d (cycle %0d, type %0h, %0d bytes)", n_msgs[0], cycle, m.mtype,
                      m.nbytes);
    n_msgs[0]++;
    n_msgs[m.mtype]++;
    if (m.nbytes > MSG_BYTES) return fail({where, ": payload over MSG_BYTES"});
    got = '{kind: IT_REC, rkind: RK_BAD, default: 0};
    case (m.mtype)
      PKT_OVERFLOW: begin
        if (!classify_prev(m.mtype, 0, 8'h00)) return 0;
        if (m.nbytes != OVF_BYTES) return fail({where, ": OVERFLOW payload is not 2 bytes"});
        if (c_ovf_wait) c_ovf_dropped += int'({m.payload[1], m.payload[0]});
        else begin
          c_ovf_dropped = int'({m.payload[1], m.payload[0]});
          c_ovf_ts = m.ts;
          c_ovf_flush_max = -1;
        end
        n_dropped += longint'({m.payload[1], m.payload[0]});
        c_ovf_wait = 1;
        n_ovf_msgs++;
        if (!check_flush(m, where)) return 0;
        return 1;
      end
      PKT_SYNC: begin
        bit kind_end;
        if (!classify_prev(m.mtype, 0, 8'h00)) return 0;
        if (m.nbytes != ISYNC_BYTES) return fail({where, ": SYNC payload is not 9 bytes"});
        if (m.payload[0][7:3] != 5'd0) return fail({where, ": SYNC byte 0 bits 7:3 not zero"});
        kind_end = m.payload[0][2];
        got.kind = kind_end ? IT_SYNC_END : IT_SYNC_START;
        got.priv = m.payload[0][1:0];
        for (int i = 0; i < 8; i++) got.pc[8*i+:8] = m.payload[1+i];
        got.ts = m.ts;
        if (c_ovf_wait) begin
          if (kind_end)
            return fail(
              {
                $sformatf(
                  "%s: SYNC_END{pc=%h} after OVERFLOW before its SYNC_START", where, got.pc
                ),
                " (stream.rst, When a SYNC is emitted: SYNC_END only if a SYNC_START was",
                " emitted since the last OVERFLOW; Overflow: a flush during dropping emits none)"
              }
            );
          if (!resync(got.pc, got.priv, got.ts)) return 0;
          c_ovf_wait = 0;
          c_ovf_flush_max = -1;
        end else if (!kind_end) begin
          if (!resolve_enable(got.pc, got.priv, got.ts, where)) return 0;
        end else if (exp_q.size() > 0 && exp_q[0].kind == IT_SYNC_END && win_of.exists(
            exp_q[0].hpos
          )) begin
          if (!resolve_cut(got.pc, got.priv, where)) return 0;
        end
        if (!take(got, where, exp)) return 0;
        if (!kind_end && m.ts != exp.ts)
          return fail(
            $sformatf(
              "%s: SYNC_START ts %0h, expected %0h (retirement cycle %0d)",
              where,
              m.ts,
              exp.ts,
              exp.cycle)
          );
        if (kind_end && !exp.ts_late && m.ts != exp.ts)
          return fail(
            $sformatf(
              "%s: SYNC_END of an off point ts %0h, expected %0h (cycle %0d; filter.rst, Off points)",
              where,
              m.ts,
              exp.ts,
              exp.cycle)
          );
        if (kind_end && !ts_in(m.ts, exp.ts, g_ts))
          return fail(
            {
              $sformatf("%s: SYNC_END ts %0h, outside %0h..%0h ", where, m.ts, exp.ts, g_ts),
              "(from the cycle of the flush request; stream.rst, Timestamps)"
            }
          );
        if (kind_end) n_sync_end++;
        else n_sync_start++;
        if (!check_flush(m, where)) return 0;
        return 1;
      end
      PKT_INST: begin
        int pos;
        longint last_cyc;
        int first_len;
        bit [7:0] h[$];     // repeat history of the message as decoded, most recent last
        mdl_item_t recs[$]; // the expected records the payload stands for, in order
        if (c_ovf_wait && m.nbytes > 0)
          return fail(
            {
              where,
              ": records after OVERFLOW before its SYNC_START",
              " (stream.rst, Overflow; Decoding: R invalid until the next SYNC)"
            }
          );
        if (m.nbytes == 0 && !m.flush)
          return fail({where, ": empty PKT_INST message without flush"});
        first_len = (m.nbytes > 0) ? rec_len(m.payload[0], m.payload[(m.nbytes>2)?2 : 0]) : 0;
        if (!classify_prev(m.mtype, first_len, (m.nbytes > 0) ? m.payload[0] : 8'h00)) return 0;
        pos = 0;
        last_cyc = 0;
        while (pos < int'(m.nbytes)) begin
          bit [7:0] b0;
          bit [7:0] b1;
          bit [7:0] b2;
          int len;
          int per;
          mdl_rec_kind_e rk;
          b0 = m.payload[pos];
          b1 = (pos + 1 < int'(m.nbytes)) ? m.payload[pos+1] : 8'h00;
          b2 = (pos + 2 < int'(m.nbytes)) ? m.payload[pos+2] : 8'h00;
          rk = mdl_rec_kind(b0);
          len = rec_len(b0, b2);
          per = rep_period(b0);
          if (len == 0)
            return fail(
              {
                $sformatf("%s: byte %0d = %02h ", where, pos, b0),
                "is a reserved or malformed record code",
                " (stream.rst, Record encodings)"
              }
            );
          if (pos + len > int'(m.nbytes))
            return fail(
              {
                $sformatf("%s: record at byte %0d (%0d bytes) ", where, pos, len),
                "spans the message end (a record never spans two messages)"
              }
            );
          if (per > 0) begin
            int cnt;
            cnt = rep_count(b0, b1);
            if (h.size() < per)
              return fail(
                {
                  $sformatf("%s: repeat record %02h", where, b0),
                  (len == 2) ? $sformatf("%02h", b1) : "",
                  $sformatf(" (period %0d) at byte %0d with %0d ", per, pos, h.size()),
                  "HIT records in the message's repeat history (stream.rst, Repeat folding: ",
                  "a decoding error; the history starts empty in every message and after a ",
                  "MISS, TRAP or PRIV)"
                }
              );
            n_fold_recs[per]++;
            if (per == 1) n_repeat_recs++;
            if (cnt == rep_limit(per)) n_fold_limit[per]++;
            if (cnt == int'(IREC_REPEAT_LONG_MAX)) n_rep_8192++;
            if (cov_en) fold_q.push_back((per << 24) | ((len == 2) ? (1 << 20) : 0) | cnt);
            for (int i = 0; i < cnt; i++) begin
              got.kind = IT_REC;
              got.rkind = RK_HIT;
              got.len = 1;
              got.bytes[0] = h[h.size()-per];
              if (!take(
                  got,
                  $sformatf(
                    "%s repeat record (period %0d) at byte %0d occurrence %0d", where, per, pos, i
                  ),
                  exp
                ))
                return 0;
              h.push_back(got.bytes[0]);
              recs.push_back(exp);
              last_cyc = exp.cycle;
            end
          end else begin
            got.kind = IT_REC;
            got.rkind = rk;
            got.len = len;
            for (int i = 0; i < int'(IREC_MAX_BYTES); i++)
            got.bytes[i] = (i < len) ? m.payload[pos+i] : 8'h00;
            if (!take(got, $sformatf("%s record at byte %0d", where, pos), exp)) return 0;
            recs.push_back(exp);
            if (rk == RK_TRAP && exp.nt == 7) begin
              n_trap_unknown++;
              push_event(EV_TRAP_UNKNOWN);
            end
            if (rk == RK_OFF) begin
              n_off_taken++;
              last_off_rsn = b0[1:0];
            end
            if (pos == 0 && !exp.ts_late && m.ts != exp.ts)
              return fail(
                {
                  $sformatf("%s: ts %0h, expected %0h = ts of ", where, m.ts, exp.ts),
                  $sformatf("retirement cycle %0d of its first record", exp.cycle)
                }
              );
            if (pos == 0 && exp.ts_late && !ts_in(m.ts, exp.ts, g_ts))
              return fail(
                {
                  $sformatf(
                    "%s: ts %0h outside %0h..%0h: its first record ", where, m.ts, exp.ts, g_ts
                  ),
                  "is a TRAP with nh = 7, completed by the flush (from the flush request on)"
                }
              );
            last_cyc = exp.cycle;
            if (rk == RK_HIT) h.push_back(b0);
            else h.delete();
          end
          pos += len;
        end
        // the folding of these records by the rules, with the run written at the close
        if (!fold_check(m, recs, where)) return 0;
        if (m.nbytes == 0) begin
          n_marker++;
          push_event(EV_MARKER);
        end
        if (!check_flush(m, where)) return 0;
        c_prev_ok = (m.nbytes > 0);
        c_prev_flush = m.flush;
        c_prev_nbytes = m.nbytes;
        c_prev_last_cyc = last_cyc;
        c_prev_valid_cyc = cycle;
        return 1;
      end
      default: return fail({where, ": packet type not of an instruction source"});
    endcase
  endfunction

  // A message flagged flush ends a flush: everything before the flush must be out.
  local function bit check_flush(mdl_msg_t m, string where);
    int fpos;
    if (!m.flush) return 1;
    if (c_flush_pos.size() == 0) return fail({where, ": flush flag without a flush request"});
    fpos = c_flush_pos.pop_front();
    // the SYNC_END or marker that ends a flush carries the ts of its entry's cycle, an
    // OVERFLOW the ts of the cycle before
    if (m.mtype != PKT_INST || m.nbytes == 0) begin
      fl_end_ts[fpos]  = m.ts;
      fl_end_lag[fpos] = (m.mtype == PKT_OVERFLOW) ? 1 : 0;
    end
    if (fpos + 1 < hist.size() && hist[fpos+1].kind == H_DISABLE) begin
      dis_rec_t d;
      d.fpos = fpos;
      d.req_ts = hist[fpos].ts;
      d.end_ts = m.ts;
      d.by_ovf = (m.mtype == PKT_OVERFLOW);
      d.sync_end = (m.mtype == PKT_SYNC);
      dis_q.push_back(d);
      if (d.by_ovf) push_event(EV_DIS_OVF);
    end
    // a marker-only message takes the timestamp of the cycle its flush entry is written
    if (m.mtype == PKT_INST && m.nbytes == 0 && !ts_in(m.ts, hist[fpos].ts, g_ts))
      return fail(
        {
          $sformatf("%s: flush marker ts %0h outside %0h..%0h ", where, m.ts, hist[fpos].ts, g_ts),
          "(from the cycle of the flush request; stream.rst, Timestamps)"
        }
      );
    // between an OVERFLOW and its SYNC_START everything before the flush was dropped or
    // discarded; the SYNC_START must then come from a slot after this flush
    if (c_ovf_wait) begin
      if (fpos > c_ovf_flush_max) c_ovf_flush_max = fpos;
      n_ovf_flush++;
      push_event(EV_OVF_FLUSH);
      return 1;
    end
    if (exp_q.size() > 0 && exp_q[0].hpos < fpos)
      return fail(
        {
          $sformatf("%s: flush message sent while %s ", where, mdl_item_str(exp_q[0])),
          "from before the flush is still to come"
        }
      );
    return 1;
  endfunction

  // The last matched items and the next expected ones, for a failure report.
  function string dump();
    string s;
    s = {err_detail, "\n  last matched:\n"};
    foreach (last_q[i]) s = {s, "    ", mdl_item_str(last_q[i]), "\n"};
    s = {s, "  next expected:\n"};
    for (int i = 0; i < exp_q.size() && i < 6; i++) s = {s, "    ", mdl_item_str(exp_q[i]), "\n"};
    return s;
  endfunction

  // Number of expected items still outstanding (none in an OVERFLOW wait that a flush
  // closed: they were dropped or discarded).
  function int outstanding();
    if (ovf_wait_closed()) return 0;
    return exp_q.size();
  endfunction

  function int flushes_outstanding();
    return c_flush_pos.size();
  endfunction

  function bit final_check();
    if (n_err > 0) return 0;
    if (c_ovf_wait && !ovf_wait_closed())
      return fail("OVERFLOW message not followed by SYNC_START by the end");
    if (c_ovf_wait && !close_ovf_wait()) return 0;
    if (exp_q.size() > 0)
      return fail(
        $sformatf("%0d expected items never seen, first %s", exp_q.size(), mdl_item_str(exp_q[0]))
      );
    if (c_flush_pos.size() > 0)
      return fail($sformatf("%0d flush requests without a flush message", c_flush_pos.size()));
    return 1;
  endfunction
endclass
