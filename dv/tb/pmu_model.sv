// pmu_model: expected counters of one tap's performance monitor (doc/pmu.rst, Counting rules
// and Command timing), computed from the tap agent's own record of what it drove
// (axi_tap_agent.recs: every transaction with the cycle of each handshake).
// Cycles: the agent numbers a handshake by the edge that completed it; the capture register
// shows it in the cycle that starts at that edge, and the tracker's events are at evt
// TRK_LAT = 3 cycles later (doc/axi_tracker.rst, Pipeline and event timing). A register
// access accepted by the monitor in cycle c (same numbering) is given to command(), which
// counts the events at evt up to cycle c before the command acts (SNAPSHOT, CLEAR, STOP,
// START in that order; STOP wins over START).
// Per transaction, from the spec and the record, never from the design:
//   start address   the AxADDR driven (window w: WIN_BASE[w] <= a <= WIN_LIMIT[w], enabled)
//   read bytes      S - a + AxLEN * S (INCR, WRAP), (AxLEN + 1) * (S - a) (FIXED), S = 2^AxSIZE
//                   (above 8 counts as 8), a = AxADDR mod S, saturating at 4095
//   write bytes     strobe bits of the data burst the tracker gives to the AW: bursts in AW
//                   order; up to W_EARLY bursts ended before their AW are held, later ones
//                   report 0 (doc/axi_tracker.rst, Writes and write data before its address)
//   latency         last R beat or B handshake minus the address handshake (saturating)
//   bin             number of bounds i < HIST_BINS - 1 with BOUND[i] <= latency
//   occupancy       tracked transactions with the address handshake at or before cycle h and
//                   the completion after it (levels after the update stage)
// Untracked transactions (table full) come from the test (untrk[rec], from bus_scoreboard's
// independent model of the tracker's tables); by default every transaction is tracked.
// Counters saturate (sat) or wrap at their widths, setting their overflow flag; every
// cycle with an increment past the largest value is one cnt_ovf pulse (n_ovf_pulses).
class pmu_model;
  localparam int unsigned NUM_WIN = 3;
  localparam int unsigned MAX_BINS = 16;
  localparam int unsigned TRK_LAT = 3;
  localparam int unsigned W_EARLY = 4;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned BYTES_W = 48;
  localparam int unsigned CYC_W = 48;
  localparam longint unsigned TXN_BYTES_MAX = 4095;
  localparam longint unsigned TXN_LAT_MAX = 65535;
  // PMU_OVF fields
  localparam int unsigned OVF_RD_COUNT = 0;
  localparam int unsigned OVF_WR_COUNT = 3;
  localparam int unsigned OVF_RD_BYTES = 6;
  localparam int unsigned OVF_WR_BYTES = 9;
  localparam int unsigned OVF_RD_HIST = 12;
  localparam int unsigned OVF_WR_HIST = 13;
  localparam int unsigned OVF_CYCLE = 14;
  localparam int unsigned OVF_RD_UNTRK = 15;
  localparam int unsigned OVF_WR_UNTRK = 16;

  typedef struct {
    longint unsigned rd_count[NUM_WIN];
    longint unsigned wr_count[NUM_WIN];
    longint unsigned rd_bytes[NUM_WIN];
    longint unsigned wr_bytes[NUM_WIN];
    longint unsigned rd_hist[MAX_BINS];
    longint unsigned wr_hist[MAX_BINS];
    longint unsigned rd_untrk;
    longint unsigned wr_untrk;
    int unsigned     rd_peak;
    int unsigned     wr_peak;
    longint unsigned cycle;
    bit [16:0]       ovf;
  } cnt_t;

  // Configuration (programmed by the test while the monitor is stopped)
  int unsigned      hist_bins;
  bit [39:0]        win_base[NUM_WIN];
  bit [39:0]        win_limit[NUM_WIN];
  bit [NUM_WIN-1:0] win_en;
  bit [15:0]        rd_bound[MAX_BINS-1];
  bit [15:0]        wr_bound[MAX_BINS-1];
  bit [15:0]        rd_thresh;
  bit [15:0]        wr_thresh;
  bit               lat_ev_en;
  bit               sat;

  // State
  axi_tap_agent     agt;
  bit               untrk[axi_txn_rec];  // set by the test: untracked transactions
  cnt_t             live;
  cnt_t             snap;
  bit               snap_taken;
  bit               running;
  longint           run_from;            // first evt cycle not yet counted while running
  // Events (counted starts and dones), for the trigger unit and the coverage
  longint unsigned  n_win_pulse[NUM_WIN];  // cycles with a counted start in window w
  longint unsigned  n_lat_pulse;           // cycles with a counted done above its threshold
  bit               ovf_cyc[longint];      // evt cycles with an increment past the largest value
  longint           first_win_cyc[NUM_WIN];  // evt cycle of the first window-w pulse (-1)
  int unsigned      n_on_bound[2];         // counted dones (rd, wr) with latency on a bound
  int unsigned      bound_hits;            // times W_EARLY early bursts were held at once (record)
  pmu_coverage      cov;
  bit               verbose;               // print every overflow

  protected longint unsigned wbytes[axi_txn_rec];  // write bytes as the tracker assigns them
  typedef struct {
    longint     k;  // evt cycle
    axi_txn_rec t;
  } ev_t;
  protected ev_t evs[$];  // start and done events of count_events

  function new(axi_tap_agent a, int unsigned hist_bins, pmu_coverage cov = null);
    agt = a;
    this.hist_bins = hist_bins;
    this.cov = cov;
    reset();
  endfunction

  // The state after reset (doc/pmu.rst, Registers): stopped, counters and snapshot zero,
  // configuration at its reset values.
  function void reset();
    for (int w = 0; w < NUM_WIN; w++) begin
      win_base[w] = '0;
      win_limit[w] = '1;
      first_win_cyc[w] = -1;
      n_win_pulse[w] = 0;
    end
    win_en = '0;
    for (int i = 0; i < MAX_BINS - 1; i++) begin
      rd_bound[i] = 16'(16 * (i + 1));
      wr_bound[i] = 16'(16 * (i + 1));
    end
    rd_thresh = 16'hFFFF;
    wr_thresh = 16'hFFFF;
    lat_ev_en = 0;
    sat = 1;
    clear_cnt(live);
    clear_cnt(snap);
    snap_taken = 0;
    running = 0;
    n_lat_pulse = 0;
    ovf_cyc.delete();
    n_on_bound = '{0, 0};
    untrk.delete();
  endfunction

  function void clear_cnt(ref cnt_t c);
    for (int w = 0; w < NUM_WIN; w++) begin
      c.rd_count[w] = 0;
      c.wr_count[w] = 0;
      c.rd_bytes[w] = 0;
      c.wr_bytes[w] = 0;
    end
    for (int k = 0; k < MAX_BINS; k++) begin
      c.rd_hist[k] = 0;
      c.wr_hist[k] = 0;
    end
    c.rd_untrk = 0;
    c.wr_untrk = 0;
    c.rd_peak = 0;
    c.wr_peak = 0;
    c.cycle = 0;
    c.ovf = '0;
  endfunction

  // Adds inc to a counter of width w: saturate or wrap, flag and pulses past the largest value.
  function void add(ref longint unsigned v, input longint unsigned inc, input int unsigned w,
                    input int unsigned flag, input longint k);
    longint unsigned mx = (w >= 64) ? '1 : ((longint'(1) << w) - 1);
    if (inc == 0) return;
    if (inc > mx - v) begin
      live.ovf[flag] = 1'b1;
      ovf_cyc[k] = 1;
      if (verbose)
        $display("pmu_model: flag %0d overflows at evt cycle %0d (+%0d from %0h)", flag, k, inc, v);
      v = sat ? mx : ((v + inc) & mx);
    end else begin
      v += inc;
    end
  endfunction

  // CYCLE adds one per running cycle k0, k0 + 1, ...: each increment past the largest value
  // overflows in its cycle (saturating: every later cycle; wrapping: once per wrap).
  function void add_cycles(longint k0, longint unsigned n);
    longint unsigned mx = (longint'(1) << CYC_W) - 1;
    longint unsigned room = mx - live.cycle;
    if (n == 0) return;
    if (n <= room) begin
      live.cycle += n;
      return;
    end
    live.ovf[OVF_CYCLE] = 1'b1;
    if (verbose) $display("pmu_model: CYCLE overflows at evt cycle %0d", k0 + longint'(room));
    if (sat) begin
      for (longint unsigned i = room; i < n; i++) ovf_cyc[k0+longint'(i)] = 1;
      live.cycle = mx;
    end else begin
      ovf_cyc[k0+longint'(room)] = 1;
      live.cycle = (live.cycle + n) & mx;
    end
  endfunction

  // Cycles with a cnt_ovf pulse so far (one pulse for every overflow of one cycle).
  function longint unsigned n_ovf_pulses();
    return ovf_cyc.num();
  endfunction

  function bit in_win(int w, bit [39:0] a);
    return win_en[w] && (win_base[w] <= a) && (a <= win_limit[w]);
  endfunction

  function bit tracked(axi_txn_rec t);
    return !(untrk.exists(t) && untrk[t]);
  endfunction

  function longint unsigned rd_bytes_of(axi_txn_rec t);
    longint unsigned s = (t.size > 3) ? 8 : (longint'(1) << t.size);
    longint unsigned a = longint'(t.addr) % s;
    longint unsigned n;
    if (t.burst == idl_pkg::AXI_BURST_FIXED) n = (longint'(t.len) + 1) * (s - a);
    else n = s - a + longint'(t.len) * s;
    return (n > TXN_BYTES_MAX) ? TXN_BYTES_MAX : n;
  endfunction

  // The bytes of the write data bursts as the tracker gives them to the AWs: burst n to the
  // n-th AW; a burst that ended before its AW is held while fewer than W_EARLY are held and
  // none is past the bound, else it is past the bound and its write reports 0. An AW and a
  // burst end in one cycle: the AW takes a held burst first.
  function void assign_wbytes();
    axi_txn_rec ws[$];
    longint unsigned fifo[$];
    int unsigned past;
    int unsigned na;
    int unsigned nb;
    int unsigned waiting;
    longint unsigned held_for[int unsigned];  // AW index -> bytes (or 0 past the bound)
    wbytes.delete();
    bound_hits = 0;
    foreach (agt.wgen[i]) ws.push_back(agt.wgen[i]);
    past = 0;
    na = 0;
    nb = 0;
    waiting = 0;
    forever begin
      longint ca;
      longint cb;
      ca = (na < ws.size()) ? ws[na].cyc_addr : -1;
      cb = (nb < ws.size() && ws[nb].cyc_beat.size() == ws[nb].nbeats()) ?
          ws[nb].cyc_beat[ws[nb].nbeats()-1] : -1;
      if (ca < 0 && cb < 0) break;
      if (ca >= 0 && (cb < 0 || ca <= cb)) begin
        // an AW: takes the oldest held burst, else waits for its burst
        if (fifo.size() > 0) held_for[na] = fifo.pop_front();
        else if (past > 0) begin
          past--;
          held_for[na] = 0;
        end else waiting++;
        na++;
      end else begin
        longint unsigned b = 0;
        foreach (ws[nb].strb[k]) b += $countones(ws[nb].strb[k]);
        if (b > TXN_BYTES_MAX) b = TXN_BYTES_MAX;
        if (waiting > 0) begin
          waiting--;
          held_for[nb] = b;
        end else if (fifo.size() < W_EARLY && past == 0) begin
          fifo.push_back(b);
          if (fifo.size() == W_EARLY) bound_hits++;
        end else past++;
        nb++;
      end
    end
    foreach (ws[i]) if (held_for.exists(i)) wbytes[ws[i]] = held_for[i];
  endfunction

  function int unsigned bin_of(bit rd, longint unsigned lat);
    int unsigned k = 0;
    for (int i = 0; i < int'(hist_bins) - 1; i++) if ((rd ? rd_bound[i] : wr_bound[i]) <= lat) k++;
    return k;
  endfunction

  function bit on_bound(bit rd, longint unsigned lat);
    for (int i = 0; i < int'(hist_bins) - 1; i++)
    if ((rd ? rd_bound[i] : wr_bound[i]) == lat) return 1;
    return 0;
  endfunction

  // Occupancy of a direction after the handshakes of cycle h.
  function int unsigned occ_at(bit rd, longint h);
    int unsigned n = 0;
    foreach (agt.recs[i]) begin
      axi_txn_rec t = agt.recs[i];
      if ((t.dir == axi_txn_rec::RD) != rd || !tracked(t)) continue;
      if (t.cyc_addr >= 0 && t.cyc_addr <= h && (t.cyc_resp < 0 || t.cyc_resp > h)) n++;
    end
    return n;
  endfunction

  // Counts the events at evt in cycles k0..k1 into live (the monitor runs in all of them).
  function void count_events(longint k0, longint k1);
    longint lat_cyc[longint];
    longint win_cyc[NUM_WIN][longint];
    if (k1 < k0) return;
    assign_wbytes();
    add_cycles(k0, longint'(k1 - k0 + 1));
    // the events in the order of their cycles (a counter's overflow is the increment that
    // passes its largest value, so the order of the increments matters)
    evs.delete();
    foreach (agt.recs[i]) begin
      axi_txn_rec t = agt.recs[i];
      if (t.cyc_addr < 0 || t.orphan) continue;
      evs.push_back('{t.cyc_addr + TRK_LAT, t});
      if (t.cyc_resp >= 0) evs.push_back('{t.cyc_resp + TRK_LAT, t});
    end
    evs.sort() with (item.k);
    foreach (evs[i]) begin
      axi_txn_rec t = evs[i].t;
      bit rd = (t.dir == axi_txn_rec::RD);
      longint ks = t.cyc_addr + TRK_LAT;
      longint kd = t.cyc_resp + TRK_LAT;
      if (evs[i].k != ks && evs[i].k != kd) continue;
      // start event
      if (evs[i].k == ks && ks >= k0 && ks <= k1) begin
        if (!tracked(t)) begin
          if (rd) add(live.rd_untrk, 1, CNT_W, OVF_RD_UNTRK, ks);
          else add(live.wr_untrk, 1, CNT_W, OVF_WR_UNTRK, ks);
        end
        for (int w = 0; w < NUM_WIN; w++) if (in_win(w, t.addr)) win_cyc[w][ks] = 1;
      end
      // done event (tracked transactions only)
      if (evs[i].k == kd && t.cyc_resp >= 0 && tracked(t) && kd >= k0 && kd <= k1) begin
        longint unsigned lat = longint'(t.latency());
        longint unsigned nb;
        int unsigned k;
        if (lat > TXN_LAT_MAX) lat = TXN_LAT_MAX;
        nb = rd ? rd_bytes_of(t) : (wbytes.exists(t) ? wbytes[t] : 0);
        k = bin_of(rd, lat);
        for (int w = 0; w < NUM_WIN; w++) begin
          if (!in_win(w, t.addr)) continue;
          if (rd) begin
            add(live.rd_count[w], 1, CNT_W, OVF_RD_COUNT + w, kd);
            add(live.rd_bytes[w], nb, BYTES_W, OVF_RD_BYTES + w, kd);
          end else begin
            add(live.wr_count[w], 1, CNT_W, OVF_WR_COUNT + w, kd);
            add(live.wr_bytes[w], nb, BYTES_W, OVF_WR_BYTES + w, kd);
          end
          if (cov != null) cov.sample_win(!rd, w);
        end
        if (rd) add(live.rd_hist[k], 1, CNT_W, OVF_RD_HIST, kd);
        else add(live.wr_hist[k], 1, CNT_W, OVF_WR_HIST, kd);
        if (cov != null) cov.sample_bin(!rd, k);
        if (on_bound(rd, lat)) n_on_bound[rd?0 : 1]++;
        if (lat_ev_en && lat > longint'(rd ? rd_thresh : wr_thresh)) lat_cyc[kd] = 1;
      end
    end
    n_lat_pulse += lat_cyc.num();
    for (int w = 0; w < NUM_WIN; w++) begin
      longint first;
      n_win_pulse[w] += win_cyc[w].num();
      if (first_win_cyc[w] < 0 && win_cyc[w].first(first)) first_win_cyc[w] = first;
    end
    // peaks: the level at the first counted cycle and after every start in the interval
    for (int d = 0; d < 2; d++) begin
      int unsigned pk = occ_at(d == 0, k0 - TRK_LAT);
      foreach (agt.recs[i]) begin
        axi_txn_rec t = agt.recs[i];
        longint h = t.cyc_addr;
        if ((t.dir == axi_txn_rec::RD) != (d == 0) || h < 0) continue;
        if (h + TRK_LAT < k0 || h + TRK_LAT > k1) continue;
        if (occ_at(d == 0, h) > pk) pk = occ_at(d == 0, h);
      end
      if (d == 0 && pk > live.rd_peak) live.rd_peak = pk;
      if (d == 1 && pk > live.wr_peak) live.wr_peak = pk;
    end
  endfunction

  // A PMU_CMD write accepted in cycle c with bits [0] START, [1] STOP, [2] CLEAR, [3] SNAPSHOT.
  function void command(longint c, bit [3:0] cmd);
    if (running) begin
      count_events(run_from, c);
      run_from = c + 1;
    end
    if (cmd[3]) begin
      snap = live;
      snap_taken = 1;
    end
    if (cmd[2]) clear_cnt(live);
    if (cmd[1]) running = 0;
    else if (cmd[0] && !running) begin
      running = 1;
      run_from = c + 1;
    end
  endfunction

  // Compares a snapshot read from the registers with the expected one; "" when equal.
  function string compare(cnt_t got, cnt_t e);
    string s = "";
    for (int w = 0; w < NUM_WIN; w++) begin
      if (got.rd_count[w] != e.rd_count[w])
        s = {s, $sformatf(" RD_COUNT[%0d] %0d/%0d", w, got.rd_count[w], e.rd_count[w])};
      if (got.wr_count[w] != e.wr_count[w])
        s = {s, $sformatf(" WR_COUNT[%0d] %0d/%0d", w, got.wr_count[w], e.wr_count[w])};
      if (got.rd_bytes[w] != e.rd_bytes[w])
        s = {s, $sformatf(" RD_BYTES[%0d] %0d/%0d", w, got.rd_bytes[w], e.rd_bytes[w])};
      if (got.wr_bytes[w] != e.wr_bytes[w])
        s = {s, $sformatf(" WR_BYTES[%0d] %0d/%0d", w, got.wr_bytes[w], e.wr_bytes[w])};
    end
    for (int k = 0; k < int'(hist_bins); k++) begin
      if (got.rd_hist[k] != e.rd_hist[k])
        s = {s, $sformatf(" RD_HIST[%0d] %0d/%0d", k, got.rd_hist[k], e.rd_hist[k])};
      if (got.wr_hist[k] != e.wr_hist[k])
        s = {s, $sformatf(" WR_HIST[%0d] %0d/%0d", k, got.wr_hist[k], e.wr_hist[k])};
    end
    if (got.rd_untrk != e.rd_untrk)
      s = {s, $sformatf(" RD_UNTRK %0d/%0d", got.rd_untrk, e.rd_untrk)};
    if (got.wr_untrk != e.wr_untrk)
      s = {s, $sformatf(" WR_UNTRK %0d/%0d", got.wr_untrk, e.wr_untrk)};
    if (got.rd_peak != e.rd_peak) s = {s, $sformatf(" RD_PEAK %0d/%0d", got.rd_peak, e.rd_peak)};
    if (got.wr_peak != e.wr_peak) s = {s, $sformatf(" WR_PEAK %0d/%0d", got.wr_peak, e.wr_peak)};
    if (got.cycle != e.cycle) s = {s, $sformatf(" CYCLE %0d/%0d", got.cycle, e.cycle)};
    if (got.ovf != e.ovf) s = {s, $sformatf(" OVF %05h/%05h", got.ovf, e.ovf)};
    return s;
  endfunction
endclass
