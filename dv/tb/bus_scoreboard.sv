// bus_scoreboard: compares what one tap's bus trace rebuilt from the sink (bus_decoder) with
// what the tap agent drove (its per-cycle log and axi_txn_rec records).
// Driven side: every tap cycle's channel codes and payloads from the agent's log, and the
// tracker's marks from an independent model of the rules of doc/axi_tracker.rst (tracked
// entries with skip counts, the untracked-ID table, the overflow count).
// Channel activity (check_cycles): each alignment segment of the rebuilt trace (from a
// PKT_SYNC or PKT_MODE on) is placed on the agent's cycles by its packet timestamp; from the
// mark's cycle to its last recorded cycle every cycle must be recorded exactly when the mode
// records it (doc/stream.rst, Modes), each recorded cycle's codes or items, item payloads and
// marks must equal the driven ones, and the cycles between a segment's last recorded cycle
// and the next mark must be unrecorded, except across an OVERFLOW. A short segment can fit
// at more than one cycle of its window; when the next mark then fits nowhere, the mark
// before it is placed again at its next candidate (one level of backtracking).
// Transactions (check_txns): each rebuilt transaction is the one the agent completed in the
// cycle of its completing item (B, last R beat, RC), with every field equal; its data beats
// are all or none of the driven beats and lie in one mode's segment (a forced change may
// split them). Tolerated, and only these: driven transactions that completed in an OVERFLOW
// gap (after the last cycle rebuilt before the OVERFLOW, before the SYNC after it), and
// completions of transactions opened in such a gap, which are rebuilt as partial (ID and
// response only) and must have started before the restart. Every other driven transaction
// must be rebuilt.
// Enable during traffic and early write responses (doc/axi_tracker.rst, Enable during
// traffic, Writes; doc/stream.rst, XMARK): with en_cyc set, the tracker model starts empty at
// that agent cycle (the first tap cycle the tracker takes after the capture's enable) and the
// transactions whose address came before it are not expected in the trace; with preen_en, a
// response of an ID with no address since en_cyc, or an orphan within settle cycles of it, is
// a pre-enable response (XMARK p or q, no orphan mark). A B that selects a tracked write whose
// last data beat (as the agent drove it) is not in an earlier cycle is an early write
// response (XMARK e). The XMARK bits of every recorded cycle are compared.
// Address and AxPROT filters (doc/filter.rst, Bus encoder), set by the test before
// build_expected (f_ctrl, f_prot, f_lo, f_hi as written, quasi-static over the capture): with
// the filter in effect each cycle's removal is computed from the driven side alone: an AW or
// AR that does not pass, a B or R (handshake or wait) not owned by a tracked entry whose pass
// bit is set (own tracker model), a W whose owner in the write-data order (pass bits in AW
// order, w_ahead, w_prog, w_lost) has its bit clear or that has no owner. A removed channel
// shows VALID low with its READY, its marks and XMARK bits go with it; the AW's data-ahead
// field is compared with the XMARK's. The pass bits clear at each overflow restart, which
// only the stream gives: f_restart holds the agent cycles of the SYNC marks after an
// OVERFLOW, and check_filtered places them (candidates in each mark's timestamp window,
// build_expected again for each, the first that checks is kept). A driven transaction
// whose completing response is removed is not expected rebuilt (and must not be), a write
// with ww 01 is rebuilt with part of its beats, one with ww 10 or 11 with none.
class bus_scoreboard;
  // Channels and marks as in bus_decoder
  localparam int unsigned CH_AW = 0;
  localparam int unsigned CH_W = 1;
  localparam int unsigned CH_B = 2;
  localparam int unsigned CH_AR = 3;
  localparam int unsigned CH_R = 4;
  localparam int unsigned CH_RC = 5;
  localparam int unsigned MK_WR_UNTRK = 0;
  localparam int unsigned MK_RD_UNTRK = 1;
  localparam int unsigned MK_WR_ORPHAN = 2;
  localparam int unsigned MK_RD_ORPHAN = 3;
  localparam int unsigned XM_WR_EARLY = 0;
  localparam int unsigned XM_WR_PREEN = 1;
  localparam int unsigned XM_RD_PREEN = 2;

  // Enable during traffic (set by the test before build_expected)
  longint      en_cyc = -1;    // agent cycle of the tracker's enable (-1: the log's start)
  bit          preen_en;       // BTE_SETTLE.PREEN
  int unsigned settle;         // BTE_SETTLE.CYCLES
  int unsigned n_xm[3];        // XMARK bits expected: write early, write pre-enable, read
  int unsigned n_preen_win;    // of the pre-enable ones: orphans of a seen ID in the window
  int unsigned n_orphan_late;  // orphans of a seen ID after the window (reported)

  // Filters (see the header)
  bit          f_on;           // the filter is in effect
  bit [31:0]   f_ctrl;         // BTE_FILT_CTRL
  bit [31:0]   f_prot;         // BTE_PROT_FILT
  bit [39:0]   f_lo[2];
  bit [39:0]   f_hi[2];
  longint      f_restart[$];   // agent cycles of the overflow restarts (pass bits cleared)
  bit          exp_vis[axi_txn_rec];   // completion expected rebuilt (filter in effect)
  bit [1:0]    exp_ww[axi_txn_rec];    // write: data-ahead field of its AW
  int unsigned n_f_removed[5]; // cycles with a channel removed, per channel
  int unsigned n_f_ww[4];      // kept AW handshakes by data-ahead field
  int unsigned n_f_hidden;     // driven completions removed by the filter
  int unsigned n_f_restarts;   // overflow restarts placed
  int unsigned n_f_hs_rm;      // AW and AR handshakes removed (BTE_FILT_COUNT)
  int unsigned n_raw_untrk;    // untracked marks before the filter's removal (the tracker's
  int unsigned n_raw_orph;     // counters count them whatever the filters), orphan marks

  int unsigned n_matched;      // transactions rebuilt and matched
  int unsigned n_dropped;      // driven transactions completed in an OVERFLOW gap
  int unsigned n_partial;      // rebuilt completions of transactions opened in a gap

  // =======================================================================================
  // Tap view and transactions of one tap (doc/stream.rst, Bus records; doc/axi_tracker.rst)
  // =======================================================================================
  // The driven side, from the agent: the per-cycle log gives every channel's valid, ready
  // and payload; an independent model of the tracker's tables (MAX_OUTSTANDING entries per
  // direction, the untracked count, age order by ID) gives the marks of each cycle and which
  // transfers are untracked or orphan.
  typedef struct {
    bit [1:0]   fcode[5];  // full-signal codes {valid, ready}: AW, W, B, AR, R
    bit [3:0]   marks;     // {rd orphan, wr orphan, rd untracked, wr untracked}
    bit [2:0]   xmarks;    // XMARK {rd pre-enable, wr pre-enable, wr early}
    bit [1:0]   ww;        // XMARK data-ahead field of a kept AW handshake
    bit         rc;        // an R transfer that completes a read or is an orphan beat
    logic [1:0] rc_resp;   // its RC response
  } ecyc_t;

  ecyc_t        ecyc[$];
  longint       e0;            // agent cycle of ecyc[0]
  axi_tap_agent agt;
  bit           exp_untrk[axi_txn_rec];
  int unsigned  n_cycles_checked;
  int unsigned  n_marks_checked;
  longint       ts_dmin;
  longint       ts_dmax;
  string        mode_seen;      // modes of the alignment segments, for the log
  longint       mark_at[$];     // agent cycle each mark of the last check_cycles was placed at

  protected function bit [1:0] rd_resp_of(axi_txn_rec t);
    foreach (t.beat_resp[b])
    if (t.beat_resp[b] == idl_pkg::AXI_RESP_SLVERR || t.beat_resp[b] == idl_pkg::AXI_RESP_DECERR)
      return t.beat_resp[b];
    return (t.beat_resp.size() != 0) ? t.beat_resp[t.beat_resp.size()-1] : 2'b00;
  endfunction

  // One direction of the tracker model (doc/axi_tracker.rst, Full table and untracked
  // transactions): tracked entries in age order with their skip counts, the untracked-ID
  // table {ID, count} of max(MAX_OUTSTANDING, 4) entries, the overflow count.
  typedef struct {
    bit [7:0]    tab_id[$];
    int unsigned tab_skip[$];
    bit          tab_pass[$];       // filter pass bit of each tracked entry
    int unsigned ut[int unsigned];  // ID -> untracked count (entries with count > 0)
    int unsigned ovf;
  } trk_dir_t;

  // A response of ID x (last: a B or a last R beat). Returns 1 when it is an orphan; own:
  // it selected a tracked entry with skip count 0 (its own transaction's entry). With peek
  // set nothing changes.
  protected function bit trk_resp(ref trk_dir_t t, input bit [7:0] x, input bit last,
                                  output bit own, input bit peek = 0);
    int k;
    k = -1;
    own = 0;
    foreach (t.tab_id[i]) if (k < 0 && t.tab_id[i] == x) k = i;
    if (k >= 0 && peek) begin
      own = (t.tab_skip[k] == 0);
      return 0;
    end
    if (k < 0 && peek) return !t.ut.exists(x) && t.ovf == 0;
    if (k >= 0) begin
      if (t.tab_skip[k] == 0) begin
        own = 1;
        if (last) begin
          t.tab_id.delete(k);
          t.tab_skip.delete(k);
          t.tab_pass.delete(k);
        end
      end else if (last) begin
        if (t.ut.exists(x)) begin
          t.ut[x]--;
          if (t.ut[x] == 0) t.ut.delete(x);
        end
        foreach (t.tab_id[i]) if (t.tab_id[i] == x && t.tab_skip[i] != 0) t.tab_skip[i]--;
      end
      return 0;
    end
    if (t.ut.exists(x)) begin
      if (last) begin
        t.ut[x]--;
        if (t.ut[x] == 0) t.ut.delete(x);
      end
      return 0;
    end
    if (t.ovf != 0) begin
      if (last) t.ovf--;
      return 0;
    end
    return 1;
  endfunction

  // A start of ID x; tracked was decided on the state before the cycle's events.
  protected function void trk_start(ref trk_dir_t t, input bit [7:0] x, input bit tracked,
                                    input int unsigned ut_size, input bit pass = 0);
    if (tracked) begin
      t.tab_id.push_back(x);
      t.tab_skip.push_back(t.ut.exists(x) ? t.ut[x] : 0);
      t.tab_pass.push_back(pass);
    end else if (t.ut.exists(x) && t.ut[x] < 255) begin
      t.ut[x]++;
    end else if (!t.ut.exists(x) && t.ut.num() < ut_size) begin
      t.ut[x] = 1;
    end else if (t.ovf < 255) begin
      t.ovf++;
    end
  endfunction

  // The filter's pass condition of an AW (d 0) or AR (d 1) payload.
  function bit f_pass(int unsigned d, idl_pkg::axi_txn_t a);
    bit any_inc;
    bit in_inc;
    bit in_exc;
    any_inc = 0;
    in_inc = 0;
    in_exc = 0;
    for (int r = 0; r < 2; r++) begin
      bit in_r;
      if (!f_ctrl[8*r+d]) continue;
      in_r = (f_lo[r] <= 40'(a.addr)) && (40'(a.addr) <= f_hi[r]);
      if (f_ctrl[8*r+2]) in_exc |= in_r;
      else begin
        any_inc = 1;
        in_inc |= in_r;
      end
    end
    if ((any_inc && !in_inc) || in_exc) return 0;
    return ((a.prot ^ f_prot[2:0]) & f_prot[10:8]) == 3'd0;
  endfunction

  // The owner of a B or R with VALID high by the handshake rules: its pass bit (0 when the
  // response has no tracked owner).
  protected function bit f_owner_pass(const ref trk_dir_t t, input bit [7:0] x);
    foreach (t.tab_id[i]) if (t.tab_id[i] == x) return (t.tab_skip[i] == 0) && t.tab_pass[i];
    return 0;
  endfunction

  // Builds ecyc from a's per-cycle log (a.log_cycles must have been on from a cycle in which
  // the port was idle and the tracker empty), with max_out entries per tracker table.
  int unsigned max_out_q;  // max_out of the last build_expected

  // The restarts of the marks placed before mark a (SYNC after an OVERFLOW), then m.
  protected function void f_restarts_upto(bus_decoder d, int a, longint m);
    f_restart.delete();
    for (int b = 0; b < a && b < mark_at.size(); b++)
    if (d.marks[b].is_sync && d.marks[b].after_ovf) f_restart.push_back(mark_at[b]);
    if (m >= 0) f_restart.push_back(m);
  endfunction

  function void build_expected(axi_tap_agent a, int unsigned max_out);
    trk_dir_t rd;
    trk_dir_t wr;
    int unsigned ut_size;
    axi_txn_rec aw_at[longint];
    axi_txn_rec ar_at[longint];
    axi_txn_rec rd_done_at[longint];
    axi_txn_rec wr_done_at[longint];
    bit as_rd[256];  // an address of this ID since en_cyc
    bit as_wr[256];
    bit wq[$];       // filter: the write-data order (pass bit per AW waiting for its data)
    int unsigned w_ahead;
    bit w_prog;
    bit w_lost;
    int ri;          // next restart in f_restart
    agt = a;
    exp_vis.delete();
    exp_ww.delete();
    n_f_removed = '{0, 0, 0, 0, 0};
    n_f_ww = '{0, 0, 0, 0};
    w_ahead = 0;
    w_prog = 0;
    w_lost = 0;
    ri = 0;
    n_raw_untrk = 0;
    n_raw_orph = 0;
    n_f_hs_rm = 0;
    ecyc.delete();
    exp_untrk.delete();
    n_xm = '{0, 0, 0};
    n_preen_win = 0;
    n_orphan_late = 0;
    foreach (as_rd[x]) begin
      as_rd[x] = 0;
      as_wr[x] = 0;
    end
    ut_size = (max_out > 4) ? max_out : 4;
    max_out_q = max_out;
    foreach (a.recs[i]) begin
      if (a.recs[i].cyc_addr < 0) continue;
      if (a.recs[i].dir == axi_txn_rec::WR) begin
        aw_at[a.recs[i].cyc_addr] = a.recs[i];
        if (a.recs[i].cyc_resp >= 0) wr_done_at[a.recs[i].cyc_resp] = a.recs[i];
      end else begin
        ar_at[a.recs[i].cyc_addr] = a.recs[i];
        if (a.recs[i].cyc_resp >= 0) rd_done_at[a.recs[i].cyc_resp] = a.recs[i];
      end
    end
    e0 = (a.cyc_log.size() != 0) ? a.cyc_log[0].cycle : 0;
    rd.ovf = 0;
    wr.ovf = 0;
    foreach (a.cyc_log[i]) begin
      idl_bte_model_pkg::bte_axi_cyc_t l;
      ecyc_t e;
      bit aw_hs, b_hs, ar_hs, r_hs;
      bit rd_trk;
      bit wr_trk;
      bit own;
      bit in_win;
      bit [4:0] rm;    // channels the filter removes in this cycle
      bit aw_pass;
      bit ar_pass;
      l = a.cyc_log[i];
      rm = '0;
      e.ww = 2'b00;
      e.fcode[CH_AW] = {l.awvalid, l.awready};
      e.fcode[CH_W]  = {l.wvalid, l.wready};
      e.fcode[CH_B]  = {l.bvalid, l.bready};
      e.fcode[CH_AR] = {l.arvalid, l.arready};
      e.fcode[CH_R]  = {l.rvalid, l.rready};
      e.marks = '0;
      e.xmarks = '0;
      e.rc = 0;
      e.rc_resp = '0;
      // Before the enable the tracker is off: its state starts empty at en_cyc.
      if (en_cyc >= 0 && l.cycle < en_cyc) begin
        ecyc.push_back(e);
        continue;
      end
      in_win = (en_cyc >= 0) && (l.cycle - en_cyc < longint'(settle));
      aw_hs = l.awvalid && l.awready;
      b_hs  = l.bvalid && l.bready;
      ar_hs = l.arvalid && l.arready;
      r_hs  = l.rvalid && l.rready;
      // Tracking is decided on the state before the events of the cycle.
      rd_trk = (rd.tab_id.size() < max_out) && (rd.ovf == 0);
      wr_trk = (wr.tab_id.size() < max_out) && (wr.ovf == 0);
      aw_pass = f_pass(0, l.aw);
      ar_pass = f_pass(1, l.ar);
      if (f_on) begin
        // an overflow restart clears every pass bit before the cycle's handshakes
        while (ri < f_restart.size() && f_restart[ri] < l.cycle) ri++;
        if (ri < f_restart.size() && f_restart[ri] == l.cycle) begin
          foreach (rd.tab_pass[x]) rd.tab_pass[x] = 0;
          foreach (wr.tab_pass[x]) wr.tab_pass[x] = 0;
          foreach (wq[x]) wq[x] = 0;
          ri++;
        end
        rm[CH_AW] = l.awvalid && !aw_pass;
        rm[CH_AR] = l.arvalid && !ar_pass;
        rm[CH_B] = l.bvalid && !f_owner_pass(wr, l.bid);
        rm[CH_R] = l.rvalid && !f_owner_pass(rd, l.rid);
        // the write-data order: the AW handshake first, then the W beat
        if (aw_hs) begin
          if (w_lost) e.ww = 2'b11;
          else if (w_ahead > 0) begin
            w_ahead--;
            e.ww = 2'b10;
          end else if (wq.size() >= 256) begin
            w_lost = 1;
            e.ww = 2'b11;
          end else begin
            wq.push_back(wr_trk && aw_pass);
            e.ww = w_prog ? 2'b01 : 2'b00;
            w_prog = 0;
          end
          if (aw_at.exists(l.cycle)) exp_ww[aw_at[l.cycle]] = e.ww;
        end
        if (l.wvalid) begin
          rm[CH_W] = w_lost || wq.size() == 0 || !wq[0];
          if (l.wready && !w_lost) begin
            if (l.wlast) begin
              if (wq.size() > 0) void'(wq.pop_front());
              else if (w_ahead >= 255) w_lost = 1;
              else begin
                w_ahead++;
                w_prog = 0;
              end
            end else if (wq.size() == 0) begin
              w_prog = 1;
            end
          end
        end
        // the completions the filter keeps
        if (b_hs && wr_done_at.exists(l.cycle)) exp_vis[wr_done_at[l.cycle]] = !rm[CH_B];
        if (r_hs && l.rlast && rd_done_at.exists(l.cycle)) exp_vis[rd_done_at[l.cycle]] = !rm[CH_R];
      end
      if (b_hs) begin
        if (preen_en && (!as_wr[l.bid] || (in_win && trk_resp(wr, l.bid, 1, own, 1)))) begin
          e.xmarks[XM_WR_PREEN] = 1;
          if (as_wr[l.bid]) n_preen_win++;
        end else begin
          e.marks[MK_WR_ORPHAN] = trk_resp(wr, l.bid, 1, own);
          if (e.marks[MK_WR_ORPHAN] && en_cyc >= 0 && !in_win) n_orphan_late++;
          // Early: its own tracked entry, whose last data beat is not in an earlier cycle.
          if (own && wr_done_at.exists(l.cycle)) begin
            axi_txn_rec w = wr_done_at[l.cycle];
            if (w.cyc_beat.size() != 0 && w.cyc_beat[w.cyc_beat.size()-1] >= l.cycle)
              e.xmarks[XM_WR_EARLY] = 1;
          end
        end
      end
      if (r_hs && preen_en && (!as_rd[l.rid] || (in_win && trk_resp(
          rd, l.rid, l.rlast, own, 1
        )))) begin
        e.xmarks[XM_RD_PREEN] = 1;
        e.rc = 1;
        e.rc_resp = l.rresp;
        if (as_rd[l.rid]) n_preen_win++;
      end else if (r_hs) begin
        e.marks[MK_RD_ORPHAN] = trk_resp(rd, l.rid, l.rlast, own);
        if (e.marks[MK_RD_ORPHAN] && en_cyc >= 0 && !in_win) n_orphan_late++;
        if (e.marks[MK_RD_ORPHAN]) begin
          e.rc = 1;
          e.rc_resp = l.rresp;
        end else if (l.rlast) begin
          e.rc = 1;
          if (rd_done_at.exists(l.cycle)) e.rc_resp = rd_resp_of(rd_done_at[l.cycle]);
          else e.rc_resp = l.rresp;
        end
      end
      for (int x = 0; x < 3; x++) if (e.xmarks[x]) n_xm[x]++;
      if (aw_hs) begin
        as_wr[l.aw.id] = 1;
        e.marks[MK_WR_UNTRK] = !wr_trk;
        trk_start(wr, l.aw.id, wr_trk, ut_size, f_on && aw_pass);
        if (aw_at.exists(l.cycle)) exp_untrk[aw_at[l.cycle]] = !wr_trk;
      end
      if (ar_hs) begin
        as_rd[l.ar.id] = 1;
        e.marks[MK_RD_UNTRK] = !rd_trk;
        trk_start(rd, l.ar.id, rd_trk, ut_size, f_on && ar_pass);
        if (ar_at.exists(l.cycle)) exp_untrk[ar_at[l.cycle]] = !rd_trk;
      end
      n_raw_untrk += e.marks[MK_WR_UNTRK] + e.marks[MK_RD_UNTRK];
      n_raw_orph += e.marks[MK_WR_ORPHAN] + e.marks[MK_RD_ORPHAN];
      // removal: VALID low with READY kept, the channel's marks and XMARK bits dropped
      if (rm != 0) begin
        for (int ch = 0; ch < 5; ch++) begin
          if (!rm[ch]) continue;
          e.fcode[ch] = {1'b0, e.fcode[ch][0]};
          n_f_removed[ch]++;
        end
        if (rm[CH_AW]) e.marks[MK_WR_UNTRK] = 0;
        if (rm[CH_AR]) e.marks[MK_RD_UNTRK] = 0;
        if (rm[CH_B]) begin
          e.marks[MK_WR_ORPHAN] = 0;
          e.xmarks[XM_WR_EARLY] = 0;
          e.xmarks[XM_WR_PREEN] = 0;
        end
        if (rm[CH_R]) begin
          e.marks[MK_RD_ORPHAN] = 0;
          e.xmarks[XM_RD_PREEN] = 0;
          e.rc = 0;
        end
        if (rm[CH_AW]) e.ww = 2'b00;
      end
      if (f_on && aw_hs && !rm[CH_AW]) n_f_ww[e.ww]++;
      n_f_hs_rm += int'(rm[CH_AW] && l.awready) + int'(rm[CH_AR] && l.arready);
      ecyc.push_back(e);
    end
  endfunction

  protected function bit have(longint k);
    return k >= e0 && k - e0 < ecyc.size();
  endfunction

  // Code of channel ch at agent cycle k in mode m's level.
  protected function bit [1:0] code_at(longint k, int ch, int m);
    bit [1:0] f;
    f = ecyc[k-e0].fcode[ch];
    if (m == 1 || m == 2) return f;
    return f[1] ? f : 2'b00;
  endfunction

  // The BMODE_MT items of cycle k: aw, w, b, ar, r, rc (bit 5 .. bit 0).
  protected function bit [5:0] mt_items(longint k, bit dcap);
    bit [5:0] p;
    ecyc_t e;
    e = ecyc[k-e0];
    p[5] = e.fcode[CH_AW] == 2'b11;
    p[4] = dcap && e.fcode[CH_W] == 2'b11;
    p[3] = e.fcode[CH_B] == 2'b11;
    p[2] = e.fcode[CH_AR] == 2'b11;
    p[1] = dcap && e.fcode[CH_R] == 2'b11;
    p[0] = e.rc;
    return p;
  endfunction

  // Whether cycle k is recorded in mode m; at_mark: the cycle of a SYNC or PKT_MODE (prev is
  // all 00 there).
  protected function bit recorded(longint k, int m, bit at_mark, bit dcap);
    bit any_v;
    bit any_x;
    bit diff;
    if (m == 5) return mt_items(k, dcap) != 0;
    any_v = 0;
    any_x = 0;
    diff  = 0;
    for (int ch = 0; ch < 5; ch++) begin
      bit [1:0] c;
      bit [1:0] p;
      c = code_at(k, ch, m);
      p = (at_mark || !have(k - 1)) ? 2'b00 : code_at(k - 1, ch, m);
      if (c[1]) any_v = 1;
      if (c == 2'b11) any_x = 1;
      if (c != p) diff = 1;
    end
    case (m)
      1: return any_v || diff;
      2: return any_x || diff;
      3: return any_v;
      4: return any_x || diff;
      default: return 1;
    endcase
  endfunction

  // Compares rebuilt cycle c (with its items) with agent cycle k. Returns "" or the mismatch.
  protected function string cmp_cycle(bus_decoder d, int ci, longint k, bit dcap);
    bus_decoder::dcyc_t c;
    idl_bte_model_pkg::bte_axi_cyc_t l;
    int order[$];
    c = d.cycs[ci];
    l = agt.cyc_log[k-e0];
    if (c.marks != ecyc[k-e0].marks)
      return $sformatf("marks %04b, expected %04b", c.marks, ecyc[k-e0].marks);
    if (c.xmarks != ecyc[k-e0].xmarks)
      return $sformatf("XMARK %03b, expected %03b", c.xmarks, ecyc[k-e0].xmarks);
    if (c.ww != ecyc[k-e0].ww)
      return $sformatf("XMARK data-ahead field %02b, expected %02b", c.ww, ecyc[k-e0].ww);
    if (c.mode == 5) begin
      bit [5:0] p;
      p = mt_items(k, dcap);
      if (c.pres != p) return $sformatf("MT items %06b, expected %06b", c.pres, p);
      for (int i = 0; i < 6; i++) if (p[5-i]) order.push_back(i);
    end else begin
      for (int ch = 0; ch < 5; ch++) begin
        bit [1:0] e;
        e = code_at(k, ch, c.mode);
        if (c.code[ch] != e)
          return $sformatf("channel %0d code %02b, expected %02b", ch, c.code[ch], e);
        if ((c.mode <= 2) ? e[1] : (e == 2'b11)) order.push_back(ch);
      end
    end
    if (order.size() != c.nitems)
      return $sformatf("%0d items, expected %0d", c.nitems, order.size());
    foreach (order[i]) begin
      bus_decoder::ditem_t it;
      idl_pkg::axi_txn_t a;
      it = d.items[c.item0+i];
      case (order[i])
        CH_AW, CH_AR: begin
          a = (order[i] == CH_AW) ? l.aw : l.ar;
          if (it.a != a)
            return $sformatf(
              {
                "%s item id %02h addr %010h len %0d size %0d burst %0d ctl %h/%h/%h/%h; ",
                "driven id %02h addr %010h len %0d size %0d burst %0d ctl %h/%h/%h/%h"
              },
              (order[i] == CH_AW) ? "AW" : "AR",
              it.a.id,
              it.a.addr,
              it.a.len,
              it.a.size,
              it.a.burst,
              it.a.lock,
              it.a.cache,
              it.a.prot,
              it.a.qos,
              a.id,
              a.addr,
              a.len,
              a.size,
              a.burst,
              a.lock,
              a.cache,
              a.prot,
              a.qos
            );
        end
        CH_W: begin
          if (it.strb != l.wstrb || it.last != l.wlast || (dcap && it.data != l.wdata))
            return $sformatf(
              "W item strb %02h last %0b data %016h; driven strb %02h last %0b data %016h",
              it.strb,
              it.last,
              it.data,
              l.wstrb,
              l.wlast,
              l.wdata
            );
        end
        CH_B: begin
          if (it.id != l.bid || it.resp != l.bresp)
            return $sformatf(
              "B item id %02h resp %0d; driven id %02h resp %0d", it.id, it.resp, l.bid, l.bresp
            );
        end
        CH_R: begin
          if (it.id != l.rid || it.resp != l.rresp || it.last != l.rlast ||
              (dcap && it.data != l.rdata))
            return $sformatf(
              {
                "R item id %02h resp %0d last %0b data %016h; ",
                "driven id %02h resp %0d last %0b data %016h"
              },
              it.id,
              it.resp,
              it.last,
              it.data,
              l.rid,
              l.rresp,
              l.rlast,
              l.rdata
            );
        end
        default: begin
          if (it.id != l.rid || it.resp != ecyc[k-e0].rc_resp)
            return $sformatf(
              "RC item id %02h resp %0d; expected id %02h resp %0d",
              it.id,
              it.resp,
              l.rid,
              ecyc[k-e0].rc_resp
            );
        end
      endcase
    end
    return "";
  endfunction

  int seg_progress;  // recorded cycles check_seg verified before it stopped

  // Checks alignment segment a of d placed with its mark at agent cycle m: every cycle from
  // m to its last recorded cycle is recorded exactly when the mode says so, and each
  // recorded cycle equals the driven one. Returns "" or the first mismatch; last_k gives the
  // agent cycle of its last recorded cycle.
  protected function string check_seg(bus_decoder d, int a, longint m, bit dcap,
                                      output longint last_k);
    int ci;
    longint q;
    int md;
    md = d.marks[a].mode;
    ci = d.marks[a].first_cyc;
    q = 0;
    last_k = m - 1;
    seg_progress = 0;
    while (ci >= 0 && ci < d.cycs.size() && d.cycs[ci].mark == a) begin
      longint k;
      string e;
      k = m + d.cycs[ci].pos;
      if (!have(k)) return $sformatf("cycle %0d is outside the agent's log", k);
      for (; q < d.cycs[ci].pos; q++)
      if (recorded(m + q, md, q == 0, dcap))
        return $sformatf(
          "cycle %0d (position %0d) should have been recorded in %s", m + q, q, d.mode_name(md)
        );
      if (!recorded(k, md, d.cycs[ci].pos == 0, dcap))
        return $sformatf(
          "cycle %0d (position %0d) recorded, but %s does not record it",
          k,
          d.cycs[ci].pos,
          d.mode_name(
            md
          )
        );
      e = cmp_cycle(d, ci, k, dcap);
      if (e != "") return $sformatf("cycle %0d (position %0d): %s", k, d.cycs[ci].pos, e);
      q = d.cycs[ci].pos + 1;
      last_k = k;
      ci++;
      seg_progress++;
    end
    return "";
  endfunction

  // Cycles from k0 to k1 (inclusive) are unrecorded in mode md (none of them a mark cycle).
  protected function string check_gap(longint k0, longint k1, int md, bit dcap);
    for (longint k = k0; k <= k1; k++) begin
      if (!have(k)) return $sformatf("cycle %0d is outside the agent's log", k);
      if (recorded(k, md, 0, dcap))
        return $sformatf(
          "cycle %0d should have been recorded in mode %0d before the next mark", k, md
        );
    end
    return "";
  endfunction

  // Channel activity: places every alignment segment (from a PKT_SYNC or PKT_MODE on) of d on
  // the agent's cycles and checks it (check_seg) and the gap before the next mark
  // (check_gap, not across an OVERFLOW). A mark is placed by its packet timestamp: tr_map
  // gives the trace-cycle count at each agent cycle (index k - tr_off); the mark's cycle m
  // must have ts - tr_map within [-16, 8] (the message timestamp is taken TRK_LAT + 1 cycles
  // after the tap cycle through the timestamp synchronizer). Of the candidates the one that
  // checks is taken; none checking is a failure. Each recorded cycle that opens a packet has
  // that packet's timestamp, checked the same way.
  function string check_cycles(string who, bus_decoder d, const ref longint tr_map[$],
                               input longint tr_off, input bit dcap);
    longint prev_last;
    int     prev_mode;
    bit     prev_valid;
    longint first_ok;  // earliest cycle the last mark fitted at
    // Backtracking: a mark that fits nowhere may follow a short segment placed too early (a
    // SYNC after an OVERFLOW has no gap check before it, so its few cycles can fit at more
    // than one cycle of its window). The mark before it is then placed again at its next
    // candidate; the state before each mark is kept to restore it.
    int          bt_tgt;                // mark whose failure caused the backtrack, or -1
    string       bt_msg;                // that failure
    longint      bt_lo;                 // first candidate of the mark placed again
    bit          sv_valid[int];
    longint      sv_last[int];
    int          sv_mode[int];
    longint      sv_fok[int];
    string       sv_seen[int];
    int unsigned sv_nm[int];
    int unsigned sv_nc[int];
    longint      sv_dmin[int];
    longint      sv_dmax[int];
    int          a;
    n_cycles_checked = 0;
    n_marks_checked = 0;
    if (f_on) begin
      f_restart.delete();
      build_expected(agt, max_out_q);
    end
    ts_dmin = 1 << 30;
    ts_dmax = -(1 << 30);
    mode_seen = "";
    mark_at.delete();
    prev_valid = 0;
    prev_last = e0 - 1;
    prev_mode = 0;
    first_ok = e0;
    bt_tgt = -1;
    bt_lo = -1;
    a = 0;
    while (a < d.marks.size()) begin
      longint lo;
      longint hi;
      longint best_m;
      string  best_e;
      int     best_p;
      bit     placed;
      longint last_k;
      bus_decoder::dmark_t mk;
      mk = d.marks[a];
      sv_valid[a] = prev_valid;
      sv_last[a]  = prev_last;
      sv_mode[a]  = prev_mode;
      sv_fok[a]   = first_ok;
      sv_seen[a]  = mode_seen;
      sv_nm[a]    = n_marks_checked;
      sv_nc[a]    = n_cycles_checked;
      sv_dmin[a]  = ts_dmin;
      sv_dmax[a]  = ts_dmax;
      mode_seen = {
        mode_seen, " ", mk.is_sync ? "S" : (mk.forced ? "F" : "M"), d.mode_name(mk.mode)
      };
      // Marks come in stream order, so each lies at or after the earliest cycle the one before
      // it fitted at.
      lo = prev_valid ? prev_last + 1 : ((a > 0) ? first_ok : e0);
      if (a == bt_tgt - 1) lo = bt_lo;
      placed = 0;
      best_e = "no candidate cycle in the timestamp window";
      best_m = -1;
      best_p = -1;
      for (longint m = lo; m < e0 + ecyc.size(); m++) begin
        longint dt;
        string e;
        if (m - tr_off < 0 || m - tr_off >= tr_map.size()) continue;
        dt = longint'(mk.ts) - tr_map[m-tr_off];
        if (dt > 8) continue;
        if (dt < -16) break;
        e = "";
        seg_progress = 0;
        // filter: the pass bits clear at this restart (the expected cycles after it change)
        if (f_on && mk.is_sync && mk.after_ovf) begin
          f_restarts_upto(d, a, m);
          build_expected(agt, max_out_q);
        end
        if (prev_valid && !mk.after_ovf && m > prev_last + 1)
          e = check_gap(prev_last + 1, m - 1, prev_mode, dcap);
        if (e == "" && mk.mode != 0) e = check_seg(d, a, m, dcap, last_k);
        if (e == "") begin
          if (!placed) first_ok = m;
          placed = 1;
          best_m = m;
          // A mark with no recorded cycle is only known to lie in its window: the latest
          // candidate is taken (a restart there leaves the most cycles to the gap before it).
          if (mk.first_cyc >= 0 || mk.mode == 0) break;
          continue;
        end
        // For the report: the candidate that verified the most recorded cycles.
        if (!placed && (best_m < 0 || seg_progress > best_p)) begin
          best_m = m;
          best_e = e;
          best_p = seg_progress;
        end
      end
      if (!placed && a == bt_tgt - 1) return bt_msg;
      if (!placed && a > 0 && d.marks[a-1].first_cyc >= 0 && d.marks[a-1].mode != 0) begin
        if (bt_tgt != a)
          bt_msg = $sformatf(
            "%s: %s %s (mark %0d, ts %0d) does not fit the driven cycles: at cycle %0d: %s",
            who,
            mk.is_sync ? "SYNC" : "MODE",
            d.mode_name(
              mk.mode
            ),
            a,
            mk.ts,
            best_m,
            best_e
          );
        bt_tgt = a;
        a--;
        bt_lo = mark_at[a] + 1;
        mark_at.pop_back();
        prev_valid = sv_valid[a];
        prev_last = sv_last[a];
        prev_mode = sv_mode[a];
        first_ok = sv_fok[a];
        mode_seen = sv_seen[a];
        n_marks_checked = sv_nm[a];
        n_cycles_checked = sv_nc[a];
        ts_dmin = sv_dmin[a];
        ts_dmax = sv_dmax[a];
        continue;
      end
      if (!placed)
        return $sformatf(
          "%s: %s %s (mark %0d, ts %0d) does not fit the driven cycles: at cycle %0d: %s",
          who,
          mk.is_sync ? "SYNC" : "MODE",
          d.mode_name(
            mk.mode
          ),
          a,
          mk.ts,
          best_m,
          best_e
        );
      if (a == bt_tgt) bt_tgt = -1;
      n_marks_checked++;
      mark_at.push_back(best_m);
      if (f_on && mk.is_sync && mk.after_ovf) begin
        f_restarts_upto(d, a + 1, -1);
        build_expected(agt, max_out_q);
        n_f_restarts++;
      end
      // Timestamps of the packets that start at a cycle of this segment.
      for (int ci = mk.first_cyc; ci >= 0 && ci < d.cycs.size() && d.cycs[ci].mark == a; ci++) begin
        longint k;
        longint dt;
        n_cycles_checked++;
        if (!d.cycs[ci].has_ts) continue;
        k = best_m + d.cycs[ci].pos;
        if (k - tr_off < 0 || k - tr_off >= tr_map.size()) continue;
        dt = longint'(d.cycs[ci].ts) - tr_map[k-tr_off];
        if (dt < ts_dmin) ts_dmin = dt;
        if (dt > ts_dmax) ts_dmax = dt;
        if (dt < -16 || dt > 8)
          return $sformatf(
            "%s: packet timestamp %0d of cycle %0d is %0d trace cycles from the trace count there",
            who,
            d.cycs[ci].ts,
            k,
            dt
          );
      end
      // A mark with no recorded cycle after it is placed only within its timestamp window, so
      // the gap before the next mark is not checked from it.
      prev_valid = (mk.mode != 0) && (mk.first_cyc >= 0);
      prev_last  = (mk.mode != 0) ? last_k : best_m;
      prev_mode  = mk.mode;
      a++;
    end
    // A mark with no recorded cycle lies at or before the next mark (a SYNC and a PKT_MODE of
    // one cycle carry the same timestamp).
    for (int a = mark_at.size() - 2; a >= 0; a--)
    if (d.marks[a].first_cyc < 0 && mark_at[a] > mark_at[a+1]) mark_at[a] = mark_at[a+1];
    return "";
  endfunction

  // drv: t is a driven record (the read response is formed from its beats); else a rebuilt
  // one (its response is the one the stream gave).
  function string txn_key(axi_txn_rec t, bit untrk, bit drv = 0);
    bit [1:0] r;
    r = (t.dir == axi_txn_rec::RD && drv) ? rd_resp_of(t) : t.resp;
    return $sformatf(
      {
        "%s id %02h addr %010h len %0d size %0d burst %0d lock %0b cache %h prot %h qos %h ",
        "resp %0d%s"
      },
      (t.dir == axi_txn_rec::WR) ? "WR" : "RD",
      t.id,
      t.addr,
      t.len,
      t.size,
      t.burst,
      t.lock,
      t.cache,
      t.prot,
      t.qos,
      r,
      untrk ? " untracked" : ""
    );
  endfunction

  // Agent cycle of rebuilt cycle ci (after check_cycles).
  function longint cyc_of(bus_decoder d, int ci);
    return mark_at[d.cycs[ci].mark] + d.cycs[ci].pos;
  endfunction

  int unsigned n_ambig;  // completions after a restart that the stream cannot attribute

  // Some transaction of direction dir and ID id opened before cycle r and completed in r..k.
  protected function bit crossed(axi_txn_rec::dir_e dir, bit [7:0] id, longint r, longint k);
    foreach (agt.recs[i]) begin
      axi_txn_rec y;
      y = agt.recs[i];
      if (y.orphan || y.dir != dir || y.id != id) continue;
      if (y.cyc_addr < r && y.cyc_resp >= r && y.cyc_resp <= k) return 1;
    end
    return 0;
  endfunction

  // Some write opened before cycle r had write data at or after r, up to cycle k.
  protected function bit wr_crossed(longint r, longint k);
    foreach (agt.recs[i]) begin
      axi_txn_rec y;
      y = agt.recs[i];
      if (y.orphan || y.dir != axi_txn_rec::WR || y.cyc_beat.size() == 0) continue;
      if (y.cyc_addr < r && y.cyc_beat[y.cyc_beat.size()-1] >= r && y.cyc_beat[0] <= k) return 1;
      if (y.cyc_addr >= r && y.cyc_beat[0] < r) return 1;
    end
    return 0;
  endfunction

  // Some write opened before cycle m was still open at m (its response at or after m) and had
  // its address at or before cycle k.
  protected function bit wr_open_at(longint m, longint k);
    foreach (agt.recs[i]) begin
      axi_txn_rec y;
      y = agt.recs[i];
      if (y.orphan || y.dir != axi_txn_rec::WR) continue;
      if (y.cyc_addr >= 0 && y.cyc_addr < m && (y.cyc_resp < 0 || y.cyc_resp >= m) &&
          y.cyc_addr <= k)
        return 1;
    end
    return 0;
  endfunction

  function string check_txns(string who, bus_decoder d, bit dcap);
    axi_txn_rec done_at[2][longint];  // [dir][completion cycle]
    bit         used[axi_txn_rec];
    longint     restart[$];   // agent cycle of the restart of each transaction segment
    longint     last_of[$];   // agent cycle of the last rebuilt cycle of each segment
    longint     wchg_at[$];   // PKT_MODE out of BMODE_MT without data capture (W unrecorded)
    longint     wchg_end[$];  // and the next restart after it
    longint     vis_at[$];    // PKT_MODE into or out of BMODE_MT without data capture
    n_matched = 0;
    n_dropped = 0;
    n_partial = 0;
    n_ambig = 0;
    n_f_hidden = 0;
    foreach (agt.recs[i]) begin
      axi_txn_rec t;
      t = agt.recs[i];
      if (t.orphan || t.cyc_resp < 0) continue;
      // A transaction opened before the tracker's enable is never rebuilt.
      if (en_cyc >= 0 && t.cyc_addr < en_cyc) continue;
      // Nor one whose completing response the address filter removes.
      if (f_on && (!exp_vis.exists(t) || !exp_vis[t])) begin
        n_f_hidden++;
        continue;
      end
      done_at[t.dir][t.cyc_resp] = t;
    end
    // Segment bounds: the SYNC marks after an OVERFLOW start segments 1, 2, ...
    restart.push_back(-1);
    foreach (d.marks[a])
    if (d.marks[a].is_sync && d.marks[a].after_ovf) restart.push_back(mark_at[a]);
    foreach (restart[s]) last_of.push_back(-1);
    foreach (d.cycs[ci]) last_of[d.cycs[ci].tseg] = cyc_of(d, ci);
    // BMODE_MT without data capture records no W or R transfer: a transaction open across a
    // change into or out of it may have beats that no record shows, and after a change out of
    // it the data of the writes cannot be attributed until the next restart.
    foreach (d.marks[a])
    if (!d.marks[a].is_sync && !dcap &&
        (d.marks[a].from_mode == bus_decoder::M_MT || d.marks[a].mode == bus_decoder::M_MT))
      vis_at.push_back(mark_at[a]);
    foreach (d.marks[a]) begin
      if (d.marks[a].is_sync || d.marks[a].from_mode != bus_decoder::M_MT || dcap) continue;
      wchg_at.push_back(mark_at[a]);
      wchg_end.push_back(-1);
      for (int b = a + 1; b < d.marks.size(); b++)
      if (d.marks[b].is_sync) begin
        wchg_end[wchg_end.size()-1] = mark_at[b];
        break;
      end
    end
    for (int s = 0; s < last_of.size(); s++)
    if (last_of[s] < 0) last_of[s] = (s == 0) ? e0 : restart[s];
    foreach (d.txns[i]) begin
      axi_txn_rec t;
      axi_txn_rec x;
      longint k;
      string kd;
      string kx;
      int unsigned ndata;
      t = d.txns[i];
      k = cyc_of(d, d.txn_cyc[i]);
      if (!done_at[t.dir].exists(k))
        return $sformatf(
          "%s: rebuilt %s completes at cycle %0d, where the agent completed none",
          who,
          txn_key(
            t, d.txn_untrk[i]
          ),
          k
        );
      x = done_at[t.dir][k];
      used[x] = 1;
      if (t.id != x.id || t.resp != ((x.dir == axi_txn_rec::WR) ? x.resp : rd_resp_of(x)))
        return $sformatf(
          "%s: rebuilt completion id %02h resp %0d at cycle %0d; driven %s",
          who,
          t.id,
          t.resp,
          k,
          txn_key(
            x, 0, 1
          )
        );
      // After a restart the decoder cannot tell a response of a transaction opened before the
      // restart from one of a later transaction of the same ID (nor write data owed to an
      // address before the restart): such completions are not compared further.
      if (d.txn_tseg[i] > 0 && crossed(x.dir, x.id, restart[d.txn_tseg[i]], k)) begin
        n_ambig++;
        continue;
      end
      if (x.dir == axi_txn_rec::WR) begin
        bit amb;
        amb = 0;
        foreach (wchg_at[c])
        if (k >= wchg_at[c] && (wchg_end[c] < 0 || k < wchg_end[c]) && wr_open_at(wchg_at[c], k))
          amb = 1;
        if (amb) begin
          n_ambig++;
          continue;
        end
      end
      // A write response the decoder gave to an unseen earlier write, in a segment where write
      // data may belong to an address before the restart (or come before its address, in the
      // gap): the association cannot be checked.
      if (d.txn_partial[i] && x.dir == axi_txn_rec::WR && d.txn_tseg[i] > 0 && wr_crossed(
          restart[d.txn_tseg[i]], k
        )) begin
        n_ambig++;
        continue;
      end
      if (d.txn_partial[i]) begin
        n_partial++;
        return $sformatf(
          "%s: %s started at cycle %0d, after the restart at %0d, but was not rebuilt whole",
          who,
          txn_key(
            x, 0, 1
          ),
          x.cyc_addr,
          restart[d.txn_tseg[i]]
        );
      end
      kd = txn_key(t, d.txn_untrk[i]);
      kx = txn_key(x, exp_untrk.exists(x) ? exp_untrk[x] : 0, 1);
      if (kd != kx) return $sformatf("%s: rebuilt %s at cycle %0d; driven %s", who, kd, k, kx);
      n_matched++;
      // A transaction open across a change into or out of BMODE_MT without data capture had
      // data beats on the side of BMODE_MT that no record shows.
      begin
        bit amb;
        amb = 0;
        foreach (vis_at[c]) if (x.cyc_addr < vis_at[c] && x.cyc_resp >= vis_at[c]) amb = 1;
        if (amb) begin
          n_ambig++;
          continue;
        end
      end
      // Write data after a restart may belong to an address before it.
      if (d.txn_tseg[i] > 0 && x.dir == axi_txn_rec::WR && wr_crossed(
          restart[d.txn_tseg[i]], k
        )) begin
        n_ambig++;
        continue;
      end
      if (d.txn_dmixed[i])
        return $sformatf("%s: transaction %s has data beats in two alignment segments", who, kd);
      // An early write response's remaining beats come after its completion.
      ndata = d.txn_early[i] ? t.beat_last.size() : d.txn_ndata[i];
      // Filter: a write whose data came (partly) before its AW shows only the rest, or none.
      if (f_on && x.dir == axi_txn_rec::WR) begin
        bit [1:0] ww;
        ww = exp_ww.exists(x) ? exp_ww[x] : 2'b00;
        if (d.txn_wpart[i] != (ww == 2'b01))
          return $sformatf(
            "%s: %s rebuilt with XMARK ww %0s, driven ww %02b",
            who,
            kd,
            d.txn_wpart[i] ? "01" : "not 01",
            ww
          );
        if (ww[1] && ndata != 0)
          return $sformatf("%s: %s (ww %02b) rebuilt with %0d beats", who, kd, ww, ndata);
        if (ww == 2'b01) begin
          if (ndata >= x.nbeats())
            return $sformatf(
              "%s: %s (ww 01) rebuilt with %0d of its %0d beats", who, kd, ndata, x.nbeats()
            );
          continue;
        end
      end
      if (ndata == 0 || d.txn_fsplit[i]) continue;
      if (ndata != x.nbeats())
        return $sformatf(
          "%s: transaction %s rebuilt with %0d of its %0d beats", who, kd, ndata, x.nbeats()
        );
      for (int b = 0; b < x.nbeats(); b++) begin
        bit lx;
        lx = (b < x.beat_last.size()) ? x.beat_last[b] : (b == x.nbeats() - 1);
        if (t.beat_last[b] != lx)
          return $sformatf("%s: %s beat %0d last %0b, driven %0b", who, kd, b, t.beat_last[b], lx);
        if (x.dir == axi_txn_rec::WR && t.strb[b] != x.strb[b])
          return $sformatf(
            "%s: %s beat %0d strobes %02h, driven %02h", who, kd, b, t.strb[b], x.strb[b]
          );
        if (x.dir == axi_txn_rec::RD && t.beat_resp[b] != x.beat_resp[b])
          return $sformatf(
            "%s: %s beat %0d response %0d, driven %0d", who, kd, b, t.beat_resp[b], x.beat_resp[b]
          );
        if (dcap && t.data[b] != x.data[b])
          return $sformatf(
            "%s: %s beat %0d data %016h, driven %016h", who, kd, b, t.data[b], x.data[b]
          );
      end
    end
    // Every driven completion is rebuilt unless it fell in a gap.
    for (int dir = 0; dir < 2; dir++) begin
      foreach (done_at[dir][k]) begin
        bit in_gap;
        if (used.exists(done_at[dir][k])) continue;
        in_gap = 0;
        for (int s = 1; s < restart.size(); s++) if (k > last_of[s-1] && k < restart[s]) in_gap = 1;
        if (d.tail_ovf && k > last_of[last_of.size()-1]) in_gap = 1;
        if (!in_gap)
          return $sformatf(
            "%s: driven %s completed at cycle %0d, not rebuilt",
            who,
            txn_key(
              done_at[dir][k], 0, 1
            ),
            k
          );
        n_dropped++;
      end
    end
    return "";
  endfunction

  // Agent cycle k starts with no data burst partly delivered: no read burst and no write data
  // burst has a beat at or before k - 1 and its last beat after it (the tracker's
  // rd_burst_open and wr_burst_open after cycle k - 1).
  function bit eligible(longint k);
    foreach (agt.recs[i]) begin
      axi_txn_rec t;
      t = agt.recs[i];
      if (t.cyc_beat.size() < 2) continue;
      if (t.cyc_beat[0] <= k - 1 && t.cyc_beat[t.cyc_beat.size()-1] > k - 1) return 0;
    end
    return 1;
  endfunction

  // Mode changes: the i-th PKT_MODE mark of the last check_cycles belongs to the i-th mode
  // write of the test, which returned at agent cycle wr_at[i]. A change takes effect at the
  // first cycle after the write that starts with no data burst partly delivered; forced, at
  // bound cycles after the write when none came. So: the mark's cycle m is eligible unless
  // forced, no cycle between the write's return and m is eligible, and a forced m lies
  // bound + 1 cycles after the write's acceptance (which is at most 16 cycles before the
  // return). Returns "" or the first violation; n_forced counts the forced marks.
  int unsigned n_forced;
  int unsigned n_eligible;
  int unsigned n_lost;  // mode writes whose PKT_MODE fell in an OVERFLOW gap
  function string check_boundary(string who, bus_decoder d, const ref longint wr_at[$],
                                 const ref int unsigned wr_mode[$], input int unsigned bound);
    int w;
    bit ovf_since;  // an OVERFLOW since the last matched mark (its PKT_MODE may be lost)
    w = 0;
    n_forced = 0;
    n_eligible = 0;
    n_lost = 0;
    ovf_since = 0;
    foreach (d.marks[a]) begin
      longint m;
      if (d.marks[a].is_sync) begin
        if (d.marks[a].after_ovf) ovf_since = 1;
        // A change lost with a dropped cycle: the SYNC after the OVERFLOW carries its mode.
        while (d.marks[a].after_ovf && w < wr_mode.size() && wr_mode[w] == d.marks[a].mode &&
               (w + 1 >= wr_mode.size() || mark_at[a] < wr_at[w+1])) begin
          w++;
          n_lost++;
        end
        continue;
      end
      if (w >= wr_at.size())
        return $sformatf("%s: MODE mark %0d with no mode write left to match it", who, a);
      while (ovf_since && w + 1 < wr_mode.size() && wr_mode[w] != d.marks[a].mode) begin
        w++;
        n_lost++;
      end
      if (wr_mode[w] != d.marks[a].mode)
        return $sformatf(
          "%s: MODE %s at mark %0d, but the write was mode %0d",
          who,
          d.mode_name(
            d.marks[a].mode
          ),
          a,
          wr_mode[w]
        );
      ovf_since = 0;
      m = mark_at[a];
      if (m < wr_at[w] - 16)
        return $sformatf(
          "%s: MODE mark at cycle %0d, but its write returned at cycle %0d", who, m, wr_at[w]
        );
      // A mark with no recorded cycle after it is placed within its timestamp window only
      // (check_cycles), so its cycle is not known well enough to check the boundary rule.
      if (d.marks[a].first_cyc < 0) begin
        if (d.marks[a].forced) n_forced++;
        else n_eligible++;
        w++;
        continue;
      end
      for (longint k = wr_at[w] + 1; k < m; k++)
      if (eligible(k))
        return $sformatf(
          {
            "%s: MODE %s (forced %0b) at cycle %0d; cycle %0d after the write (returned %0d) ",
            "had no burst open"
          },
          who,
          d.mode_name(
            d.marks[a].mode
          ),
          d.marks[a].forced,
          m,
          k,
          wr_at[w]
        );
      if (d.marks[a].forced) begin
        n_forced++;
        if (eligible(m))
          return $sformatf("%s: forced MODE at cycle %0d, which has no burst open", who, m);
        if (m > wr_at[w] + bound + 2 || m < wr_at[w] + bound - 16)
          return $sformatf(
            "%s: forced MODE at cycle %0d, write returned %0d, bound %0d", who, m, wr_at[w], bound
          );
      end else begin
        n_eligible++;
        if (!eligible(m))
          return $sformatf("%s: MODE (not forced) at cycle %0d, inside a data burst", who, m);
      end
      w++;
    end
    if (w != wr_at.size() && !(ovf_since && w + 1 == wr_at.size()))
      return $sformatf("%s: %0d mode writes, %0d matched to MODE marks", who, wr_at.size(), w);
    return "";
  endfunction
endclass
