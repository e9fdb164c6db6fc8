// bus_decoder: rebuilds one bus source's tap cycles and AXI transactions from its packets,
// following doc/stream.rst (Bus records, Bus messages, Decoding bus records) only; written
// from the specification, independent of the RTL and of the unit bench's model.
// Packets before the first PKT_SYNC are ignored. Each PKT_SYNC or PKT_MODE starts an
// alignment segment (mark): its cycle is position 0, TIME records advance the position over
// unrecorded cycles, each CYC record is one recorded cycle with its codes (F and B levels) or
// item presence bits (BMODE_MT), marks and items. A PKT_OVERFLOW ends a transaction segment:
// the decoder drops its open transactions and waits for the SYNC after it; completions of
// transactions it never saw open are kept as partial completions (id and response only).
// Transactions: an AW or AR transfer opens one; W beats go to writes in AW order (data may
// come first); B completes the oldest open write of its ID; R beats go to the oldest open
// read of their ID, RLAST (or the RC item in BMODE_MT) completes it. After a restart, a B
// whose ID's oldest open write has had some data beats but not its last one, while the mode
// records W, belongs to a write opened before the restart (AXI4 gives a write response only
// after the write's last data beat): it is kept as a partial completion, and the open write
// keeps its place in the write-data order. A B or R never belongs to a transaction whose
// address item is in its own cycle (AXI4: a response follows its address handshake;
// doc/axi_tracker.rst, Pipeline and event timing): after a restart such a response is an
// earlier transaction's, opened before the restart. Every rule violation of the format is
// returned as an error string ("" when clean). dcap says whether data capture
// (BTE_CTRL.DCAP) was on for the capture: it decides whether a data item with no magnitude
// carries the reference value or no data.
// XMARK (doc/stream.rst, Bus records): an optional record 1100_0pqe after a cycle's last item
// (in the same message or, when the cycle's groups fell in two messages, at the start of the
// next PKT_BUS), so a cycle's items are tracked only once the record after them is known. A
// B or R marked pre-enable (p, q) completes and changes no open transaction (like an orphan,
// not an error); a B marked write early (e) completes the oldest open write of its ID as any
// B does, also after a restart, and that write keeps its place in the write-data order until
// its WLAST.
// Filters (doc/filter.rst, Stream changes): the SYNC byte is 0000_fooo; with f set the XMARK
// is 110w_wpqe with ww the data-ahead field of the cycle's AW, and the decoding changes: an AW
// or AR marked untracked opens no transaction; an AW with ww = 10 or 11 opens a write that
// takes no W item (it completes with its B); with ww = 01 its first beats are missing (kept
// in txn_wpart: the beats are not all of the driven ones); no W item comes before the AW item
// it belongs to, and a B or R always belongs to an open transaction (no orphan, no pre-enable
// response, no partial completion after a restart): any other is an error.
class bus_decoder;
  // Channels and items
  localparam int unsigned CH_AW = 0;
  localparam int unsigned CH_W = 1;
  localparam int unsigned CH_B = 2;
  localparam int unsigned CH_AR = 3;
  localparam int unsigned CH_R = 4;
  localparam int unsigned CH_RC = 5;
  // Record kinds for coverage
  localparam int REC_TIME_S = 0;
  localparam int REC_TIME_L = 1;
  localparam int REC_CYC = 2;
  localparam int REC_ITEM0 = 3;  // + channel (AW .. RC)
  localparam int REC_HIT = 9;  // address item, dictionary hit
  localparam int REC_MISS = 10;  // address item, dictionary miss
  // Marks (CYC byte 1 [3:0])
  localparam int unsigned MK_WR_UNTRK = 0;
  localparam int unsigned MK_RD_UNTRK = 1;
  localparam int unsigned MK_WR_ORPHAN = 2;
  localparam int unsigned MK_RD_ORPHAN = 3;
  // XMARK bits (doc/stream.rst, Record encodings)
  localparam int unsigned XM_WR_EARLY = 0;
  localparam int unsigned XM_WR_PREEN = 1;
  localparam int unsigned XM_RD_PREEN = 2;
  // Modes (idl_pkg::bmode_e)
  localparam int unsigned M_OFF = 0;
  localparam int unsigned M_FC = 1;
  localparam int unsigned M_FT = 2;
  localparam int unsigned M_BC = 3;
  localparam int unsigned M_BT = 4;
  localparam int unsigned M_MT = 5;
  localparam longint unsigned ADDR_MASK = (64'd1 << idl_pkg::AXI_ADDR_W) - 1;

  // One recorded cycle
  typedef struct {
    int          mark;     // alignment segment (index into marks)
    int          tseg;     // transaction segment (counts OVERFLOWs)
    longint      pos;      // cycle position, 0 = the mark's cycle
    int          mode;
    bit [1:0]    code[5];  // F and B levels: AW, W, B, AR, R
    bit [5:0]    pres;     // BMODE_MT: aw, w, b, ar, r, rc (bit 5 .. bit 0)
    bit [3:0]    marks;
    bit [2:0]    xmarks;   // XMARK {read pre-enable, write pre-enable, write early}
    bit [1:0]    ww;       // XMARK data-ahead field (SYNC flag f only)
    int          item0;    // index of its first item
    int          nitems;
    bit          has_ts;   // first record of its packet: ts is this cycle's
    logic [47:0] ts;
  } dcyc_t;

  // One item of a recorded cycle
  typedef struct {
    int                ch;
    bit                xfer;     // a transfer: code 11, or any BMODE_MT item
    bit                hit;      // AW, AR: dictionary hit
    idl_pkg::axi_txn_t a;        // AW, AR: tuple and address
    bit                has_data;
    logic [63:0]       data;
    logic [7:0]        strb;
    bit                last;
    logic [1:0]        resp;
    logic [7:0]        id;
  } ditem_t;

  // One PKT_SYNC or PKT_MODE
  typedef struct {
    bit          is_sync;
    int          mode;
    bit          forced;
    bit          after_ovf;  // the SYNC that restarts after an OVERFLOW
    logic [47:0] ts;
    int          first_cyc;  // index of its first recorded cycle, -1 for none
    int          from_mode;  // PKT_MODE: the mode before it
  } dmark_t;

  int unsigned tap;
  int unsigned dict_entries;
  bit          dcap;

  // Output
  dcyc_t       cycs[$];
  ditem_t      items[$];
  dmark_t      marks[$];
  axi_txn_rec  txns[$];         // completed transactions, in completion order
  int          txn_tseg[$];     // their transaction segment
  bit          txn_partial[$];  // completion of a transaction not seen open (after a restart)
  bit          txn_untrk[$];    // its address transfer carried the untracked mark
  int          txn_amode[$];    // mode of its address item (-1: partial)
  int          txn_dmode[$];    // mode of its first data item (-1: none)
  bit          txn_dmixed[$];   // its data items came in more than one alignment segment
  int          txn_ndata[$];    // data items (beats) rebuilt
  int unsigned n_orphan[2];     // orphan responses rebuilt: [0] read beats, [1] writes
  int unsigned n_preen[2];      // pre-enable responses rebuilt: [0] read beats, [1] writes
  int unsigned n_early;         // write responses marked early
  int unsigned n_xmark;         // XMARK records
  bit          txn_early[$];    // its B carried the write-early mark
  bit          txn_wpart[$];    // write with XMARK ww 01: its first beats are not traced
  bit          filt;            // SYNC flag f of the stream in force
  int unsigned n_ww[4];         // AW items by data-ahead field (f set)
  int unsigned n_filt_syncs;    // SYNC packets with f set
  int unsigned n_overflow;
  int unsigned n_owed;          // B after a restart while its ID's oldest open write owed data
  int unsigned dropped;
  int unsigned n_ignored;       // packets before the first SYNC or after a disable
  int unsigned n_prohibited;    // PKT_PROHIBITED packets
  int unsigned n_pre;           // PKT_BUS, PKT_OVERFLOW or PKT_MODE before the first SYNC
  int unsigned n_bus_pkts;
  int unsigned n_records;
  int unsigned n_rec_kind[4];   // TIME short, TIME long, CYC, items
  int          cov_kind[$];     // per record, for coverage: REC_* kind
  int          cov_mode[$];     // and the mode it was decoded in
  int          ovf_mode[$];     // mode in force at each OVERFLOW
  bit          txn_fsplit[$];   // its data items span only forced PKT_MODE marks
  int          txn_cyc[$];      // index in cycs of the cycle of its completing item
  bit          tail_ovf;        // the data ended in an OVERFLOW gap

  // State
  protected bit          in_stream;
  protected int          mode;
  protected int          tseg;
  protected logic [39:0] dict[2][$];
  protected bit          dict_v[2][$];
  protected int unsigned widx[2];
  protected logic [63:0] ref_v[4];  // AWADDR, ARADDR, WDATA, RDATA
  protected longint      next_pos;
  protected dcyc_t       cur;          // cycle whose items are being read
  protected bit          held;         // cur is complete; an XMARK may still follow it
  protected int          trk_q[$];     // its transfer items (indices into items) to track
  protected bit          cur_early;    // the B being tracked carries the write-early mark
  protected int          pend[$];      // its items still to come (channels), possibly in the
                                       // next PKT_BUS message: a record never spans two
                                       // messages, but a cycle's records may
  protected axi_txn_rec  wr_open[$];   // open writes, AW order
  protected axi_txn_rec  w_wait[$];    // writes whose data burst has not ended, AW order
  protected axi_txn_rec  w_early[$];   // data bursts before their AW (beats in a record)
  protected bit          w_early_done[$];
  protected axi_txn_rec  rd_open[$];
  protected int          rec_mark[axi_txn_rec];  // alignment segment of its first data item
  protected bit          rec_mixed[axi_txn_rec];
  protected bit          rec_fsplit[axi_txn_rec];
  protected int          rec_dmode[axi_txn_rec];
  protected int          rec_amode[axi_txn_rec];
  protected bit          rec_untrk[axi_txn_rec];
  protected bit          rec_wpart[axi_txn_rec];
  protected bit          rec_wvis[axi_txn_rec];  // open write: every W beat since its AW is
                                                 // recorded (the mode records W transfers)
  protected int          rec_acyc[axi_txn_rec];  // open transaction: index in cycs of the
                                                 // cycle of its address item

  function new(int unsigned tap, int unsigned dict_entries);
    this.tap = tap;
    this.dict_entries = dict_entries;
    dcap = 0;
  endfunction

  function string mode_name(int m);
    case (m)
      M_OFF: return "OFF";
      M_FC: return "FC";
      M_FT: return "FT";
      M_BC: return "BC";
      M_BT: return "BT";
      M_MT: return "MT";
      default: return $sformatf("mode%0d", m);
    endcase
  endfunction

  protected function void clear_state();
    for (int d = 0; d < 2; d++) begin
      dict[d].delete();
      dict_v[d].delete();
      for (int unsigned e = 0; e < dict_entries; e++) begin
        dict[d].push_back('0);
        dict_v[d].push_back(0);
      end
      widx[d] = 0;
    end
    foreach (ref_v[f]) ref_v[f] = '0;
  endfunction

  protected function void drop_open();
    wr_open.delete();
    w_wait.delete();
    w_early.delete();
    w_early_done.delete();
    rd_open.delete();
  endfunction

  function void clear();
    cycs.delete();
    items.delete();
    marks.delete();
    txns.delete();
    txn_tseg.delete();
    txn_partial.delete();
    txn_untrk.delete();
    txn_amode.delete();
    txn_dmode.delete();
    txn_dmixed.delete();
    txn_fsplit.delete();
    txn_cyc.delete();
    cov_kind.delete();
    cov_mode.delete();
    ovf_mode.delete();
    txn_ndata.delete();
    txn_early.delete();
    txn_wpart.delete();
    rec_wpart.delete();
    filt = 0;
    n_ww = '{0, 0, 0, 0};
    n_filt_syncs = 0;
    n_orphan   = '{0, 0};
    n_preen    = '{0, 0};
    n_early    = 0;
    n_xmark    = 0;
    held       = 0;
    trk_q.delete();
    n_overflow = 0;
    n_prohibited = 0;
    n_owed     = 0;
    dropped    = 0;
    n_ignored  = 0;
    n_pre      = 0;
    n_bus_pkts = 0;
    n_records  = 0;
    n_rec_kind = '{0, 0, 0, 0};
    tail_ovf   = 0;
    in_stream  = 0;
    mode       = M_OFF;
    tseg       = 0;
    next_pos   = 0;
    cur.mark   = -1;
    pend.delete();
    drop_open();
    rec_mark.delete();
    rec_mixed.delete();
    rec_fsplit.delete();
    rec_dmode.delete();
    rec_amode.delete();
    rec_untrk.delete();
    rec_wvis.delete();
    rec_acyc.delete();
    clear_state();
  endfunction

  protected function bit f_level(int m);
    return m == M_FC || m == M_FT;
  endfunction

  // Applies a signed difference to reference f (width w bits).
  protected function logic [63:0] apply_diff(int f, bit s, logic [63:0] mag, int w);
    logic [63:0] x;
    x = s ? ref_v[f] - mag : ref_v[f] + mag;
    if (w < 64) x &= (64'd1 << w) - 1;
    ref_v[f] = x;
    return x;
  endfunction

  protected function string get_mag(const ref byte unsigned pl[$], inout int p, input int n,
                                    output logic [63:0] mag);
    mag = '0;
    if (p + n > pl.size()) return "magnitude bytes cut by the end of the message";
    for (int k = 0; k < n; k++) mag[8*k+:8] = pl[p+k];
    p += n;
    if (n != 0 && mag[8*(n-1)+:8] == 0)
      return $sformatf("magnitude of %0d bytes with top byte 0", n);
    return "";
  endfunction

  // Address item of channel ch (AW or AR) at pl[p].
  protected function string parse_addr(const ref byte unsigned pl[$], inout int p, input int ch,
                                       inout ditem_t it);
    byte unsigned b0;
    byte unsigned b1;
    int d;
    int n;
    logic [39:0] tup;
    logic [63:0] mag;
    string e;
    d = (ch == CH_AW) ? 0 : 1;
    if (p + 2 > pl.size()) return "address item cut by the end of the message";
    b0 = pl[p];
    b1 = pl[p+1];
    p += 2;
    if ((b0 & 8'h70) != 0) return $sformatf("address item byte 0 %02h: bits 6:4 not 0", b0);
    if ((b1 & 8'h78) != 0) return $sformatf("address item byte 1 %02h: bits 6:3 not 0", b1);
    n = b1 & 7;
    if (n > 5) return $sformatf("address difference of %0d bytes", n);
    it.hit = b0[7];
    if (b0[7]) begin
      int idx;
      idx = b0 & 8'h0F;
      if (idx >= int'(dict_entries) || !dict_v[d][idx])
        return $sformatf("dictionary hit on entry %0d, which is not valid", idx);
      tup = dict[d][idx];
    end else begin
      if ((b0 & 8'h0F) != 0) return $sformatf("dictionary miss with index %0d", b0 & 8'h0F);
      if (p + 5 > pl.size()) return "control tuple cut by the end of the message";
      for (int k = 0; k < 5; k++) tup[8*k+:8] = pl[p+k];
      p += 5;
      if (tup[39:33] != 0) return $sformatf("control tuple %010h: bits 39:33 not 0", tup);
      for (int unsigned k = 0; k < dict_entries; k++)
      if (dict_v[d][k] && dict[d][k] == tup)
        return $sformatf("dictionary miss on a tuple held in entry %0d", k);
      dict[d][widx[d]] = tup;
      dict_v[d][widx[d]] = 1;
      widx[d] = (widx[d] + 1) % dict_entries;
    end
    e = get_mag(pl, p, n, mag);
    if (e != "") return e;
    if (b1[7] && n == 0) return "negative address difference of 0 bytes";
    it.a.id    = tup[7:0];
    it.a.len   = tup[15:8];
    it.a.size  = tup[18:16];
    it.a.burst = tup[20:19];
    it.a.lock  = tup[21];
    it.a.cache = tup[25:22];
    it.a.prot  = tup[28:26];
    it.a.qos   = tup[32:29];
    it.a.addr  = apply_diff(d, b1[7], mag, idl_pkg::AXI_ADDR_W);
    it.id      = tup[7:0];
    return "";
  endfunction

  // W or R item at pl[p].
  protected function string parse_data(const ref byte unsigned pl[$], inout int p, input int ch,
                                       inout ditem_t it);
    byte unsigned b0;
    int n;
    int f;
    logic [63:0] mag;
    string e;
    f = (ch == CH_W) ? 2 : 3;
    if (p + ((ch == CH_R) ? 2 : 1) > pl.size()) return "data item cut by the end of the message";
    b0 = pl[p];
    p++;
    n = b0 & 8'h0F;
    if (n > 8) return $sformatf("data difference of %0d bytes", n);
    if (!dcap && n != 0) return $sformatf("data difference of %0d bytes with data capture off", n);
    it.last = b0[6];
    it.strb = 8'hFF;
    if (ch == CH_W) begin
      if (b0[4]) return $sformatf("W item byte 0 %02h: bit 4 not 0", b0);
      if (b0[5]) begin
        if (p + 1 > pl.size()) return "W strobe byte cut by the end of the message";
        it.strb = pl[p];
        p++;
        if (it.strb == 8'hFF) return "W item with a strobe byte of FF";
      end
    end else begin
      it.resp = b0[5:4];
      it.id   = pl[p];
      p++;
    end
    e = get_mag(pl, p, n, mag);
    if (e != "") return e;
    if (b0[7] && n == 0) return "negative data difference of 0 bytes";
    it.has_data = dcap;
    if (dcap) it.data = apply_diff(f, b0[7], mag, 64);
    return "";
  endfunction

  // Transfer items update the open transactions (mk: the cycle's CYC marks, xm: its XMARK
  // bits). Returns "" or an error.
  protected function string track(ditem_t it, bit [3:0] mk, bit [2:0] xm, int mark);
    axi_txn_rec t;
    if (filt) return track_f(it, mk, xm, mark);
    case (it.ch)
      CH_AW, CH_AR: begin
        t = new();
        t.dir   = (it.ch == CH_AW) ? axi_txn_rec::WR : axi_txn_rec::RD;
        t.id    = it.a.id;
        t.addr  = it.a.addr;
        t.len   = it.a.len;
        t.size  = it.a.size;
        t.burst = it.a.burst;
        t.lock  = it.a.lock;
        t.cache = it.a.cache;
        t.prot  = it.a.prot;
        t.qos   = it.a.qos;
        rec_amode[t] = mode;
        rec_acyc[t]  = cycs.size();  // the cycle being tracked is appended after its items
        rec_untrk[t] = (it.ch == CH_AW) ? mk[MK_WR_UNTRK] : mk[MK_RD_UNTRK];
        if (it.ch == CH_AW) rec_wvis[t] = w_recorded(mode);
        if (it.ch == CH_AR) begin
          rd_open.push_back(t);
        end else begin
          wr_open.push_back(t);
          if (w_early.size() != 0) begin
            // The oldest burst that came before its address is this write's.
            axi_txn_rec e;
            bit done;
            e = w_early.pop_front();
            done = w_early_done.pop_front();
            t.data = e.data;
            t.strb = e.strb;
            t.beat_last = e.beat_last;
            if (rec_mark.exists(e)) begin
              rec_mark[t] = rec_mark[e];
              rec_mixed[t] = rec_mixed[e];
              rec_fsplit[t] = rec_fsplit[e];
            end
            if (rec_dmode.exists(e)) rec_dmode[t] = rec_dmode[e];
            if (!done) w_wait.push_front(t);
          end else begin
            w_wait.push_back(t);
          end
        end
      end
      CH_W: begin
        if (w_wait.size() != 0) begin
          t = w_wait[0];
        end else begin
          if (w_early.size() == 0 || w_early_done[w_early.size()-1]) begin
            t = new();
            w_early.push_back(t);
            w_early_done.push_back(0);
          end
          t = w_early[w_early.size()-1];
        end
        t.data.push_back(it.data);
        t.strb.push_back(it.strb);
        t.beat_last.push_back(it.last);
        note_data(t, mark);
        if (it.last) begin
          if (w_wait.size() != 0 && w_wait[0] == t) void'(w_wait.pop_front());
          else w_early_done[w_early_done.size()-1] = 1;
        end
      end
      CH_B: begin
        int k;
        k = -1;
        // The oldest open write of the ID whose AW came before this cycle: a B in the cycle of
        // an AW of its ID answers an earlier write (after a restart, one the decoder never saw).
        foreach (wr_open[i])
        if (k < 0 && wr_open[i].id == it.id && rec_acyc[wr_open[i]] != cycs.size()) k = i;
        if (xm[XM_WR_PREEN]) begin
          n_preen[1]++;
          return "";
        end
        if (mk[MK_WR_ORPHAN]) begin
          n_orphan[1]++;
          return "";
        end
        if (k < 0) begin
          if (tseg == 0) return $sformatf("B id %02h with no open write and no orphan mark", it.id);
          t = new();
          t.dir = axi_txn_rec::WR;
          t.id  = it.id;
          t.resp = it.resp;
          finish(t, 1);
          return "";
        end
        t = wr_open[k];
        // After a restart the oldest open write of this ID may be owed data beats: then the
        // response is that of an earlier write of the same ID opened before the restart.
        // Completing the open write here would take it out of the write-data order and shift
        // the data of every later write onto the wrong address.
        if (xm[XM_WR_EARLY]) begin
          // Early: this write's own response; its remaining beats still follow in order.
          n_early++;
          wr_open.delete(k);
          t.resp = it.resp;
          cur_early = 1;
          finish(t, 0);
          cur_early = 0;
          return "";
        end
        if (tseg > 0 && owes_data(t)) begin
          n_owed++;
          t = new();
          t.dir  = axi_txn_rec::WR;
          t.id   = it.id;
          t.resp = it.resp;
          finish(t, 1);
          return "";
        end
        wr_open.delete(k);
        foreach (w_wait[i])
        if (w_wait[i] == t) begin
          w_wait.delete(i);
          break;
        end
        t.resp = it.resp;
        finish(t, 0);
      end
      CH_R, CH_RC: begin
        int k;
        k = -1;
        foreach (rd_open[i])
        if (k < 0 && rd_open[i].id == it.id && rec_acyc[rd_open[i]] != cycs.size()) k = i;
        if (xm[XM_RD_PREEN]) begin
          if (it.ch == CH_RC || mode != M_MT) n_preen[0]++;
          return "";
        end
        if (mk[MK_RD_ORPHAN]) begin
          if (it.ch == CH_RC || mode != M_MT) n_orphan[0]++;
          return "";
        end
        if (k < 0) begin
          if (tseg == 0) return $sformatf("R id %02h with no open read and no orphan mark", it.id);
          if (it.ch == CH_RC || (it.last && mode != M_MT)) begin
            t = new();
            t.dir = axi_txn_rec::RD;
            t.id  = it.id;
            t.resp = it.resp;
            finish(t, 1);
          end
          return "";
        end
        t = rd_open[k];
        if (it.ch == CH_R) begin
          t.data.push_back(it.data);
          t.beat_resp.push_back(it.resp);
          t.beat_last.push_back(it.last);
          note_data(t, mark);
        end
        if (it.ch == CH_RC || (it.last && mode != M_MT)) begin
          rd_open.delete(k);
          if (it.ch == CH_RC) t.resp = it.resp;
          else t.resp = t.burst_resp();
          finish(t, 0);
        end
      end
      default: ;
    endcase
    return "";
  endfunction

  // track with the SYNC flag f set (see the header).
  protected function string track_f(ditem_t it, bit [3:0] mk, bit [2:0] xm, int mark);
    axi_txn_rec t;
    int k;
    case (it.ch)
      CH_AW, CH_AR: begin
        bit untrk;
        untrk = (it.ch == CH_AW) ? mk[MK_WR_UNTRK] : mk[MK_RD_UNTRK];
        if (it.ch == CH_AW) n_ww[cur.ww]++;
        if (untrk) return "";
        t = new();
        t.dir   = (it.ch == CH_AW) ? axi_txn_rec::WR : axi_txn_rec::RD;
        t.id    = it.a.id;
        t.addr  = it.a.addr;
        t.len   = it.a.len;
        t.size  = it.a.size;
        t.burst = it.a.burst;
        t.lock  = it.a.lock;
        t.cache = it.a.cache;
        t.prot  = it.a.prot;
        t.qos   = it.a.qos;
        rec_amode[t] = mode;
        rec_untrk[t] = 0;
        if (it.ch == CH_AR) rd_open.push_back(t);
        else begin
          wr_open.push_back(t);
          rec_wpart[t] = (cur.ww == 2'b01);
          if (cur.ww[1] == 1'b0) w_wait.push_back(t);
        end
      end
      CH_W: begin
        if (w_wait.size() == 0)
          return "W item with no write owing data before it (SYNC flag f: no data ahead)";
        t = w_wait[0];
        t.data.push_back(it.data);
        t.strb.push_back(it.strb);
        t.beat_last.push_back(it.last);
        note_data(t, mark);
        if (it.last) void'(w_wait.pop_front());
      end
      CH_B: begin
        if (xm[XM_WR_PREEN] || mk[MK_WR_ORPHAN])
          return $sformatf("B id %02h pre-enable or orphan with the SYNC flag f set", it.id);
        k = -1;
        foreach (wr_open[i]) if (k < 0 && wr_open[i].id == it.id) k = i;
        if (k < 0) return $sformatf("B id %02h with no open write (SYNC flag f set)", it.id);
        t = wr_open[k];
        wr_open.delete(k);
        t.resp = it.resp;
        if (xm[XM_WR_EARLY]) begin
          // its remaining beats keep their place in the write-data order
          n_early++;
          cur_early = 1;
          finish(t, 0);
          cur_early = 0;
          return "";
        end
        foreach (w_wait[i])
        if (w_wait[i] == t) begin
          w_wait.delete(i);
          break;
        end
        finish(t, 0);
      end
      CH_R, CH_RC: begin
        if (xm[XM_RD_PREEN] || mk[MK_RD_ORPHAN])
          return $sformatf("R id %02h pre-enable or orphan with the SYNC flag f set", it.id);
        k = -1;
        foreach (rd_open[i]) if (k < 0 && rd_open[i].id == it.id) k = i;
        if (k < 0) return $sformatf("R id %02h with no open read (SYNC flag f set)", it.id);
        t = rd_open[k];
        if (it.ch == CH_R) begin
          t.data.push_back(it.data);
          t.beat_resp.push_back(it.resp);
          t.beat_last.push_back(it.last);
          note_data(t, mark);
        end
        if (it.ch == CH_RC || (it.last && mode != M_MT)) begin
          rd_open.delete(k);
          if (it.ch == CH_RC) t.resp = it.resp;
          else t.resp = t.burst_resp();
          finish(t, 0);
        end
      end
      default: ;
    endcase
    return "";
  endfunction

  // The mode records every W transfer (all modes but BMODE_MT without data capture).
  protected function bit w_recorded(int m);
    return m != M_MT || dcap;
  endfunction

  // Open write t has had some of its data beats but not the last one, and the mode records
  // every W transfer since its address, so its response cannot have come yet. A write with no
  // beat yet is not known to owe any: after a restart its data may have come before its
  // address, inside the gap.
  protected function bit owes_data(axi_txn_rec t);
    if (!rec_wvis.exists(t) || !rec_wvis[t] || t.beat_last.size() == 0) return 0;
    foreach (w_wait[i]) if (w_wait[i] == t) return 1;
    return 0;
  endfunction

  // A transaction's data items in more than one alignment segment: allowed across forced
  // PKT_MODE marks (a change forced at BTE_MODE_BOUND may fall inside a data burst) and across
  // the SYNC of a flush (doc/stream.rst: a flush belongs to any tap cycle and its SYNC carries
  // the mode in force; only a PKT_OVERFLOW drops the open transactions), so that the beats on
  // both sides are of one mode. A SYNC that restarts after an OVERFLOW or changes the mode, or a
  // PKT_MODE not forced (taken only at a cycle with no data burst partly delivered), splits.
  protected function void note_data(axi_txn_rec t, int mark);
    if (!rec_mark.exists(t)) begin
      rec_mark[t] = mark;
      rec_mixed[t] = 0;
      rec_fsplit[t] = 0;
      rec_dmode[t] = mode;
    end else if (rec_mark[t] != mark) begin
      for (int a = rec_mark[t] + 1; a <= mark; a++) begin
        if (marks[a].is_sync) begin
          if (marks[a].after_ovf || marks[a].mode != marks[a].from_mode) rec_mixed[t] = 1;
        end else if (!marks[a].forced) begin
          rec_mixed[t] = 1;
        end else begin
          rec_fsplit[t] = 1;
        end
      end
      rec_mark[t] = mark;
    end
  endfunction

  protected function void finish(axi_txn_rec t, bit partial);
    txns.push_back(t);
    txn_tseg.push_back(tseg);
    txn_partial.push_back(partial);
    txn_untrk.push_back(rec_untrk.exists(t) ? rec_untrk[t] : 0);
    txn_amode.push_back(rec_amode.exists(t) ? rec_amode[t] : -1);
    txn_dmode.push_back(rec_dmode.exists(t) ? rec_dmode[t] : -1);
    txn_dmixed.push_back(rec_mixed.exists(t) ? rec_mixed[t] : 0);
    txn_fsplit.push_back(rec_fsplit.exists(t) ? rec_fsplit[t] : 0);
    txn_cyc.push_back(cycs.size());  // the cycle being read is appended next
    txn_ndata.push_back(t.beat_last.size());
    txn_early.push_back(cur_early);
    txn_wpart.push_back(rec_wpart.exists(t) ? rec_wpart[t] : 0);
  endfunction

  // Item of channel ch of the current cycle at payload[p].
  protected function string parse_item(dts_pkt pk, inout int p, input int ch);
    ditem_t it;
    string e;
    it.ch = ch;
    it.xfer = (cur.mode == M_MT) || (cur.code[ch] == 2'b11);
    it.hit = 0;
    it.has_data = 0;
    it.data = '0;
    it.strb = '0;
    it.last = 0;
    it.resp = '0;
    it.id = '0;
    it.a = '0;
    case (ch)
      CH_AW, CH_AR: e = parse_addr(pk.payload, p, ch, it);
      CH_W, CH_R: e = parse_data(pk.payload, p, ch, it);
      default: begin
        if (p + 2 > pk.payload.size()) e = "B or RC item cut by the end of the message";
        else if ((pk.payload[p] & 8'hFC) != 0)
          e = $sformatf("B or RC item byte 0 %02h: bits 7:2 not 0", pk.payload[p]);
        else begin
          it.resp = pk.payload[p][1:0];
          it.id = pk.payload[p+1];
          it.last = (ch == CH_RC);
          p += 2;
          e = "";
        end
      end
    endcase
    if (e != "") return $sformatf("item of channel %0d: %s", ch, e);
    n_rec_kind[3]++;
    cov_kind.push_back(REC_ITEM0 + ch);
    cov_mode.push_back(mode);
    if (ch == CH_AW || ch == CH_AR) begin
      cov_kind.push_back(it.hit ? REC_HIT : REC_MISS);
      cov_mode.push_back(mode);
    end
    items.push_back(it);
    cur.nitems++;
    if (it.xfer) trk_q.push_back(items.size() - 1);
    return "";
  endfunction

  // The held cycle (every item read) is complete: its items are tracked with its XMARK bits
  // and it is appended to cycs.
  protected function string finalize();
    string e;
    bit has_b;
    bit has_r;
    if (!held) return "";
    has_b = 0;
    has_r = 0;
    foreach (trk_q[i]) begin
      if (items[trk_q[i]].ch == CH_B) has_b = 1;
      if (items[trk_q[i]].ch == CH_R || items[trk_q[i]].ch == CH_RC) has_r = 1;
    end
    if ((cur.xmarks[XM_WR_PREEN] || cur.xmarks[XM_WR_EARLY]) && !has_b)
      return $sformatf("XMARK %03b on a cycle with no B transfer", cur.xmarks);
    if (cur.xmarks[XM_RD_PREEN] && !has_r)
      return $sformatf("XMARK %03b on a cycle with no R transfer", cur.xmarks);
    foreach (trk_q[i]) begin
      e = track(items[trk_q[i]], cur.marks, cur.xmarks, cur.mark);
      if (e != "") return e;
    end
    trk_q.delete();
    cycs.push_back(cur);
    next_pos = cur.pos + 1;
    cur.mark = -1;
    held = 0;
    return "";
  endfunction

  // After a held cycle, at payload[p]: an XMARK record (taken), another record (the cycle had
  // none) or the end of the message (it may open the next PKT_BUS).
  protected function string try_xmark(dts_pkt pk, inout int p);
    byte unsigned b;
    if (!held || p >= pk.payload.size()) return "";
    b = pk.payload[p];
    if (b[7:6] == 2'b11) begin
      if (b[5] != 0) return $sformatf("XMARK %02h: bit 5 not 0", b);
      if (b[4:3] != 0 && !filt) return $sformatf("XMARK %02h: ww without the SYNC flag f", b);
      if (b[4:3] != 0 && cur.mode != M_MT && cur.code[CH_AW] != 2'b11)
        return $sformatf("XMARK %02h: ww on a cycle with no AW transfer", b);
      if (b[4:0] == 0) return "XMARK with no mark set";
      if (b[XM_WR_PREEN] && b[XM_WR_EARLY]) return $sformatf("XMARK %02h: q and e both set", b);
      cur.xmarks = b[2:0];
      cur.ww = b[4:3];
      p++;
      n_xmark++;
    end
    return finalize();
  endfunction

  // Reads the pending items of the current cycle; a complete cycle is appended to cycs.
  protected function string items_of_cycle(dts_pkt pk, inout int p);
    while (pend.size() != 0 && p < pk.payload.size()) begin
      string e;
      e = parse_item(pk, p, pend[0]);
      if (e != "") return e;
      void'(pend.pop_front());
    end
    if (pend.size() == 0 && cur.mark >= 0 && !held) begin
      held = 1;
      return try_xmark(pk, p);
    end
    return "";
  endfunction

  // Records of one PKT_BUS payload.
  protected function string parse_bus(dts_pkt pk);
    int p;
    bit first;
    bit have_time;
    longint tv;
    string e;
    p = 0;
    first = (pend.size() == 0);
    have_time = 0;
    e = try_xmark(pk, p);
    if (e != "") return e;
    e = items_of_cycle(pk, p);
    if (e != "") return e;
    while (p < pk.payload.size()) begin
      byte unsigned b;
      b = pk.payload[p];
      if (b[7:6] == 2'b00) begin
        if (have_time) return "two TIME records in a row";
        tv = b & 8'h3F;
        if (tv == 0) return "short TIME of 0";
        p++;
        have_time = 1;
        n_rec_kind[0]++;
        cov_kind.push_back(REC_TIME_S);
        cov_mode.push_back(mode);
        next_pos += tv;
      end else if (b[7:6] == 2'b01) begin
        if (have_time) return "two TIME records in a row";
        if (p + 4 > pk.payload.size()) return "long TIME cut by the end of the message";
        tv = longint'(b & 8'h3F) + (longint'(pk.payload[p+1]) << 6) +
            (longint'(pk.payload[p+2]) << 14) + (longint'(pk.payload[p+3]) << 22);
        if (tv < 64) return $sformatf("long TIME of %0d (below 64)", tv);
        p += 4;
        have_time = 1;
        n_rec_kind[1]++;
        cov_kind.push_back(REC_TIME_L);
        cov_mode.push_back(mode);
        next_pos += tv;
      end else if (b[7:6] == 2'b10) begin
        byte unsigned b1;
        if (p + 2 > pk.payload.size()) return "CYC cut by the end of the message";
        b1 = pk.payload[p+1];
        p += 2;
        n_rec_kind[2]++;
        cov_kind.push_back(REC_CYC);
        cov_mode.push_back(mode);
        have_time = 0;
        cur.mark   = marks.size() - 1;
        cur.tseg   = tseg;
        cur.pos    = next_pos;
        cur.mode   = mode;
        cur.marks  = b1[3:0];
        cur.xmarks = '0;
        cur.ww     = '0;
        cur.item0  = items.size();
        cur.nitems = 0;
        cur.has_ts = first;
        cur.ts     = pk.ts;
        cur.pres   = '0;
        for (int k = 0; k < 5; k++) cur.code[k] = 2'b00;
        first = 0;
        if (marks[cur.mark].first_cyc < 0) marks[cur.mark].first_cyc = cycs.size();
        pend.delete();
        if (mode == M_MT) begin
          cur.pres = b[5:0];
          if (b1[7:4] != 0) return $sformatf("MT CYC byte 1 %02h: bits 7:4 not 0", b1);
          if (cur.pres == 0) return "MT CYC with no item";
          for (int k = 0; k < 6; k++) if (cur.pres[5-k]) pend.push_back(k);
        end else begin
          cur.code[CH_AW] = b[5:4];
          cur.code[CH_W]  = b[3:2];
          cur.code[CH_B]  = b[1:0];
          cur.code[CH_AR] = b1[7:6];
          cur.code[CH_R]  = b1[5:4];
          for (int k = 0; k < 5; k++) begin
            if (!f_level(mode) && cur.code[k] == 2'b01)
              return $sformatf("bus state code 01 on channel %0d", k);
            if (f_level(mode) ? cur.code[k][1] : (cur.code[k] == 2'b11)) pend.push_back(k);
          end
        end
        e = items_of_cycle(pk, p);
        if (e != "") return e;
      end else begin
        return $sformatf("record byte %02h: XMARK with no cycle just before it", b);
      end
    end
    if (have_time) return "TIME record at the end of a message";
    n_records = n_rec_kind[0] + n_rec_kind[1] + n_rec_kind[2] + n_rec_kind[3] + n_xmark;
    return "";
  endfunction

  protected function void new_mark(bit is_sync, int m, bit forced, logic [47:0] ts);
    dmark_t mk;
    mk.is_sync   = is_sync;
    mk.mode      = m;
    mk.forced    = forced;
    mk.after_ovf = is_sync && tail_ovf;
    mk.ts        = ts;
    mk.first_cyc = -1;
    mk.from_mode = mode;
    marks.push_back(mk);
    mode     = m;
    next_pos = 0;
  endfunction

  // Decodes the packets of this bus source. Returns "" or the first violation.
  function string decode(const ref dts_pkt pkts[$]);
    clear();
    foreach (pkts[i]) begin
      dts_pkt pk;
      string  e;
      pk = pkts[i];
      if (pk.ptype != idl_pkg::PKT_BUS) begin
        e = finalize();
        if (e != "") return $sformatf("packet %0d: %s", i, e);
      end
      if (pend.size() != 0 && pk.ptype != idl_pkg::PKT_BUS)
        return $sformatf(
          "packet %0d (%s) while %0d items of a cycle are still to come",
          i,
          pk.sprint(),
          pend.size()
        );
      case (pk.ptype)
        idl_pkg::PKT_SYNC: begin
          if (pk.len != 1) return $sformatf("packet %0d: bus SYNC of %0d bytes", i, pk.len);
          if ((pk.payload[0] & 8'hF0) != 0 || (pk.payload[0] & 7) > 5)
            return $sformatf("packet %0d: bus SYNC mode byte %02h", i, pk.payload[0]);
          // A disable's SYNC with no stream open (left over from an earlier capture).
          if (!in_stream && (pk.payload[0] & 7) == M_OFF) begin
            n_ignored++;
            continue;
          end
          if (in_stream && pk.payload[0][3] != filt)
            return $sformatf("packet %0d: SYNC flag f changed inside an enable", i);
          filt = pk.payload[0][3];
          if (filt) n_filt_syncs++;
          if (tail_ovf) begin
            drop_open();
            tseg++;
          end
          clear_state();
          new_mark(1, pk.payload[0] & 7, 0, pk.ts);
          tail_ovf  = 0;
          in_stream = ((pk.payload[0] & 7) != M_OFF);
        end
        idl_pkg::PKT_MODE: begin
          if (pk.len != 1) return $sformatf("packet %0d: MODE of %0d bytes", i, pk.len);
          if ((pk.payload[0] & 8'h78) != 0 || (pk.payload[0] & 7) == 0 || (pk.payload[0] & 7) > 5)
            return $sformatf("packet %0d: MODE byte %02h", i, pk.payload[0]);
          if (!in_stream) begin
            n_ignored++;
            if (marks.size() == 0) n_pre++;
          end else begin
            if ((pk.payload[0] & 7) == mode)
              return $sformatf("packet %0d: MODE to the mode already in force", i);
            new_mark(0, pk.payload[0] & 7, pk.payload[0][7], pk.ts);
            // Into a mode that does not record W: the open writes' beats are no longer seen.
            if (!w_recorded(mode)) foreach (w_wait[w]) rec_wvis[w_wait[w]] = 0;
          end
        end
        idl_pkg::PKT_OVERFLOW: begin
          if (pk.len != 2) return $sformatf("packet %0d: OVERFLOW of %0d bytes", i, pk.len);
          if (!in_stream) begin
            // Records were dropped before this SYNC: the stream restarts there.
            n_ignored++;
            if (marks.size() == 0) n_pre++;
            tail_ovf = 1;
          end else begin
            n_overflow++;
            ovf_mode.push_back(mode);
            dropped += {pk.payload[1], pk.payload[0]};
            tail_ovf = 1;
          end
        end
        idl_pkg::PKT_BUS: begin
          if (pk.len == 0) return $sformatf("packet %0d: PKT_BUS with no record", i);
          if (!in_stream || tail_ovf) begin
            if (tail_ovf && in_stream)
              return $sformatf("packet %0d: PKT_BUS after an OVERFLOW, before its SYNC", i);
            n_ignored++;
            if (marks.size() == 0) n_pre++;
          end else begin
            n_bus_pkts++;
            e = parse_bus(pk);
            if (e != "") return $sformatf("packet %0d (%s): %s", i, pk.sprint(), e);
          end
        end
        idl_pkg::PKT_PROHIBITED: begin
          // doc/stream.rst, Prohibited intervals: the open transactions' expectations are
          // dropped and the source's packets are ignored until its next PKT_SYNC.
          if (pk.len != 1 || pk.payload[0] != 8'h01)
            return $sformatf("packet %0d: PROHIBITED of %0d bytes (%s)", i, pk.len, pk.sprint());
          n_prohibited++;
          drop_open();
          tseg++;
          tail_ovf  = 0;
          in_stream = 0;
        end
        default: return $sformatf("packet %0d: type %0h in a bus source", i, pk.ptype);
      endcase
    end
    if (pend.size() != 0)
      return $sformatf("the data ends with %0d items of a cycle to come", pend.size());
    return finalize();
  endfunction
endclass
