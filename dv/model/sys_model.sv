// idl_sys_model_pkg: transaction-level reference model of the system domain's trace
// functions, written from the specification (doc/trig.rst: comparators, events, counters,
// sequencer, trigger, frame 5; doc/sys_src.rst and doc/stream.rst, System records: the
// system message source's packets). One class, sys_model.
//
// The model works on *groups*: one source cycle of one comparator source (a core cycle's
// retirement slots, or one tap handshake), given in the order in which their hits reach the
// system domain. Each group is one cycle of the event vector (n(e) = hits of comparator k);
// the terminal-count events it causes follow in the next cycles, one cycle per counter in a
// chain, before the next group. So the model is exact when groups reach the event stage at
// least a few system cycles apart (the tests space them; groups from different domains far
// enough that the crossing latencies, doc/trig.rst Latency, cannot reorder them).
// It predicts: per comparator the hits (CMP_HITS), the counters (CNT_VALUE), the sequencer
// path, the trigger (cycle, cause, TRIG_STATUS, TRIG_COUNT), and the system source's
// packets (PKT_SYNC at enable and at a flush with SYNC, PKT_SEQ, PKT_TRIGGER, PKT_SWSTIM,
// PKT_RUNCTL) in the order the sink must hold them. Periodic SYNC and OVERFLOW are checked by
// the tests that provoke them. A PKT_RUNCTL (doc/stream.rst, System records) is predicted from
// an edge of a core's run-control pins (runctl: halted or running rising, as the core drives
// them) with the window of timestamps that its path allows (doc/ctm.rst, Run-control events;
// doc/sys_src.rst, Latency; doc/timestamp.rst, Lag and skew bound). File list:
// dv/model/model.f (after rtl/pkg/idl_pkg.sv).
package idl_sys_model_pkg;
  import idl_pkg::*;

  // Event numbers (doc/trig.rst, Events)
  localparam int unsigned EVT_CMP0 = 0;
  localparam int unsigned EVT_TC0 = 8;
  localparam int unsigned EVT_EXT0 = 12;
  localparam int unsigned EVT_MON0 = 16;
  localparam int unsigned NUM_EVT = 32;
  // Comparator sources and modes (doc/trig.rst, Comparators)
  localparam int unsigned CSRC_PC = 0;
  localparam int unsigned CSRC_AR = 1;
  localparam int unsigned CSRC_AW = 2;
  localparam int unsigned CSRC_R = 3;
  localparam int unsigned CSRC_W = 4;
  localparam int unsigned CMODE_MASK = 0;
  localparam int unsigned CMODE_IN = 1;
  localparam int unsigned CMODE_OUT = 2;
  localparam int unsigned CMODE_GT = 3;
  localparam int unsigned CMODE_LT = 4;
  // Frame 5 offsets (doc/trig.rst, Registers)
  localparam logic [11:0] O_TRIG_CTRL = 12'h000;
  localparam logic [11:0] O_TRIG_STATUS = 12'h004;
  localparam logic [11:0] O_TRIG_COUNT = 12'h008;
  localparam logic [11:0] O_SEQ_TRANS0 = 12'h010;
  localparam logic [11:0] O_CNT_CTRL0 = 12'h040;
  localparam logic [11:0] O_CMP_CTRL0 = 12'h100;
  // Frame 8 offsets (doc/sys_src.rst, Registers)
  localparam logic [11:0] O_SYS_CTRL = 12'h000;
  localparam logic [11:0] O_SYS_SYNC_PERIOD = 12'h004;
  localparam logic [11:0] O_SYS_STATUS = 12'h008;
  localparam logic [11:0] O_SYS_DROP_COUNT = 12'h00C;
  localparam logic [11:0] O_SYS_STIM1 = 12'h010;

  typedef struct {
    bit          en;
    int unsigned mode;
    int unsigned src;
    int unsigned idx;
    bit [63:0]   a;
    bit [63:0]   b;
  } cmp_cfg_t;

  typedef struct {
    int unsigned evt;
    bit          en;
    bit          reload;
    bit [31:0]   rl;  // CNT_RELOAD
  } cnt_cfg_t;

  typedef struct {
    bit          en0;
    int unsigned evt0;
    int unsigned next0;
    bit          en1;
    int unsigned evt1;
    int unsigned next1;
  } seq_trans_t;

  typedef struct {
    bit          en;
    bit          evt_en;
    bit          seq_en;
    int unsigned final_st;
    int unsigned evt;
  } trig_cfg_t;

  // PKT_RUNCTL event codes (doc/stream.rst, System records)
  localparam int unsigned RC_EV_HALTED = 1;
  localparam int unsigned RC_EV_RESUMED = 2;

  // One expected packet of the system source.
  typedef struct {
    int unsigned  ptype;
    byte unsigned payload[$];
    int           grp;    // group that caused it (-1: a register write or a flush)
    // PKT_RUNCTL only: the core, the event and the timestamp window, in trace cycles of the
    // time base counted by the testbench (see runctl)
    int           core;
    int unsigned  ev;
    longint       tcyc;   // the testbench's count at the pin edge
    longint       ts_lo;
    longint       ts_hi;
  } sys_pkt_t;

  class sys_model;
    int unsigned num_cores;
    int unsigned num_taps;

    // Configuration, as the test wrote it
    cmp_cfg_t   cmp[NUM_CMP];
    cnt_cfg_t   cnt[NUM_CNT];
    seq_trans_t seq[NUM_SEQ];
    trig_cfg_t  trig;
    bit         sys_en;  // SYS_CTRL.EN

    // State of the trigger unit
    bit          armed;
    bit          triggered;
    int unsigned state;
    bit [31:0]   cnt_value[NUM_CNT];
    bit          cnt_done[NUM_CNT];
    bit          tc_pend[NUM_CNT];  // terminal count reached: event in the next cycle
    bit          last_p;            // cause of the last trigger: final state
    bit          last_e;            // cause of the last trigger: event
    bit [31:0]   trig_count;
    bit [31:0]   cmp_hits[NUM_CMP];

    // Results
    sys_pkt_t    exp_q[$];         // expected packets of the system source, in order
    int          n_grp;            // groups given so far
    int          trig_grp;         // group in which the last trigger fired (-1: none)
    int unsigned n_tc[NUM_CNT];    // terminal counts per counter (coverage)
    int unsigned trans_q[$];       // sequencer changes as prev * 4 + next (coverage)
    int unsigned n_hit_grp[NUM_CMP];  // groups with a hit per comparator

    // Clock periods (ps) for the PKT_RUNCTL windows: core, system, trace (set_periods)
    real t_core = 2222.0;
    real t_sys = 2500.0;
    real t_trace = 2506.0;

    function new(int unsigned num_cores, int unsigned num_taps);
      this.num_cores = num_cores;
      this.num_taps  = num_taps;
      reset();
    endfunction

    function void set_periods(real tc, real ts, real tt);
      t_core  = tc;
      t_sys   = ts;
      t_trace = tt;
    endfunction

    // Reset values (doc/trig.rst, Registers; doc/sys_src.rst, Registers).
    function void reset();
      foreach (cmp[k]) cmp[k] = '{default: 0};
      foreach (cnt[c]) cnt[c] = '{default: 0};
      foreach (seq[s]) seq[s] = '{default: 0};
      trig = '{default: 0};
      trig.final_st = 3;
      sys_en = 0;
      armed = 0;
      triggered = 0;
      state = 0;
      foreach (cnt_value[c]) begin
        cnt_value[c] = 0;
        cnt_done[c]  = 1;
        tc_pend[c]   = 0;
      end
      last_p = 0;
      last_e = 0;
      trig_count = 0;
      foreach (cmp_hits[k]) cmp_hits[k] = 0;
      exp_q.delete();
      n_grp = 0;
      trig_grp = -1;
    endfunction

    // ---------------------------------------------------------------------------------
    // Register words
    // ---------------------------------------------------------------------------------
    function bit [31:0] cmp_ctrl_word(int k);
      return 32'(cmp[k].en) | (32'(cmp[k].mode & 7) << 1) | (32'(cmp[k].src & 7) << 4) |
             (32'(cmp[k].idx & 3) << 8);
    endfunction

    function bit [31:0] cnt_ctrl_word(int c);
      return 32'(cnt[c].evt & 31) | (32'(cnt[c].en) << 8) | (32'(cnt[c].reload) << 9);
    endfunction

    function bit [31:0] seq_word(int s);
      return 32'(seq[s].evt0 & 31) | (32'(seq[s].next0 & 3) << 5) | (32'(seq[s].en0) << 7) |
             (32'(seq[s].evt1 & 31) << 8) | (32'(seq[s].next1 & 3) << 13) |
             (32'(seq[s].en1) << 15);
    endfunction

    // TRIG_CTRL with ARM as given.
    function bit [31:0] trig_ctrl_word(bit arm);
      return 32'(trig.en) | (32'(arm) << 1) | (32'(trig.evt_en) << 2) |
             (32'(trig.seq_en) << 3) | (32'(trig.final_st & 3) << 4) | (32'(trig.evt & 31) << 8);
    endfunction

    // TRIG_CTRL as read back (ARM reads 0).
    function bit [31:0] trig_ctrl_read();
      return trig_ctrl_word(0);
    endfunction

    function bit [31:0] trig_status_word();
      return 32'(armed) | (32'(triggered) << 1) | (32'(state) << 2) | (32'(last_p) << 4) |
             (32'(last_e) << 5);
    endfunction

    // The system PKT_SYNC byte: {triggered, armed, state}.
    function byte unsigned state_byte();
      return 8'((triggered << 3) | (armed << 2) | state);
    endfunction

    // ---------------------------------------------------------------------------------
    // Control writes (the test calls these when it writes the register)
    // ---------------------------------------------------------------------------------
    // CMP_CTRL write: EN rising clears CMP_HITS.
    function void write_cmp(int k, cmp_cfg_t c);
      if (c.en && !cmp[k].en) cmp_hits[k] = 0;
      cmp[k] = c;
    endfunction

    // TRIG_CTRL write.
    function void write_trig(trig_cfg_t t, bit arm);
      trig = t;
      if (!t.en) begin
        armed = 0;
        return;
      end
      if (arm) do_arm();
    endfunction

    protected function void do_arm();
      sys_pkt_t p;
      int unsigned prev;
      prev = state;
      armed = 1;
      triggered = 0;
      state = 0;
      last_p = 0;
      last_e = 0;
      foreach (cnt_value[c]) begin
        cnt_value[c] = cnt[c].rl;
        cnt_done[c]  = 0;
        tc_pend[c]   = 0;
      end
      if (sys_en) begin
        p.ptype = PKT_SEQ;
        p.payload = '{8'(16 | (prev << 2))};
        p.grp = -1;
        exp_q.push_back(p);
      end
    endfunction

    // SYS_CTRL write.
    function void write_sys_en(bit en);
      if (en && !sys_en) begin
        sys_en = 1;
        push_sync(-1);
      end
      sys_en = en;
    endfunction

    function void push_sync(int grp);
      sys_pkt_t p;
      p.ptype = PKT_SYNC;
      p.payload = '{state_byte()};
      p.grp = grp;
      exp_q.push_back(p);
    endfunction

    // A flush of the system source with SYNC (SINK_CTRL.STOP, FUN_FLUSH with SYNC): answered
    // also while disabled.
    function void flush_sync();
      push_sync(-1);
    endfunction

    // SYS_STIMn write of data with strobes strb.
    function void stim(int n, bit [31:0] data, bit [3:0] strb);
      sys_pkt_t p;
      if (!sys_en || strb == 0) return;
      p.ptype = PKT_SWSTIM;
      for (int i = 0; i < n; i++) p.payload.push_back(strb[i] ? data[8*i+:8] : 8'h00);
      p.grp = -1;
      exp_q.push_back(p);
    endfunction

    // ---------------------------------------------------------------------------------
    // Run-control events
    // ---------------------------------------------------------------------------------
    // An event of core c's run-control pins (ev: RC_EV_HALTED for a rising edge of halted,
    // RC_EV_RESUMED for a rising edge of running), seen at the falling core-clock edge before
    // the block samples it, when the testbench's count of the time base (trace cycles of the
    // subsystem's gated trace clock since reset) was tcyc. While SYS_CTRL.EN is set it is one
    // PKT_RUNCTL {ev, c}. Its timestamp window, from the specification:
    // * path (doc/ctm.rst, Run-control events; doc/sys_src.rst, Latency): half a core cycle to
    //   the pin register, the edge seen and the synchronizer's toggle (or its pending flag)
    //   1 to 2 core cycles later, first synchronizer flop 0 to 1 system cycle, second flop and
    //   pulse register one each, the hub's pulse to the source 0 or 1 more; the entry is
    //   stamped with the system-domain timestamp of that cycle: 1.5 Tc + 2 Ts to 2.5 Tc + 4 Ts;
    // * the system-domain timestamp lags the generator by 3 Ts + Tt to 5 Ts + Tt
    //   (doc/timestamp.rst, Lag and skew bound), and the generator counts from the trace
    //   domain's reset release, two trace cycles after the testbench's count starts;
    // * one trace cycle either side for the testbench's sampling of its count.
    // A second event of the same core waits while the first is in the crossing (busy_cycles,
    // applied by the scoreboard); stop_cycles widens the window of an event seen while the
    // subsystem's clocks were stopped (its crossing starts when the core gate reopens, two or
    // three core edges after the exit, doc/pwr.rst, Subsystem quiesce).
    function void runctl(int c, int unsigned ev, longint tcyc);
      sys_pkt_t p;
      real lo_ps;
      real hi_ps;
      if (!sys_en) return;
      lo_ps = 1.5 * t_core + 2.0 * t_sys - (5.0 * t_sys + t_trace);
      hi_ps = 2.5 * t_core + 4.0 * t_sys - (3.0 * t_sys + t_trace);
      p.ptype = PKT_RUNCTL;
      p.payload = '{8'((ev << 4) | (c & 15))};
      p.grp = -1;
      p.core = c;
      p.ev = ev;
      p.tcyc = tcyc;
      p.ts_lo = tcyc + longint'($floor(lo_ps / t_trace)) - 2 - 1;
      p.ts_hi = tcyc + longint'($ceil(hi_ps / t_trace)) - 2 + 1;
      exp_q.push_back(p);
    endfunction

    // Trace cycles that an event may wait behind the previous one of its core: the
    // synchronizer's busy time, its toggle and the acknowledge back (3 system plus 4 core
    // cycles), plus one.
    function longint busy_cycles();
      return longint'($ceil((3.0 * t_sys + 4.0 * t_core) / t_trace)) + 1;
    endfunction

    // Trace cycles added to the window of an event seen while the subsystem was stopped:
    // three core and three system edges after the exit before its crossing starts.
    function longint stop_cycles();
      return longint'($ceil((3.0 * t_core + 3.0 * t_sys) / t_trace)) + 1;
    endfunction

    // ---------------------------------------------------------------------------------
    // Comparators
    // ---------------------------------------------------------------------------------
    function bit match(int k, bit [63:0] x);
      case (cmp[k].mode)
        CMODE_MASK: return (x & cmp[k].b) == (cmp[k].a & cmp[k].b);
        CMODE_IN:   return cmp[k].a <= x && x <= cmp[k].b;
        CMODE_OUT:  return x < cmp[k].a || x > cmp[k].b;
        CMODE_GT:   return x > cmp[k].a;
        CMODE_LT:   return x < cmp[k].a;
        default:    return 0;
      endcase
    endfunction

    // Hits of comparator k in one core cycle of core c (the valid slots' pcs and types).
    function int unsigned pc_hits(int k, int c, bit [63:0] pcs[$], int unsigned itypes[$]);
      int unsigned h;
      if (!cmp[k].en || cmp[k].src != CSRC_PC || cmp[k].idx != c || c >= num_cores) return 0;
      h = 0;
      foreach (pcs[i]) begin
        if (itypes[i] == ITYPE_EXC || itypes[i] == ITYPE_INT) continue;
        if (match(k, pcs[i])) h++;
      end
      return h;
    endfunction

    // Hit of comparator k on one handshake of channel src (CSRC_AR..CSRC_W) of tap j.
    function int unsigned tap_hits(int k, int j, int unsigned src, bit [63:0] x);
      bit [63:0] v;
      if (!cmp[k].en || cmp[k].src != src || cmp[k].idx != j || j >= num_taps) return 0;
      v = (src == CSRC_AR || src == CSRC_AW) ? 64'(x[AXI_ADDR_W-1:0]) : x;
      return match(k, v) ? 1 : 0;
    endfunction

    // ---------------------------------------------------------------------------------
    // Groups: one source cycle each, in arrival order
    // ---------------------------------------------------------------------------------
    // One core cycle of core c. Returns the group number.
    function int pc_cycle(int c, bit [63:0] pcs[$], int unsigned itypes[$]);
      int unsigned n[NUM_EVT];
      foreach (n[e]) n[e] = 0;
      for (int k = 0; k < NUM_CMP; k++) n[EVT_CMP0+k] = pc_hits(k, c, pcs, itypes);
      return run_group(n);
    endfunction

    // One handshake of channel src of tap j with value x. Returns the group number.
    function int tap_hs(int j, int unsigned src, bit [63:0] x);
      int unsigned n[NUM_EVT];
      foreach (n[e]) n[e] = 0;
      for (int k = 0; k < NUM_CMP; k++) n[EVT_CMP0+k] = tap_hits(k, j, src, x);
      return run_group(n);
    endfunction

    // The group's cycle, then the cycles of the terminal counts it causes.
    protected function int run_group(int unsigned n[NUM_EVT]);
      int g;
      g = n_grp;
      n_grp++;
      for (int k = 0; k < NUM_CMP; k++) begin
        if (n[EVT_CMP0+k] != 0) n_hit_grp[k]++;
        cmp_hits[k] = (64'(cmp_hits[k]) + n[EVT_CMP0+k] > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF :
            cmp_hits[k] + n[EVT_CMP0+k];
      end
      cycle(n, g);
      for (int i = 0; i < 2 * NUM_CNT; i++) begin
        int unsigned z[NUM_EVT];
        foreach (z[e]) z[e] = 0;
        cycle(z, g);
      end
      return g;
    endfunction

    // One system cycle of the event stage: n are this cycle's counts of the events other
    // than the terminal counts, which come from the previous cycle.
    protected function void cycle(int unsigned n[NUM_EVT], int g);
      bit          tc_next[NUM_CNT];
      int unsigned nxt;
      bit          f0;
      bit          f1;
      bit          p;
      bit          e;
      for (int c = 0; c < NUM_CNT; c++) begin
        n[EVT_TC0+c] = tc_pend[c] ? 1 : 0;
        tc_pend[c] = 0;
        tc_next[c] = 0;
      end
      if (!armed) return;
      // counters
      for (int c = 0; c < NUM_CNT; c++) begin
        int unsigned m;
        int unsigned v1;
        int unsigned x;
        if (!cnt[c].en || cnt_done[c]) continue;
        m = n[cnt[c].evt];
        if (m == 0) continue;
        // doc/trig.rst, Counters: V' = max(V, 1); the x = n - V' events past a terminal count
        // carry into the reloaded count when x < R.
        v1 = (cnt_value[c] == 0) ? 1 : cnt_value[c];
        if (m >= v1) begin
          tc_next[c] = 1;
          n_tc[c]++;
          if (cnt[c].reload) begin
            x = m - v1;
            cnt_value[c] = (x < cnt[c].rl) ? cnt[c].rl - x : cnt[c].rl;
          end else begin
            cnt_value[c] = 0;
            cnt_done[c]  = 1;
          end
        end else cnt_value[c] = cnt_value[c] - m;
      end
      // sequencer
      f0 = seq[state].en0 && n[seq[state].evt0] != 0;
      f1 = seq[state].en1 && n[seq[state].evt1] != 0;
      nxt = f0 ? seq[state].next0 : f1 ? seq[state].next1 : state;
      // trigger
      p = trig.seq_en && nxt != state && nxt == trig.final_st;
      e = trig.evt_en && n[trig.evt] != 0;
      if (nxt != state) begin
        if (sys_en) begin
          sys_pkt_t pk;
          pk.ptype = PKT_SEQ;
          pk.payload = '{8'((state << 2) | nxt)};
          pk.grp = g;
          exp_q.push_back(pk);
        end
        trans_q.push_back(state * 4 + nxt);
        state = nxt;
      end
      if (p || e) begin
        armed = 0;
        triggered = 1;
        last_p = p;
        last_e = e;
        trig_grp = g;
        if (trig_count != 32'hFFFF_FFFF) trig_count++;
        if (sys_en) begin
          sys_pkt_t pk;
          pk.ptype = PKT_TRIGGER;
          pk.payload = '{8'((e << 3) | (p << 2) | state)};
          pk.grp = g;
          exp_q.push_back(pk);
        end
        return;
      end
      foreach (tc_next[c]) tc_pend[c] = tc_next[c];
    endfunction

    // ---------------------------------------------------------------------------------
    // Checks
    // ---------------------------------------------------------------------------------
    static function string pkt_str(int unsigned ptype, byte unsigned payload[$]);
      string s;
      s = $sformatf("type %0h [", ptype);
      foreach (payload[i]) s = {s, $sformatf(" %02h", payload[i])};
      return {s, " ]"};
    endfunction

    // "" when the packets (type, payload) of the system source got, in stream order, equal
    // exp_q exactly; otherwise the first difference.
    function string compare(int unsigned types[$], byte unsigned payloads[$][$]);
      int unsigned n;
      n = (types.size() < exp_q.size()) ? types.size() : exp_q.size();
      for (int unsigned i = 0; i < n; i++) begin
        bit same;
        same = types[i] == exp_q[i].ptype && payloads[i].size() == exp_q[i].payload.size();
        if (same) foreach (payloads[i][b]) if (payloads[i][b] != exp_q[i].payload[b]) same = 0;
        if (!same)
          return $sformatf(
            "system packet %0d is %s, expected %s (group %0d)",
            i,
            pkt_str(
              types[i], payloads[i]
            ),
            pkt_str(
              exp_q[i].ptype, exp_q[i].payload
            ),
            exp_q[i].grp
          );
      end
      if (types.size() != exp_q.size())
        return $sformatf(
          "%0d system packets in the sink, %0d expected%s",
          types.size(),
          exp_q.size(),
          (types.size() > n) ? {"; first extra: ", pkt_str(
            types[n], payloads[n]
          )} : {"; first missing: ", pkt_str(
            exp_q[n].ptype, exp_q[n].payload
          )}
        );
      return "";
    endfunction
  endclass
endpackage
