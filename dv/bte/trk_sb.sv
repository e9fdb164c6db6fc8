// trk_sb: scoreboard of one outstanding tracker (idl_axi_tracker) against the AXI tap agent's
// record, written from doc/axi_tracker.rst. The handshake the agent records at its cycle k is
// at the capture register's output in the next cycle and its events are on idl_axi_evt_if
// TRK_LAT cycles after that: step(e), called at every rising edge e (the agent's cycle
// numbering), predicts the events and levels of capture cycle k = e - CAP_LAT - TRK_LAT and
// compares every field of every event kind in that cycle:
//   starts: one per address handshake, tracked while the direction has a free entry (entries
//     freed by completions of earlier cycles) and no untracked transaction without an ID
//     record (the untracked-ID table of max(MAX_OUTSTANDING, 4) IDs, then one overflow
//     count) is outstanding;
//   dones: one per tracked transaction at its last R beat or B, with the start's payload, the
//     bytes (read: active byte lanes of every beat; write: strobe bits, or 0 for a burst that
//     ended past the early-burst bound W_EARLY), the response and the latency in cycles;
//   orphans: one per response the agent injected with no request;
//   levels: occupancy per direction, read and write burst-open.
// begin_check() starts the comparison at a cycle in which the port has nothing in flight
// (after an enable or a reset); end_check() stops it.
class trk_sb;
  localparam int unsigned CAP_LAT = 1;  // tap pins to capture-register output
  localparam int unsigned EVT_LAT = CAP_LAT + idl_pkg::TRK_LAT;
  localparam int unsigned RD = 0;
  localparam int unsigned WR = 1;
  localparam longint unsigned LAT_MAX = (longint'(1) << idl_pkg::TXN_LAT_W) - 1;
  localparam longint unsigned BYTES_MAX = (longint'(1) << idl_pkg::TXN_BYTES_W) - 1;

  virtual idl_axi_evt_if evt;
  axi_tap_agent          ag;
  int unsigned           max_out;
  int unsigned           w_early;
  string                 name;
  bit                    verbose;

  // results
  int unsigned           n_err;
  string                 err;
  int unsigned           n_start[2];
  int unsigned           n_untracked[2];
  int unsigned           n_done[2];
  int unsigned           n_orphan[2];
  int unsigned           n_zero_bytes;  // writes past the early-burst bound
  int unsigned           n_early;       // write bursts that ended before their AW
  int unsigned           peak_occ[2];
  longint                n_cycles;      // cycles compared

  // state
  protected bit          active;
  protected int unsigned rec_i;          // next record of ag.recs to start
  protected int unsigned wg_i;           // oldest write of ag.wgen whose burst has not ended
  protected int unsigned orph_i;         // next of ag.orphans
  protected axi_txn_rec  open_q[2][$];   // started, not completed
  protected bit          tracked[int unsigned];  // by serial
  protected bit          wzero[int unsigned];    // write burst past the bound: 0 bytes
  protected int unsigned trk_open[2];
  protected int unsigned untrk_open[2];
  protected int unsigned ut_cnt[2][int unsigned];  // untracked-ID table: ID -> outstanding
  protected int unsigned ut_ovf[2];      // untracked with no ID record (table full)
  protected longint      ovf_seen_k = -10;  // last cycle with reads in the overflow count
  int unsigned           n_bopen_skip;    // cycles rd_burst_open was not compared
  protected bit          in_ovf[int unsigned];     // by serial: counted in ut_ovf
  protected int unsigned aw_wait;        // AWs whose burst has not ended
  protected bit          early_q[$];     // bursts ended before their AW: 1 past the bound
  protected int unsigned early_exact;    // of those, counted exactly (in the FIFO)

  function new(virtual idl_axi_evt_if evt_i, axi_tap_agent ag_i, int unsigned max_out_i,
               int unsigned w_early_i, string name_i);
    evt = evt_i;
    ag = ag_i;
    max_out = max_out_i;
    w_early = w_early_i;
    name = name_i;
  endfunction

  protected function void error(longint e, string s);
    n_err++;
    if (n_err == 1)
      err = $sformatf("%s: event cycle %0d (capture cycle %0d): %s", name, e, e - EVT_LAT, s);
    if (n_err <= 5) $display("trk_sb %s: cycle %0d: %s", name, e, s);
  endfunction

  // The port must have nothing in flight: every transaction so far is ignored.
  function void begin_check();
    active = 1;
    rec_i = ag.recs.size();
    wg_i = ag.wgen.size();
    orph_i = ag.orphans.size();
    for (int d = 0; d < 2; d++) begin
      open_q[d].delete();
      trk_open[d] = 0;
      untrk_open[d] = 0;
      ut_cnt[d].delete();
      ut_ovf[d] = 0;
    end
    in_ovf.delete();
    tracked.delete();
    wzero.delete();
    aw_wait = 0;
    early_q.delete();
    early_exact = 0;
  endfunction

  function void end_check();
    active = 0;
  endfunction

  function bit is_active();
    return active;
  endfunction

  // Transactions started and not yet completed in the scoreboard's view.
  function int unsigned pending();
    return open_q[RD].size() + open_q[WR].size();
  endfunction

  protected function int unsigned ut_size();
    return (max_out > 4) ? max_out : 4;
  endfunction

  protected function bit beat_at(axi_txn_rec t, longint k);
    for (int i = t.cyc_beat.size() - 1; i >= 0; i--) begin
      if (t.cyc_beat[i] == k) return 1;
      if (t.cyc_beat[i] < k) return 0;
    end
    return 0;
  endfunction

  protected function bit started_beats(axi_txn_rec t, longint k);
    return t.cyc_beat.size() > 0 && t.cyc_beat[0] <= k;
  endfunction

  protected function void check_txn(longint e, string what, idl_pkg::axi_txn_t got, axi_txn_rec t);
    if (got != t.to_txn())
      error(e, $sformatf("%s payload %p, expected %p (%s)", what, got, t.to_txn(), t.str()));
  endfunction

  task step(longint e);
    longint k = e - EVT_LAT;
    bit          exp_start[2];
    bit          exp_trk[2];
    axi_txn_rec  st[2];
    bit          exp_done[2];
    axi_txn_rec  dn[2];
    bit          exp_orph[2];
    bit          exp_bopen[2];
    if (!active) return;
    n_cycles++;
    exp_start = '{0, 0};
    exp_done = '{0, 0};
    exp_orph = '{0, 0};
    // starts of cycle k, decided against the counts at the end of cycle k - 1
    while (rec_i < ag.recs.size() && ag.recs[rec_i].cyc_addr <= k) begin
      axi_txn_rec t = ag.recs[rec_i];
      int d = (t.dir == axi_txn_rec::WR) ? WR : RD;
      if (t.cyc_addr < k) error(e, "internal: start skipped");
      if (exp_start[d]) error(e, "internal: two starts of one direction in a cycle");
      exp_start[d] = 1;
      st[d] = t;
      exp_trk[d] = (trk_open[d] < max_out) && (ut_ovf[d] == 0);
      if (verbose) begin
        int same = 0;
        foreach (open_q[d][i])
        if (open_q[d][i].cyc_resp == k && tracked[open_q[d][i].serial]) same++;
        $display("trk_sb %s: start %s at %0d: open %0d untracked %0d, %0d completing this cycle",
                 name, t.str(), k, trk_open[d], untrk_open[d], same);
      end
      tracked[t.serial] = exp_trk[d];
      open_q[d].push_back(t);
      rec_i++;
    end
    for (int d = 0; d < 2; d++)
      if (exp_start[d]) begin
        if (exp_trk[d]) trk_open[d]++;
        else begin
          int unsigned id = st[d].id;
          untrk_open[d]++;
          n_untracked[d]++;
          if (ut_cnt[d].exists(id) && ut_cnt[d][id] < 255) ut_cnt[d][id]++;
          else if (!ut_cnt[d].exists(id) && ut_cnt[d].num() < ut_size()) ut_cnt[d][id] = 1;
          else begin
            ut_ovf[d]++;
            in_ovf[st[d].serial] = 1;
          end
        end
        n_start[d]++;
      end
    // write data: the AW of this cycle takes the oldest early burst, then the burst that
    // ends in this cycle goes to the oldest waiting AW or becomes early
    if (exp_start[WR]) begin
      if (early_q.size() > 0) begin
        if (!early_q.pop_front()) early_exact--;
      end else begin
        aw_wait++;
      end
    end
    if (wg_i < ag.wgen.size() && ag.wgen[wg_i].cyc_beat.size() == ag.wgen[wg_i].nbeats() &&
        ag.wgen[wg_i].cyc_beat[ag.wgen[wg_i].cyc_beat.size()-1] == k) begin
      axi_txn_rec t = ag.wgen[wg_i];
      if (aw_wait > 0) begin
        aw_wait--;
      end else begin
        bit zero = (early_exact >= w_early) || (early_q.size() > early_exact);
        early_q.push_back(zero);
        if (!zero) early_exact++;
        else n_zero_bytes++;
        wzero[t.serial] = zero;
        n_early++;
      end
      wg_i++;
    end
    // completions and orphans of cycle k
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < open_q[d].size(); i++) begin
        axi_txn_rec t = open_q[d][i];
        if (t.cyc_resp == k) begin
          if (tracked[t.serial]) begin
            if (exp_done[d]) error(e, "internal: two completions of one direction in a cycle");
            exp_done[d] = 1;
            dn[d] = t;
            trk_open[d]--;
          end else begin
            untrk_open[d]--;
            // the tracker attributes an untracked completion by ID: to the ID's table entry
            // when there is one, else to the overflow count
            if (ut_cnt[d].exists(t.id)) begin
              ut_cnt[d][t.id]--;
              if (ut_cnt[d][t.id] == 0) ut_cnt[d].delete(t.id);
            end else if (ut_ovf[d] > 0) begin
              ut_ovf[d]--;
            end
          end
          open_q[d].delete(i);
          i--;
        end
      end
    end
    while (orph_i < ag.orphans.size() && ag.orphans[orph_i].cyc_resp >= 0 &&
           ag.orphans[orph_i].cyc_resp <= k) begin
      axi_txn_rec t = ag.orphans[orph_i];
      int d = (t.dir == axi_txn_rec::WR) ? WR : RD;
      if (ut_ovf[d] != 0) error(e, "test error: orphan injected while untracked open");
      exp_orph[d] = 1;
      n_orphan[d]++;
      orph_i++;
    end
    if (ut_ovf[RD] > 0) ovf_seen_k = k;
    // levels after the events of cycle k
    // any read, tracked or untracked, partly delivered (exact for untracked reads with an ID
    // record; the test keeps reads of the overflow count from interleaving)
    exp_bopen[RD] = 0;
    foreach (open_q[RD][i]) if (started_beats(open_q[RD][i], k)) exp_bopen[RD] = 1;
    exp_bopen[WR] = (wg_i < ag.wgen.size()) && started_beats(ag.wgen[wg_i], k);
    for (int d = 0; d < 2; d++) if (trk_open[d] > peak_occ[d]) peak_occ[d] = trk_open[d];
    compare(e, exp_start, exp_trk, st, exp_done, dn, exp_orph, exp_bopen);
  endtask

  protected function longint unsigned exp_bytes(axi_txn_rec t);
    longint unsigned b;
    if (t.dir == axi_txn_rec::WR && wzero.exists(t.serial) && wzero[t.serial]) return 0;
    b = t.bytes();
    return (b > BYTES_MAX) ? BYTES_MAX : b;
  endfunction

  protected function void compare(longint e, bit exp_start[2], bit exp_trk[2], axi_txn_rec st[2],
                                  bit exp_done[2], axi_txn_rec dn[2], bit exp_orph[2],
                                  bit exp_bopen[2]);
    longint unsigned lat;
    // read direction
    if (evt.rd_start_valid !== exp_start[RD])
      error(e, $sformatf("rd_start_valid %b, expected %0b", evt.rd_start_valid, exp_start[RD]));
    else if (exp_start[RD]) begin
      check_txn(e, "rd_start", evt.rd_start_txn, st[RD]);
      if (evt.rd_start_tracked !== exp_trk[RD])
        error(e, $sformatf("rd_start_tracked %b, expected %0b", evt.rd_start_tracked, exp_trk[RD]));
    end
    if (evt.rd_done_valid !== exp_done[RD])
      error(e, $sformatf(
            "rd_done_valid %b, expected %0b%s",
            evt.rd_done_valid,
            exp_done[RD],
            exp_done[RD] ? {" for ", dn[RD].str()} : ""
            ));
    else if (exp_done[RD]) begin
      check_txn(e, "rd_done", evt.rd_done_txn, dn[RD]);
      if (evt.rd_done_bytes !== idl_pkg::TXN_BYTES_W'(exp_bytes(dn[RD])))
        error(
          e, $sformatf(
          "rd_done_bytes %0d, expected %0d (%s)", evt.rd_done_bytes, exp_bytes(dn[RD]), dn[RD].str()
          ));
      if (evt.rd_done_resp !== dn[RD].burst_resp())
        error(e, $sformatf("rd_done_resp %0d, expected %0d", evt.rd_done_resp, dn[RD].burst_resp()
              ));
      lat = dn[RD].latency();
      if (lat > LAT_MAX) lat = LAT_MAX;
      if (evt.rd_done_lat !== idl_pkg::TXN_LAT_W'(lat))
        error(e, $sformatf("rd_done_lat %0d, expected %0d", evt.rd_done_lat, lat));
      n_done[RD]++;
    end
    if (evt.rd_orphan !== exp_orph[RD])
      error(e, $sformatf("rd_orphan %b, expected %0b", evt.rd_orphan, exp_orph[RD]));
    if (evt.rd_occ !== idl_pkg::TXN_OCC_W'(trk_open[RD]))
      error(e, $sformatf("rd_occ %0d, expected %0d", evt.rd_occ, trk_open[RD]));
    // with reads counted in the overflow count outstanding, the level is specified exact only
    // for bursts that do not interleave, and a beat of such a read may be taken for the
    // table entry of its ID: not compared then
    if (ut_ovf[RD] == 0 && ovf_seen_k < e - EVT_LAT - 1 && evt.rd_burst_open !== exp_bopen[RD])
      error(e, $sformatf("rd_burst_open %b, expected %0b", evt.rd_burst_open, exp_bopen[RD]));
    // write direction
    if (evt.wr_start_valid !== exp_start[WR])
      error(e, $sformatf("wr_start_valid %b, expected %0b", evt.wr_start_valid, exp_start[WR]));
    else if (exp_start[WR]) begin
      check_txn(e, "wr_start", evt.wr_start_txn, st[WR]);
      if (evt.wr_start_tracked !== exp_trk[WR])
        error(e, $sformatf("wr_start_tracked %b, expected %0b", evt.wr_start_tracked, exp_trk[WR]));
    end
    if (evt.wr_done_valid !== exp_done[WR])
      error(e, $sformatf(
            "wr_done_valid %b, expected %0b%s",
            evt.wr_done_valid,
            exp_done[WR],
            exp_done[WR] ? {" for ", dn[WR].str()} : ""
            ));
    else if (exp_done[WR]) begin
      check_txn(e, "wr_done", evt.wr_done_txn, dn[WR]);
      if (evt.wr_done_bytes !== idl_pkg::TXN_BYTES_W'(exp_bytes(dn[WR])))
        error(
          e, $sformatf(
          "wr_done_bytes %0d, expected %0d (%s)", evt.wr_done_bytes, exp_bytes(dn[WR]), dn[WR].str()
          ));
      if (evt.wr_done_resp !== dn[WR].resp)
        error(e, $sformatf("wr_done_resp %0d, expected %0d", evt.wr_done_resp, dn[WR].resp));
      lat = dn[WR].latency();
      if (lat > LAT_MAX) lat = LAT_MAX;
      if (evt.wr_done_lat !== idl_pkg::TXN_LAT_W'(lat))
        error(e, $sformatf("wr_done_lat %0d, expected %0d", evt.wr_done_lat, lat));
      n_done[WR]++;
    end
    if (evt.wr_orphan !== exp_orph[WR])
      error(e, $sformatf("wr_orphan %b, expected %0b", evt.wr_orphan, exp_orph[WR]));
    if (evt.wr_occ !== idl_pkg::TXN_OCC_W'(trk_open[WR]))
      error(e, $sformatf("wr_occ %0d, expected %0d", evt.wr_occ, trk_open[WR]));
    if (evt.wr_burst_open !== exp_bopen[WR])
      error(e, $sformatf("wr_burst_open %b, expected %0b", evt.wr_burst_open, exp_bopen[WR]));
  endfunction
endclass
