// bte_model: reference model of one bus trace encoder (idl_bte), from doc/stream.rst (Bus
// records, Bus messages) and doc/bte.rst (Mode change, Flush, Overflow), with its own copy of
// the tracker rules it needs (doc/axi_tracker.rst: untracked and orphan marks, burst-open
// levels, read burst response).
// Inputs, all in system cycles:
//   push_tap(c)      the tap pins of cycle c.cycle (as the agent numbers them: the edge at
//                    which the capture register takes them); decoded at E0 cycle c.cycle + 4
//   push_ts(e, ts)   the encoder's timestamp input during cycle e
//   write_*(e, ...)  a register write that E0 sees from cycle e (accepted at edge e - 1)
//   flush(e, sync)   a flush request that E0 takes in cycle e
// E0 cycle e decodes tap cycle e - 4 (TRK_LAT delay stages after the capture register).
// Cycles are encoded lazily, in order, as check_msg needs them, so that an overflow restart
// (whose cycle the encoder chooses) is applied before the cycles it affects: a PKT_OVERFLOW
// message is checked once the SYNC after it gives the restart cycle (its timestamp, or
// restart_at() told by the bench); the cycles between the last one written and the restart
// are dropped and their records counted.
// Address and AxPROT filters (doc/filter.rst, Bus encoder): write_filt(e, ctrl, prot, lo, hi)
// (BTE_FILT_CTRL, BTE_PROT_FILT and the bounds, quasi-static: written with the mode off).
// With the filter in effect, E0 removes (as VALID low) an AW or AR that does not pass, an R
// or B not owned by a tracked transaction whose pass bit is set (attributed by the tracker's
// handshake rules on VALID), and a W whose owner in the write-data order (a FIFO of pass bits
// in AW order, 256 deep, w_ahead, w_prog, w_lost) has its bit clear or that has no owner; the
// AW's data-ahead field goes in an XMARK (group B, after the cycle's items); every pass bit is
// cleared at an overflow restart before the cycle's handshakes; the SYNC byte carries f.
// The state follows dropped cycles. The model's tracker copy is empty at an enable (the
// capture is off before it), so the write-data order starts empty. filt_removed counts the
// AW and AR handshakes removed in fresh cycles with the mode not off (BTE_FILT_COUNT).
// Not modelled (as in release 1): the pre-enable and early-response XMARK bits.
// check_msg compares every message: record bytes group by group, group boundaries,
// timestamps, control messages and their order, flush flags; a PKT_BUS message that closes
// while the next group would fit needs a flush, a control message or an idle gap.
class bte_model;
  localparam int unsigned RD = 0;
  localparam int unsigned WR = 1;
  localparam int unsigned E0_LAG = 4;  // tap cycle k is decoded at E0 in cycle k + 4
  localparam int unsigned TIME_MAX = (1 << 30) - 1;
  localparam int unsigned TIME_SHORT_MAX = 63;
  localparam int unsigned OVF_MAX = 65535;
  localparam int unsigned IDLE_SLACK = 12;  // E0-to-builder delay spread allowed on idle close
  localparam int unsigned GROUP_BYTES = 30;  // a tap cycle's records as one group (doc/bte.rst)

  typedef enum int {
    RE_CTRL,
    RE_BOUND,
    RE_CHAN,
    RE_IDF,
    RE_CLOSE,
    RE_FLUSH,
    RE_FILT
  } reg_ev_e;

  // The address and AxPROT filter registers (doc/registers.rst, frame 20 + j, 0x044 on).
  typedef struct {
    bit [31:0] ctrl;   // BTE_FILT_CTRL: range r in byte r: [0] AW, [1] AR, [2] EXCL
    bit [31:0] prot;   // BTE_PROT_FILT: [2:0] VALUE, [10:8] CARE
    bit [39:0] lo[2];
    bit [39:0] hi[2];
  } filt_cfg_t;

  typedef struct {
    longint  e;
    reg_ev_e kind;
    bit [31:0] v;
  } reg_ev_t;

  typedef struct {
    bit [idl_pkg::AXI_ID_W-1:0] id;
    int unsigned                beats;
    bit [1:0]                   resp;   // first SLVERR / DECERR so far, else last beat's
    bit                         err;
    int unsigned                skip;   // older untracked transactions of the ID
    bit                         pass;   // filter pass bit of the entry
  } rd_ent_t;

  typedef struct {
    bit [idl_pkg::AXI_ID_W-1:0] id;
    int unsigned                skip;
    bit                         pass;   // filter pass bit of the entry
  } wr_ent_t;

  // Where an untracked start is counted (untracked-ID table).
  typedef enum int {
    UT_ENTRY,  // its ID's entry, or a free one
    UT_OVF,    // the overflow count
    UT_NONE    // nowhere: the overflow count is at 255
  } ut_dest_e;

  int unsigned dict_entries;
  int unsigned max_out;
  string       name;
  bit          verbose;

  // results
  int unsigned n_err;
  string       err;
  int unsigned n_msgs;
  int unsigned n_groups;
  int unsigned n_ovf;
  int unsigned n_sync;
  int unsigned n_mode;
  int unsigned n_forced;
  int unsigned n_flush;
  int unsigned n_rec_cycles;
  int unsigned n_drop_cycles;
  int unsigned n_hit[2];        // address items: dictionary hits per channel (0 AW, 1 AR)
  int unsigned n_miss[2];
  int unsigned n_untracked[2];
  int unsigned n_orphan[2];
  int unsigned n_idle_close;
  int unsigned sizeof_hist[4][9];  // magnitude bytes per field: AWADDR, ARADDR, WDATA, RDATA
  int unsigned mode_trans[6][6];   // mode changes taken: from, to
  int unsigned mode_forced[6][6];

  // inputs
  protected idl_bte_model_pkg::bte_axi_cyc_t taps[longint];
  protected bit [idl_pkg::TS_W-1:0]          tss[longint];
  protected reg_ev_t                         ev_q[$];
  protected longint                          ts_cycle[bit [idl_pkg::TS_W-1:0]];

  // register state as E0 sees it
  protected bit [2:0]  req_mode;
  protected bit        dcap;
  protected bit [4:0]  chan_en;
  protected bit [31:0] id_filter;
  protected int unsigned bound;
  protected int unsigned idle_close;

  // filter state (doc/filter.rst, Bus encoder)
  protected filt_cfg_t fcfg;
  protected filt_cfg_t fcfg_q[$];     // written configurations, for the RE_FILT events
  protected bit        wq[$];         // write-data order: pass bit per AW waiting for data
  protected int unsigned w_ahead;
  protected bit        w_prog;
  protected bit        w_lost;
  protected bit [4:0]  f_rm;          // channels the filter removes in the current cycle
  protected bit [1:0]  f_ww;          // data-ahead field of the cycle's AW handshake
  int unsigned         filt_removed;  // BTE_FILT_COUNT
  int unsigned         n_ww[4];       // AW handshakes kept, by data-ahead field
  int unsigned         n_rm[5];       // cycles with a channel removed by the filter, per channel
  bit                  w_lost_seen;   // BTE_STATUS[5]
  bte_fcyc_t           fq[$];          // filter coverage, with fcov_en
  bit                  fcov_en;

  // E0 state
  protected longint    next_e;        // next E0 cycle to encode
  protected bit        started;
  protected bit [2:0]  cur_mode;
  protected bit        pend;
  protected int unsigned pend_cnt;
  protected bit        fl_pend;
  protected bit        fl_pend_sync;
  protected bit        cap_hist[longint];
  protected bit [1:0]  prev[5];
  protected int unsigned time_cnt;
  protected bit [39:0] dict[2][$];
  protected bit        dict_v[2][$];
  protected int unsigned widx[2];
  protected bit [63:0] ref_v[4];      // AWADDR, ARADDR, WDATA, RDATA
  protected longint    restart_e;     // overflow restart cycle (-1 none)
  protected bit        kept_flush;    // a flush of a dropped cycle flags the restart SYNC
  protected bit [4:0]  rdy_hold;      // readies as the capture holds them while disabled

  // tracker copy
  protected wr_ent_t   wr_tab[$];
  protected rd_ent_t   rd_tab[$];
  protected rd_ent_t   rd_untrk_q[$];     // untracked reads (response folding), AR order
  protected int unsigned ut_cnt[2][int unsigned];  // untracked-ID table: ID -> outstanding
  protected int unsigned ut_ovf[2];       // untracked with no ID record
  protected bit        ut_open[int unsigned];  // untracked read of the ID partly delivered
  protected bit        ovf_open;          // the same for reads of the overflow count
  protected bit        w_open;
  protected bit        lvl_rd;
  protected bit        lvl_wr;

  // expected items and checker state
  bte_item             exp_q[$];
  protected int unsigned drop_count;
  protected longint    last_taken_e;   // cycle of the last item a message matched
  protected bit        have_ovf;
  protected bte_msg_t  ovf_msg;
  protected bit        last_bus;       // previous message was PKT_BUS with records, no flush
  protected int unsigned last_nbytes;
  protected longint    last_group_e;

  function new(int unsigned dict_entries_i, int unsigned max_out_i, string name_i);
    dict_entries = dict_entries_i;
    max_out = max_out_i;
    name = name_i;
    reset();
  endfunction

  // Register reset values and an empty pipeline, from E0 cycle e on (the cycle after the
  // reset is released).
  function void reset(longint e = 0);
    req_mode = idl_pkg::BMODE_OFF;
    dcap = 0;
    chan_en = 5'h1F;
    id_filter = 32'h0;
    bound = 1024;
    idle_close = 64;
    cur_mode = idl_pkg::BMODE_OFF;
    fcfg = '{default: 0};
    fcfg_q.delete();
    filt_removed = 0;
    w_lost_seen = 0;
    worder_clear();
    pend = 0;
    pend_cnt = 0;
    fl_pend = 0;
    fl_pend_sync = 0;
    cap_hist.delete();
    restart_e = -1;
    kept_flush = 0;
    rdy_hold = '0;
    ev_q.delete();
    exp_q.delete();
    have_ovf = 0;
    last_bus = 0;
    next_e = e;
    last_taken_e = -1;
    started = 0;
    trk_clear();
    coder_restart();
  endfunction

  protected function void error(string s);
    n_err++;
    if (n_err == 1) err = {name, ": ", s};
    if (n_err <= 5) $display("bte_model %s: %s", name, s);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------------------
  function void push_tap(idl_bte_model_pkg::bte_axi_cyc_t c);
    taps[c.cycle] = c;
  endfunction

  function void push_ts(longint e, bit [idl_pkg::TS_W-1:0] ts);
    tss[e] = ts;
    if (!ts_cycle.exists(ts)) ts_cycle[ts] = e;
  endfunction

  protected function void add_ev(longint e, reg_ev_e kind, bit [31:0] v);
    reg_ev_t r;
    r.e = e;
    r.kind = kind;
    r.v = v;
    if (e < next_e)
      error($sformatf("register event for cycle %0d after encoding reached %0d", e, next_e));
    ev_q.push_back(r);
  endfunction

  function void write_ctrl(longint e, bit [2:0] mode, bit dcap_i);
    add_ev(e, RE_CTRL, {23'd0, dcap_i, 5'd0, mode});
  endfunction

  function void write_bound(longint e, int unsigned v);
    add_ev(e, RE_BOUND, v);
  endfunction

  function void write_chan_en(longint e, bit [4:0] v);
    add_ev(e, RE_CHAN, {27'd0, v});
  endfunction

  function void write_id_filter(longint e, bit [31:0] v);
    add_ev(e, RE_IDF, v);
  endfunction

  function void write_idle_close(longint e, int unsigned v);
    add_ev(e, RE_CLOSE, v);
  endfunction

  function void flush(longint e, bit sync);
    add_ev(e, RE_FLUSH, {31'd0, sync});
  endfunction

  // The filter registers written, seen by E0 from cycle e on (written with the mode off).
  function void write_filt(longint e, bit [31:0] ctrl, bit [31:0] prot, bit [39:0] lo[2],
                           bit [39:0] hi[2]);
    filt_cfg_t f;
    f.ctrl = ctrl & 32'h0000_0707;
    f.prot = prot & 32'h0000_0707;
    f.lo = lo;
    f.hi = hi;
    fcfg_q.push_back(f);
    add_ev(e, RE_FILT, fcfg_q.size() - 1);
  endfunction

  // The filter is in effect: a range enabled for AW or AR, or CARE not 0.
  function bit filt_on();
    return fcfg.ctrl[0] || fcfg.ctrl[1] || fcfg.ctrl[8] || fcfg.ctrl[9] || fcfg.prot[10:8] != 0;
  endfunction

  // A transaction of channel d (0 AW, 1 AR) passes (doc/filter.rst, Bus encoder: conditions).
  function bit filt_pass(int unsigned d, idl_pkg::axi_txn_t t);
    bit any_inc = 0;
    bit in_inc = 0;
    bit in_exc = 0;
    for (int r = 0; r < 2; r++) begin
      bit in_r;
      if (!fcfg.ctrl[8*r+d]) continue;
      in_r = (fcfg.lo[r] <= 40'(t.addr)) && (40'(t.addr) <= fcfg.hi[r]);
      if (fcfg.ctrl[8*r+2]) in_exc |= in_r;
      else begin
        any_inc = 1;
        in_inc |= in_r;
      end
    end
    if ((any_inc && !in_inc) || in_exc) return 0;
    return ((t.prot ^ fcfg.prot[2:0]) & fcfg.prot[10:8]) == 3'd0;
  endfunction

  // Which enabled ranges of channel d hold the payload's address: {exclude, include 1,
  // include 0} (coverage).
  function bit [2:0] range_hits(int unsigned d, idl_pkg::axi_txn_t t);
    bit [2:0] h = '0;
    for (int r = 0; r < 2; r++) begin
      if (!fcfg.ctrl[8*r+d]) continue;
      if (fcfg.lo[r] <= 40'(t.addr) && 40'(t.addr) <= fcfg.hi[r]) begin
        if (fcfg.ctrl[8*r+2]) h[2] = 1;
        else h[r] = 1;
      end
    end
    return h;
  endfunction

  protected function void worder_clear();
    wq.delete();
    w_ahead = 0;
    w_prog = 0;
    w_lost = 0;
  endfunction

  // The overflow that the next PKT_OVERFLOW announces restarts in E0 cycle e.
  function void restart_at(longint e);
    restart_e = e;
  endfunction

  function bit [2:0] mode();
    return cur_mode;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Tracker copy (doc/axi_tracker.rst)
  // ---------------------------------------------------------------------------------------
  protected function void trk_clear();
    wr_tab.delete();
    rd_tab.delete();
    rd_untrk_q.delete();
    for (int d = 0; d < 2; d++) begin
      ut_cnt[d].delete();
      ut_ovf[d] = 0;
    end
    ut_open.delete();
    ovf_open = 0;
    w_open = 0;
    lvl_rd = 0;
    lvl_wr = 0;
  endfunction

  protected function int unsigned ut_size();
    return (max_out > 4) ? max_out : 4;
  endfunction

  // Where an untracked start of ID id goes: its ID's entry (count below 255), else a free
  // entry, else the overflow count (below 255), else nowhere. Decided on the table as it was
  // before the completions of the start's cycle (doc/axi_tracker.rst, Full table): an entry
  // that a completion of the same cycle frees is not free for it.
  protected function ut_dest_e ut_dest(int d, bit [7:0] id);
    if (ut_cnt[d].exists(id) && ut_cnt[d][id] < 255) return UT_ENTRY;
    if (!ut_cnt[d].exists(id) && ut_cnt[d].num() < ut_size()) return UT_ENTRY;
    if (ut_ovf[d] < 255) return UT_OVF;
    return UT_NONE;
  endfunction

  // An untracked start of ID id, counted where ut_dest chose before the cycle's completions
  // (the ID's entry is there again if a completion of the cycle emptied it).
  protected function void ut_add(int d, bit [7:0] id, ut_dest_e dest);
    case (dest)
      UT_ENTRY: begin
        if (ut_cnt[d].exists(id)) ut_cnt[d][id]++;
        else ut_cnt[d][id] = 1;
      end
      UT_OVF:  ut_ovf[d]++;
      default: ;
    endcase
  endfunction

  // The untracked transaction of ID id that a last beat or B completes.
  protected function void ut_done(int d, bit [7:0] id, bit from_table);
    if (from_table) begin
      ut_cnt[d][id]--;
      if (ut_cnt[d][id] == 0) begin
        ut_cnt[d].delete(id);
        if (d == RD) ut_open.delete(id);
      end
    end else if (ut_ovf[d] > 0) begin
      ut_ovf[d]--;
    end
  endfunction

  // Marks {rd orphan, wr orphan, rd untracked, wr untracked} of the tap cycle and the read
  // response of an R beat with RLAST or an orphan beat (doc/axi_tracker.rst: a start is
  // tracked with a free entry and no untracked transaction without an ID record; a response
  // goes to the oldest tracked entry of its ID unless that entry's skip count says an older
  // untracked one of the ID is first, else to an untracked one of the ID, else to the
  // overflow count, else it is an orphan).
  protected function void trk_cycle(idl_bte_model_pkg::bte_axi_cyc_t c, output bit [3:0] marks,
                                    output bit [1:0] rc_resp);
    bit aw_hs = c.awvalid && c.awready;
    bit ar_hs = c.arvalid && c.arready;
    bit aw_trk = aw_hs && wr_tab.size() < max_out && ut_ovf[WR] == 0;
    bit ar_trk = ar_hs && rd_tab.size() < max_out && ut_ovf[RD] == 0;
    ut_dest_e aw_dest = ut_dest(WR, c.aw.id);
    ut_dest_e ar_dest = ut_dest(RD, c.ar.id);
    bit fo = filt_on();
    bit aw_pass = filt_pass(0, c.aw);
    bit ar_pass = filt_pass(1, c.ar);
    marks = '0;
    rc_resp = c.rresp;
    // filter: the owner of a B or R with VALID high by the handshake rules, on the table as
    // it is before the cycle's completions (no response belongs to a start of the same cycle)
    f_rm = '0;
    f_ww = 2'b00;
    if (fo) begin
      bit keep_b = 0;
      bit keep_r = 0;
      if (c.bvalid) begin
        foreach (wr_tab[i])
        if (wr_tab[i].id == c.bid) begin
          keep_b = (wr_tab[i].skip == 0) && wr_tab[i].pass;
          break;
        end
      end
      if (c.rvalid) begin
        foreach (rd_tab[i])
        if (rd_tab[i].id == c.rid) begin
          keep_r = (rd_tab[i].skip == 0) && rd_tab[i].pass;
          break;
        end
      end
      f_rm[BCH_B] = c.bvalid && !keep_b;
      f_rm[BCH_R] = c.rvalid && !keep_r;
      f_rm[BCH_AW] = c.awvalid && !aw_pass;
      f_rm[BCH_AR] = c.arvalid && !ar_pass;
      worder_cycle(c, aw_hs && aw_trk && aw_pass);
      if (fcov_en && (c.awvalid || c.wvalid || c.bvalid || c.arvalid || c.rvalid)) begin
        bte_fcyc_t f;
        f.v = {c.rvalid, c.arvalid, c.bvalid, c.wvalid, c.awvalid};
        f.rm = f_rm;
        f.ww = f_ww;
        f.aw_hs = aw_hs;
        f.aw_hit = range_hits(0, c.aw);
        f.ar_hit = range_hits(1, c.ar);
        f.aw_prot = ((c.aw.prot ^ fcfg.prot[2:0]) & fcfg.prot[10:8]) == 3'd0;
        f.ar_prot = ((c.ar.prot ^ fcfg.prot[2:0]) & fcfg.prot[10:8]) == 3'd0;
        f.mode = cur_mode;
        f.lost = w_lost;
        fq.push_back(f);
      end
    end
    if (c.wvalid && c.wready) w_open = !c.wlast;
    // responses first: none belongs to a start of the same cycle
    if (c.bvalid && c.bready) begin
      int k = -1;
      foreach (wr_tab[i])
      if (wr_tab[i].id == c.bid) begin
        k = i;
        break;
      end
      if (k >= 0 && wr_tab[k].skip == 0) wr_tab.delete(k);
      else if (k >= 0) begin
        foreach (wr_tab[i]) if (wr_tab[i].id == c.bid) wr_tab[i].skip--;
        ut_done(WR, c.bid, 1);
      end else if (ut_cnt[WR].exists(c.bid)) ut_done(WR, c.bid, 1);
      else if (ut_ovf[WR] > 0) ut_done(WR, c.bid, 0);
      else marks[2] = 1;
    end
    if (c.rvalid && c.rready) begin
      int k = -1;
      bit untracked = 0;
      bit from_table = 0;
      foreach (rd_tab[i])
      if (rd_tab[i].id == c.rid) begin
        k = i;
        break;
      end
      if (k >= 0 && rd_tab[k].skip == 0) begin
        fold_resp(rd_tab[k], c.rresp);
        rd_tab[k].beats++;
        rc_resp = rd_tab[k].resp;
        if (c.rlast) rd_tab.delete(k);
      end else if (k >= 0 || ut_cnt[RD].exists(c.rid)) begin
        untracked = 1;
        from_table = 1;
        if (c.rlast && k >= 0) foreach (rd_tab[i]) if (rd_tab[i].id == c.rid) rd_tab[i].skip--;
      end else if (ut_ovf[RD] > 0) begin
        untracked = 1;
      end else begin
        marks[3] = 1;
      end
      if (untracked) begin
        int u = -1;
        foreach (rd_untrk_q[i])
        if (rd_untrk_q[i].id == c.rid) begin
          u = i;
          break;
        end
        if (u >= 0) begin
          fold_resp(rd_untrk_q[u], c.rresp);
          rc_resp = rd_untrk_q[u].resp;
          if (c.rlast) rd_untrk_q.delete(u);
        end
        if (from_table) ut_open[c.rid] = !c.rlast;
        else ovf_open = !c.rlast;
        if (c.rlast) ut_done(RD, c.rid, from_table);
      end
    end
    if (ut_ovf[RD] == 0) ovf_open = 0;
    // starts: tracked and the untracked-ID table place decided before this cycle's
    // completions, skip counts after them
    if (aw_hs) begin
      if (aw_trk) begin
        wr_ent_t w;
        w.id = c.aw.id;
        w.skip = ut_cnt[WR].exists(c.aw.id) ? ut_cnt[WR][c.aw.id] : 0;
        w.pass = fo && aw_pass;
        wr_tab.push_back(w);
      end else begin
        ut_add(WR, c.aw.id, aw_dest);
        marks[0] = 1;
      end
    end
    if (ar_hs) begin
      rd_ent_t r;
      r.id = c.ar.id;
      r.beats = 0;
      r.resp = idl_pkg::AXI_RESP_OKAY;
      r.err = 0;
      r.skip = ut_cnt[RD].exists(c.ar.id) ? ut_cnt[RD][c.ar.id] : 0;
      r.pass = fo && ar_pass && ar_trk;
      if (ar_trk) rd_tab.push_back(r);
      else begin
        ut_add(RD, c.ar.id, ar_dest);
        rd_untrk_q.push_back(r);
        marks[1] = 1;
      end
    end
    lvl_rd = ovf_open;
    foreach (rd_tab[i]) if (rd_tab[i].beats > 0) lvl_rd = 1;
    foreach (ut_open[id]) if (ut_open[id]) lvl_rd = 1;
    lvl_wr = w_open;
  endfunction

  // The write-data order for one decoded tap cycle (doc/filter.rst, Write data before its
  // address): the AW handshake first (pbit: its pass bit), then the W beat; sets f_ww and
  // the W removal.
  protected function void worder_cycle(idl_bte_model_pkg::bte_axi_cyc_t c, bit pbit);
    if (c.awvalid && c.awready) begin
      if (w_lost) f_ww = 2'b11;
      else if (w_ahead > 0) begin
        w_ahead--;
        f_ww = 2'b10;
      end else if (wq.size() >= 256) begin
        w_lost = 1;
        w_lost_seen = 1;
        f_ww = 2'b11;
      end else begin
        wq.push_back(pbit);
        f_ww = w_prog ? 2'b01 : 2'b00;
        w_prog = 0;
      end
    end
    if (c.wvalid) begin
      f_rm[BCH_W] = w_lost || wq.size() == 0 || !wq[0];
      if (c.wready && !w_lost) begin
        if (c.wlast) begin
          if (wq.size() > 0) void'(wq.pop_front());
          else if (w_ahead >= 255) begin
            w_lost = 1;
            w_lost_seen = 1;
          end else begin
            w_ahead++;
            w_prog = 0;
          end
        end else if (wq.size() == 0) begin
          w_prog = 1;
        end
      end
    end
  endfunction

  // Overflow restart: every pass bit cleared (tracker entries and FIFO), the order kept.
  protected function void clear_pass();
    foreach (wr_tab[i]) wr_tab[i].pass = 0;
    foreach (rd_tab[i]) rd_tab[i].pass = 0;
    foreach (wq[i]) wq[i] = 0;
  endfunction

  protected function void fold_resp(ref rd_ent_t r, input bit [1:0] beat);
    if (!r.err) begin
      r.resp = beat;
      if (beat == idl_pkg::AXI_RESP_SLVERR || beat == idl_pkg::AXI_RESP_DECERR) r.err = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Coders
  // ---------------------------------------------------------------------------------------
  protected function void coder_restart();
    for (int d = 0; d < 2; d++) begin
      dict[d].delete();
      dict_v[d].delete();
      for (int i = 0; i < int'(dict_entries); i++) begin
        dict[d].push_back('0);
        dict_v[d].push_back(0);
      end
      widx[d] = 0;
    end
    ref_v = '{0, 0, 0, 0};
    prev = '{0, 0, 0, 0, 0};
    time_cnt = 0;
  endfunction

  protected function void push_mag(ref bit [7:0] b[$], input bit [63:0] mag, int unsigned n);
    for (int i = 0; i < int'(n); i++) b.push_back(mag[8*i+:8]);
  endfunction

  // Difference of x against reference f; returns {s, n} and the magnitude.
  protected function void diff(int unsigned f, bit [63:0] x, output bit s, output bit [63:0] mag,
                               output int unsigned n);
    s = x < ref_v[f];
    mag = s ? ref_v[f] - x : x - ref_v[f];
    n = bte_nbytes(mag);
    sizeof_hist[f][n]++;
    ref_v[f] = x;
  endfunction

  protected function void addr_item(ref bit [7:0] b[$], input int unsigned d, idl_pkg::axi_txn_t t);
    bit [39:0] tup = bte_tuple(t);
    int        hit = -1;
    bit        s;
    bit [63:0] mag;
    int unsigned n;
    for (int i = 0; i < int'(dict_entries); i++) if (dict_v[d][i] && dict[d][i] == tup) hit = i;
    diff(d, 64'(t.addr), s, mag, n);
    b.push_back((hit >= 0) ? {1'b1, 3'b000, 4'(hit)} : 8'h00);
    b.push_back({s, 4'b0000, 3'(n)});
    if (hit < 0) begin
      for (int i = 0; i < 5; i++) b.push_back(tup[8*i+:8]);
      dict[d][widx[d]] = tup;
      dict_v[d][widx[d]] = 1;
      widx[d] = (widx[d] + 1) % dict_entries;
      n_miss[d]++;
    end else begin
      n_hit[d]++;
    end
    push_mag(b, mag, n);
  endfunction

  protected function void w_item(ref bit [7:0] b[$], input bit [63:0] data, bit [7:0] strb,
                                 bit last);
    bit s = 0;
    bit [63:0] mag = '0;
    int unsigned n = 0;
    bit p = (strb != 8'hFF);
    if (dcap) diff(2, data, s, mag, n);
    b.push_back({s, last, p, 1'b0, 4'(n)});
    if (p) b.push_back(strb);
    push_mag(b, mag, n);
  endfunction

  protected function void r_item(ref bit [7:0] b[$], input bit [63:0] data, bit [1:0] resp,
                                 bit last, bit [7:0] id);
    bit s = 0;
    bit [63:0] mag = '0;
    int unsigned n = 0;
    if (dcap) diff(3, data, s, mag, n);
    b.push_back({s, last, resp, 4'(n)});
    b.push_back(id);
    push_mag(b, mag, n);
  endfunction

  // ---------------------------------------------------------------------------------------
  // E0: one cycle
  // ---------------------------------------------------------------------------------------
  protected function bit id_pass(bit [7:0] id);
    if (!id_filter[31]) return 1;
    return ((id ^ id_filter[7:0]) & id_filter[15:8]) == 8'd0;
  endfunction

  protected function bte_item new_item(bte_item::kind_e k, longint e);
    bte_item it = new();
    it.kind = k;
    it.cycle = e;
    it.ts = tss.exists(e) ? tss[e] : '0;
    return it;
  endfunction

  protected function void apply_events(longint e);
    while (ev_q.size() > 0 && ev_q[0].e <= e) begin
      reg_ev_t r = ev_q.pop_front();
      case (r.kind)
        RE_CTRL: begin
          req_mode = r.v[2:0];
          dcap = r.v[8];
          if (cur_mode != idl_pkg::BMODE_OFF && req_mode != idl_pkg::BMODE_OFF) begin
            pend = (req_mode != cur_mode);
            pend_cnt = 0;
          end else begin
            pend = 0;
          end
        end
        RE_BOUND: bound = r.v[15:0];
        RE_CHAN: chan_en = r.v[4:0];
        RE_IDF: id_filter = r.v;
        RE_CLOSE: idle_close = r.v[15:0];
        RE_FILT: fcfg = fcfg_q[r.v];
        default: begin
          fl_pend = 1;
          fl_pend_sync |= r.v[0];
        end
      endcase
    end
  endfunction

  // Encodes E0 cycle next_e; returns 0 when its inputs are not there yet.
  protected function bit step_e0(bit dropped = 0);
    longint e = next_e;
    idl_bte_model_pkg::bte_axi_cyc_t c;
    bit        fresh;
    bit        prev_lvl_rd = lvl_rd;
    bit        prev_lvl_wr = lvl_wr;
    bit [3:0]  marks;
    bit [1:0]  rc_resp;
    bit [2:0]  old_mode;
    bit        do_sync = 0;
    bit [2:0]  sync_mode;
    bit        switched = 0;
    bit        forced = 0;
    bit        dis = 0;
    bit        fl;
    bit        fl_sync;
    bit        ovf = 0;
    if (!tss.exists(e)) return 0;
    if (taps.exists(e - E0_LAG)) c = taps[e-E0_LAG];
    else begin
      longint first;
      // before the first cycle pushed the tap counts as idle
      if (taps.first(first) && first < e - E0_LAG) return 0;
      c = '{default: 0};
    end
    apply_events(e);
    cap_hist[e] = (req_mode != idl_pkg::BMODE_OFF) || (cur_mode != idl_pkg::BMODE_OFF);
    fresh = cap_hist.exists(e - E0_LAG) && cap_hist[e-E0_LAG];
    if (cap_hist.exists(e - 2 * E0_LAG)) cap_hist.delete(e - 2 * E0_LAG);
    // an overflow restart clears the pass bits before the cycle's own handshakes
    if (restart_e == e) clear_pass();
    if (!fresh) begin
      c.awvalid = 0;
      c.wvalid = 0;
      c.bvalid = 0;
      c.arvalid = 0;
      c.rvalid = 0;
      {c.awready, c.wready, c.bready, c.arready, c.rready} = rdy_hold;
      trk_clear();
      worder_clear();
      marks = '0;
      rc_resp = '0;
      f_rm = '0;
      f_ww = 2'b00;
    end else begin
      rdy_hold = {c.awready, c.wready, c.bready, c.arready, c.rready};
      trk_cycle(c, marks, rc_resp);
    end
    // mode control
    old_mode = cur_mode;
    if (cur_mode == idl_pkg::BMODE_OFF && req_mode != idl_pkg::BMODE_OFF) begin
      if (fresh) begin
        cur_mode = req_mode;
        do_sync = 1;
        sync_mode = cur_mode;
        pend = 0;
        mode_trans[old_mode][cur_mode]++;
      end
    end else if (cur_mode != idl_pkg::BMODE_OFF && req_mode == idl_pkg::BMODE_OFF) begin
      cur_mode = idl_pkg::BMODE_OFF;
      dis = 1;
      do_sync = 1;
      sync_mode = idl_pkg::BMODE_OFF;
      pend = 0;
      mode_trans[old_mode][cur_mode]++;
    end else if (pend) begin
      if (!prev_lvl_rd && !prev_lvl_wr) begin
        switched = 1;
      end else if (pend_cnt >= bound) begin
        switched = 1;
        forced = 1;
      end else begin
        pend_cnt++;
      end
      if (switched) begin
        cur_mode = req_mode;
        pend = 0;
        mode_trans[old_mode][cur_mode]++;
        if (forced) mode_forced[old_mode][cur_mode]++;
      end
    end
    // flush requests taken by this cycle, overflow restart
    fl = fl_pend || dis;
    fl_sync = fl_pend_sync;
    fl_pend = 0;
    fl_pend_sync = 0;
    if (restart_e == e) begin
      ovf = 1;
      restart_e = -1;
      // a SYNC after every PKT_OVERFLOW, with the mode in effect (mode off when the
      // disable's own cycle was dropped: this SYNC then ends the stream)
      if (!do_sync) sync_mode = switched ? old_mode : cur_mode;
      do_sync = 1;
      if (kept_flush) fl = 1;
      kept_flush = 0;
    end
    if (fl && fl_sync && cur_mode != idl_pkg::BMODE_OFF && !do_sync) begin
      do_sync = 1;
      sync_mode = switched ? old_mode : cur_mode;
    end
    if (do_sync && !dis && switched) sync_mode = old_mode;
    // control items
    if (!dropped) begin
      if (ovf) begin
        bte_item it = new_item(bte_item::BI_OVF, e);
        exp_q.push_back(it);
      end
      if (do_sync) begin
        bte_item it = new_item(bte_item::BI_SYNC, e);
        it.mode = sync_mode;
        it.filt = filt_on();
        it.flush = fl;
        exp_q.push_back(it);
      end else if (fl) begin
        bte_item it = new_item(bte_item::BI_FLUSH, e);
        exp_q.push_back(it);
      end
      if (switched) begin
        bte_item it = new_item(bte_item::BI_MODE, e);
        it.mode = cur_mode;
        it.forced = forced;
        exp_q.push_back(it);
      end
    end else if (fl) begin
      kept_flush = 1;
    end
    if (do_sync && !dis) coder_restart();
    if (switched) begin
      prev = '{0, 0, 0, 0, 0};
      time_cnt = 0;
    end
    if (cur_mode != idl_pkg::BMODE_OFF && !dis) encode(e, c, marks, rc_resp, dropped);
    if (dis) worder_clear();
    next_e++;
    return 1;
  endfunction

  protected function void encode(longint e, idl_bte_model_pkg::bte_axi_cyc_t c, bit [3:0] marks_i,
                                 bit [1:0] rc_resp, bit dropped);
    bit [4:0] v;
    bit [4:0] r;
    bit [1:0] code[5];
    bit       rec;
    bit       differ = 0;
    bit       any = 0;
    bit [4:0] item;   // AW, W, B, AR, R
    bit       rc = 0;
    bit [3:0] marks = marks_i;
    bit       f_level = (cur_mode == idl_pkg::BMODE_FC || cur_mode == idl_pkg::BMODE_FT);
    bte_item  ga;
    bte_item  gb;
    int unsigned nitems = 0;
    v = {c.rvalid, c.arvalid, c.bvalid, c.wvalid, c.awvalid};
    r = {c.rready, c.arready, c.bready, c.wready, c.awready};
    // filters: a filtered channel counts as VALID low, its marks go with it
    // the address filter first (doc/filter.rst, Bus encoder: what is removed), counted for
    // BTE_FILT_COUNT at the AW and AR handshakes it removes
    if (f_rm[BCH_AW] && c.awready) filt_removed++;
    if (f_rm[BCH_AR] && c.arready) filt_removed++;
    for (int ch = 0; ch < 5; ch++) if (f_rm[ch] && !dropped) n_rm[ch]++;
    v &= ~f_rm;
    v &= chan_en;
    if (!id_pass(c.aw.id)) v[BCH_AW] = 0;
    if (!id_pass(c.bid)) v[BCH_B] = 0;
    if (!id_pass(c.ar.id)) v[BCH_AR] = 0;
    if (!id_pass(c.rid)) v[BCH_R] = 0;
    if (!(v[BCH_AW] && r[BCH_AW])) marks[0] = 0;
    if (!(v[BCH_AR] && r[BCH_AR])) marks[1] = 0;
    if (!(v[BCH_B] && r[BCH_B])) marks[2] = 0;
    if (!(v[BCH_R] && r[BCH_R])) marks[3] = 0;
    for (int ch = 0; ch < 5; ch++) begin
      if (f_level) code[ch] = {v[ch], r[ch]};
      else code[ch] = v[ch] ? {1'b1, r[ch]} : 2'b00;
      if (code[ch] != prev[ch]) differ = 1;
    end
    case (cur_mode)
      idl_pkg::BMODE_FC: begin
        rec = (v != 0) || differ;
        item = v;
      end
      idl_pkg::BMODE_FT: begin
        rec = ((v & r) != 0) || differ;
        item = v;
      end
      idl_pkg::BMODE_BC: begin
        rec = (v != 0);
        item = v & r;
      end
      idl_pkg::BMODE_BT: begin
        rec = ((v & r) != 0) || differ;
        item = v & r;
      end
      default: begin
        item = v & r;
        if (!dcap) begin
          item[BCH_W] = 0;
          item[BCH_R] = 0;
        end
        rc = v[BCH_R] && r[BCH_R] && (c.rlast || marks_i[3]);
        rec = (item != 0) || rc;
      end
    endcase
    for (int ch = 0; ch < 5; ch++) prev[ch] = code[ch];
    if (!rec) begin
      if (time_cnt < TIME_MAX) time_cnt++;
      return;
    end
    ga = new_item(bte_item::BI_GROUP, e);
    gb = new_item(bte_item::BI_GROUP, e);
    gb.group_b = 1;
    if (time_cnt > 0) begin
      if (time_cnt <= TIME_SHORT_MAX) ga.bytes.push_back({2'b00, 6'(time_cnt)});
      else begin
        ga.bytes.push_back({2'b01, time_cnt[5:0]});
        ga.bytes.push_back(8'(time_cnt >> 6));
        ga.bytes.push_back(8'(time_cnt >> 14));
        ga.bytes.push_back(8'(time_cnt >> 22));
      end
      nitems++;
    end
    time_cnt = 0;
    if (cur_mode == idl_pkg::BMODE_MT) begin
      ga.bytes.push_back(
        {2'b10, item[BCH_AW], item[BCH_W], item[BCH_B], item[BCH_AR], item[BCH_R], rc});
      ga.bytes.push_back({4'b0000, marks});
    end else begin
      ga.bytes.push_back({2'b10, code[BCH_AW], code[BCH_W], code[BCH_B]});
      ga.bytes.push_back({code[BCH_AR], code[BCH_R], marks});
    end
    nitems++;
    if (item[BCH_AW]) addr_item(ga.bytes, 0, c.aw);
    if (item[BCH_W]) w_item(ga.bytes, 64'(c.wdata), c.wstrb, c.wlast);
    if (item[BCH_B]) begin
      ga.bytes.push_back({6'd0, c.bresp});
      ga.bytes.push_back(c.bid);
    end
    if (item[BCH_AR]) addr_item(gb.bytes, 1, c.ar);
    if (item[BCH_R]) r_item(gb.bytes, 64'(c.rdata), c.rresp, c.rlast, c.rid);
    if (rc) begin
      gb.bytes.push_back({6'd0, rc_resp});
      gb.bytes.push_back(c.rid);
    end
    nitems += $countones(item) + int'(rc);
    // XMARK with the data-ahead field of a kept AW handshake (written only with f 1)
    if (filt_on() && v[BCH_AW] && r[BCH_AW]) begin
      if (!dropped) n_ww[f_ww]++;
      if (f_ww != 2'b00) begin
        gb.bytes.push_back({3'b110, f_ww, 3'b000});
        nitems++;
      end
    end
    ga.nrec = nitems;
    n_rec_cycles++;
    if (marks[0]) n_untracked[WR]++;
    if (marks[1]) n_untracked[RD]++;
    if (marks[2]) n_orphan[WR]++;
    if (marks[3]) n_orphan[RD]++;
    if (dropped) begin
      drop_count += nitems;
      n_drop_cycles++;
      return;
    end
    // One group when both fit GROUP_BYTES together, else group A and group B (doc/bte.rst,
    // Buffer writer and entry buffer).
    if (gb.bytes.size() > 0 && ga.bytes.size() + gb.bytes.size() <= GROUP_BYTES) begin
      foreach (gb.bytes[i]) ga.bytes.push_back(gb.bytes[i]);
      gb.bytes.delete();
    end
    exp_q.push_back(ga);
    if (gb.bytes.size() > 0) exp_q.push_back(gb);
  endfunction

  // Next expected item, encoding cycles as needed; null when the inputs are not there yet.
  protected function bte_item peek();
    int guard = 0;
    while (exp_q.size() == 0) begin
      if (!step_e0()) return null;
      guard++;
      if (guard > 10_000_000) return null;
    end
    return exp_q[0];
  endfunction

  // Encodes every cycle before e (the caller knows they are all in): what remains expected.
  function int unsigned outstanding(longint e);
    while (next_e < e) if (!step_e0()) break;
    return exp_q.size();
  endfunction

  function string dump(int n = 6);
    string s = "";
    for (int i = 0; i < n && i < exp_q.size(); i++) s = {s, "  ", exp_q[i].str(), "\n"};
    return s;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Message checker
  // ---------------------------------------------------------------------------------------
  protected function string msg_str(bte_msg_t m);
    string s = $sformatf(
      "type %0h, %0d bytes, ts %0h, flush %0b:", m.mtype, m.nbytes, m.ts, m.flush
    );
    for (int i = 0; i < int'(m.nbytes) && i < 32; i++) s = {s, $sformatf(" %02h", m.payload[i])};
    return s;
  endfunction

  protected function bit take(bte_item::kind_e k, bte_msg_t m, output bte_item it);
    it = peek();
    if (it == null) begin
      error($sformatf(
            "message ahead of the model's inputs (model at cycle %0d): %s", next_e, msg_str(m)));
      return 0;
    end
    if (it.kind != k) begin
      error($sformatf("message %s, expected %s\n%s", msg_str(m), it.str(), dump()));
      return 0;
    end
    void'(exp_q.pop_front());
    last_taken_e = it.cycle;
    return 1;
  endfunction

  // The overflow's restart is the SYNC message m: drop the cycles before it.
  protected function void settle_overflow(bte_msg_t m);
    longint s;
    if (restart_e < 0) begin
      if (!ts_cycle.exists(m.ts)) begin
        error($sformatf("SYNC after OVERFLOW at unknown timestamp %0h", m.ts));
        return;
      end
      s = ts_cycle[m.ts];
    end else begin
      s = restart_e;
    end
    drop_count = 0;
    // items already encoded and not taken belong to dropped cycles: whole cycles only
    if (exp_q.size() > 0 && exp_q[0].cycle == last_taken_e)
      error($sformatf("cycle %0d dropped after part of it was written", last_taken_e));
    while (exp_q.size() > 0) begin
      bte_item it = exp_q.pop_front();
      if (it.cycle >= s) begin
        error($sformatf("overflow restart at %0d after cycles encoded up to %0d", s, it.cycle));
        break;
      end
      if (it.kind == bte_item::BI_GROUP && !it.group_b) drop_count += it.nrec;
      if (it.kind == bte_item::BI_FLUSH || (it.kind == bte_item::BI_SYNC && it.flush))
        kept_flush = 1;
      n_drop_cycles += (it.kind == bte_item::BI_GROUP && !it.group_b);
    end
    if (s < next_e) begin
      error($sformatf("overflow restart at %0d, model already at %0d", s, next_e));
      return;
    end
    while (next_e < s)
    if (!step_e0(1)) begin
      error("inputs missing while dropping cycles");
      return;
    end
    restart_e = s;
    begin
      bte_item it;
      int unsigned cnt = (drop_count > OVF_MAX) ? OVF_MAX : drop_count;
      if (!take(bte_item::BI_OVF, ovf_msg, it)) return;
      if (ovf_msg.payload[0] != cnt[7:0] || ovf_msg.payload[1] != cnt[15:8])
        error($sformatf(
              "OVERFLOW count %0d, expected %0d (restart at %0d)",
              {
                ovf_msg.payload[1], ovf_msg.payload[0]
              },
              cnt,
              s
              ));
      if (ovf_msg.ts != it.ts)
        error($sformatf("OVERFLOW timestamp %0h, expected %0h", ovf_msg.ts, it.ts));
      if (ovf_msg.flush) error("OVERFLOW flagged flush while a SYNC follows");
    end
    n_ovf++;
    restart_e = -1;
  endfunction

  // Checks one message the encoder handed its packetizer; returns 0 on a mismatch.
  function bit check_msg(bte_msg_t m);
    bte_item it;
    int unsigned errs = n_err;
    n_msgs++;
    if (verbose) $display("bte_model %s: message %s", name, msg_str(m));
    if (have_ovf && m.mtype != idl_pkg::PKT_SYNC) error("PKT_OVERFLOW not followed by PKT_SYNC");
    case (m.mtype)
      idl_pkg::PKT_OVERFLOW: begin
        if (m.nbytes != 2) error($sformatf("OVERFLOW of %0d bytes", m.nbytes));
        have_ovf = 1;
        ovf_msg = m;
        last_bus = 0;
        return n_err == errs;
      end
      idl_pkg::PKT_SYNC: begin
        if (have_ovf) begin
          have_ovf = 0;
          settle_overflow(m);
        end
        if (take(bte_item::BI_SYNC, m, it)) begin
          if (m.nbytes != 1 || m.payload[0] != {4'd0, it.filt, it.mode})
            error($sformatf("SYNC %s, expected %s", msg_str(m), it.str()));
          if (m.flush != it.flush)
            error($sformatf("SYNC flush flag %0b, expected %0b", m.flush, it.flush));
          if (m.ts != it.ts) error($sformatf("SYNC timestamp %0h, expected %0h", m.ts, it.ts));
          n_sync++;
          if (it.flush) n_flush++;
        end
        last_bus = 0;
      end
      idl_pkg::PKT_MODE: begin
        if (take(bte_item::BI_MODE, m, it)) begin
          if (m.nbytes != 1 || m.payload[0] != {it.forced, 4'd0, it.mode})
            error($sformatf("MODE %s, expected %s", msg_str(m), it.str()));
          if (m.ts != it.ts) error($sformatf("MODE timestamp %0h, expected %0h", m.ts, it.ts));
          if (m.flush) error("MODE flagged flush");
          n_mode++;
          if (it.forced) n_forced++;
        end
        last_bus = 0;
      end
      idl_pkg::PKT_BUS: begin
        int unsigned pos = 0;
        bit first = 1;
        while (pos < m.nbytes) begin
          if (!take(bte_item::BI_GROUP, m, it)) break;
          if (first) begin
            if (m.ts != it.ts)
              error($sformatf(
                    "PKT_BUS timestamp %0h, expected %0h (cycle %0d)", m.ts, it.ts, it.cycle));
            if (last_bus && last_nbytes + it.bytes.size() <= 32 &&
                it.cycle - last_group_e + IDLE_SLACK < idle_close)
              error($sformatf(
                    {
                      "PKT_BUS message closed at %0d bytes while the next group ",
                      "(%0d bytes, %0d cycles later) fits"
                    },
                    last_nbytes,
                    it.bytes.size(),
                    it.cycle - last_group_e
                    ));
            else if (last_bus && last_nbytes + it.bytes.size() <= 32) n_idle_close++;
            first = 0;
          end
          foreach (it.bytes[i]) begin
            if (pos + i >= m.nbytes || m.payload[pos+i] != it.bytes[i]) begin
              error($sformatf(
                    "PKT_BUS %s\n  differs from %s at byte %0d\n%s",
                    msg_str(
                      m
                    ),
                    it.str(),
                    pos + i,
                    dump()
                    ));
              break;
            end
          end
          pos += it.bytes.size();
          last_group_e = it.cycle;
          n_groups++;
          if (n_err != errs) break;
        end
        if (m.nbytes == 0) begin
          if (!m.flush) error("PKT_BUS message with no payload and no flush");
          else if (take(bte_item::BI_FLUSH, m, it)) begin
            if (m.ts != it.ts)
              error($sformatf("marker-only timestamp %0h, expected %0h", m.ts, it.ts));
            n_flush++;
          end
          last_bus = 0;
        end else begin
          if (m.flush) begin
            if (take(bte_item::BI_FLUSH, m, it)) n_flush++;
          end
          last_bus = !m.flush;
          last_nbytes = m.nbytes;
        end
      end
      default: error($sformatf("message type %0h is not a bus source type", m.mtype));
    endcase
    return n_err == errs;
  endfunction
endclass
