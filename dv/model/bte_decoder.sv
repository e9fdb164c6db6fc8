// bte_decoder: a software decoder of one bus source (doc/stream.rst, Decoding bus records).
// put() takes the source's messages in order (PKT_SYNC, PKT_BUS, PKT_MODE, PKT_OVERFLOW; from
// a monitor on the encoder's message link or from packets parsed out of a sink). It keeps the
// mode, both control dictionaries, the four difference references, prev and the cycle
// position, ignores PKT_BUS until the first SYNC and after a PKT_OVERFLOW until the next SYNC,
// and rebuilds:
//   txns   every transaction whose address item or response it decoded, in the order of
//          their first item (address item, or for write data before its address the W beats
//          are held and given to the next AW in AW order); a response with no open
//          transaction is an orphan entry; transactions open at an OVERFLOW or a SYNC are
//          closed as broken (their remaining items cannot be attributed safely);
//   cycles the recorded cycles of F and B levels with their codes, and the unrecorded runs
//          (TIME) between them, for a channel-activity comparison;
//   gaps   the stream cycles hidden by each overflow: from the last decoded cycle to the
//          SYNC that restarts.
// Cycles are counted from the timestamp of the last SYNC or PKT_MODE message (stream cycle =
// that timestamp + position).
// With the SYNC flag f (doc/filter.rst, Stream changes): an AW or AR marked untracked opens
// no transaction (its address is kept, none of its beats follows); the XMARK after a cycle's
// items carries the data-ahead field of its AW: 10 or 11, the write takes no W item (it
// leaves the write-data order); 01, its first beats are missing (the write is marked broken:
// its beats are not compared). W data never comes before its AW item.
class bte_decoder;
  typedef struct {
    longint   cyc;      // first cycle of the entry
    longint   len;      // 1 for a recorded cycle, the run length of an unrecorded run
    bit       recorded;
    bit [2:0] mode;
    bit [1:0] code[5];  // recorded: the cycle's codes; unrecorded: the codes of the cycle
                        // before the run (what the run repeats in the transaction modes)
    bit [3:0] marks;
  } dec_cycle_t;

  typedef struct {
    longint from;
    longint to;    // first cycle decoded again (the SYNC's cycle)
  } dec_gap_t;

  int unsigned dict_entries;
  string       name;
  bit          keep_cycles = 1;

  bte_dec_txn  txns[$];
  dec_cycle_t  cycles[$];
  dec_gap_t    gaps[$];
  int unsigned n_err;
  string       err;
  int unsigned n_sync;
  int unsigned n_ovf;
  int unsigned n_mode;
  int unsigned n_records;
  int unsigned n_ovf_dropped;   // sum of the OVERFLOW counts

  protected bit        synced;
  protected bit [2:0]  mode;
  protected bit        filt;        // SYNC flag f of the current enable
  protected bte_dec_txn last_aw;    // AW item of the last recorded cycle (XMARK), or null
  int unsigned         n_xmark_ww[4];
  protected bit [39:0] dict[2][$];
  protected bit        dict_v[2][$];
  protected int unsigned widx[2];
  protected bit [63:0] ref_v[4];
  protected bit [1:0]  prev[5];
  protected longint    base;        // stream cycle of position 0
  protected longint    next_pos;    // position of a CYC with no TIME before it
  protected longint    last_cyc;    // last decoded stream cycle
  protected bte_dec_txn open_wr[$];  // AW order, no B yet
  protected bte_dec_txn wr_data_q[$];  // writes whose data burst has not ended (AW order)
  protected bte_dec_txn early_q[$];  // W bursts ended before their AW
  protected bte_dec_txn w_cur;       // W burst in progress with no AW yet
  protected bte_dec_txn open_rd[$];
  protected bit        pend_b;      // group B of the last cycle is still to come
  protected longint    pend_cyc;
  protected bit [5:0]  pend_pres;
  protected bit [1:0]  pend_code[5];
  protected bit [7:0]  pend_b1;

  function new(int unsigned dict_entries_i, string name_i);
    dict_entries = dict_entries_i;
    name = name_i;
    synced = 0;
    last_cyc = -1;
  endfunction

  protected function void error(string s);
    n_err++;
    if (n_err == 1) err = {name, ": ", s};
    if (n_err <= 5) $display("bte_decoder %s: %s", name, s);
  endfunction

  protected function void restart_coders();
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
  endfunction

  // Everything open is closed as broken.
  protected function void break_open();
    foreach (open_wr[i]) open_wr[i].broken = 1;
    foreach (open_rd[i]) open_rd[i].broken = 1;
    foreach (early_q[i]) early_q[i].broken = 1;
    if (w_cur != null) w_cur.broken = 1;
    open_wr.delete();
    open_rd.delete();
    wr_data_q.delete();
    early_q.delete();
    w_cur = null;
  endfunction

  protected function void marker(bit [idl_pkg::TS_W-1:0] ts);
    base = longint'(ts);
    next_pos = 0;
    prev = '{0, 0, 0, 0, 0};
  endfunction

  function void put(bte_msg_t m);
    case (m.mtype)
      idl_pkg::PKT_SYNC: begin
        if (m.nbytes != 1) error($sformatf("SYNC with %0d bytes", m.nbytes));
        // a restart of the stream (enable, or the SYNC after an overflow): what was open is
        // lost; a SYNC inside a running stream (a flush) loses nothing
        if (!synced) break_open();
        if (gaps.size() > 0 && gaps[$].to < 0) gaps[$].to = longint'(m.ts);
        mode = m.payload[0][2:0];
        filt = m.payload[0][3];
        if (m.payload[0][7:4] != 4'd0) error($sformatf("SYNC byte %02h", m.payload[0]));
        pend_b = 0;
        restart_coders();
        marker(m.ts);
        synced = (mode != idl_pkg::BMODE_OFF);
        n_sync++;
      end
      idl_pkg::PKT_MODE: begin
        if (synced) begin
          mode = m.payload[0][2:0];
          marker(m.ts);
          n_mode++;
        end
      end
      idl_pkg::PKT_OVERFLOW: begin
        dec_gap_t g;
        g.from = last_cyc + 1;
        g.to = -1;
        gaps.push_back(g);
        n_ovf_dropped += {m.payload[1], m.payload[0]};
        n_ovf++;
        synced = 0;
      end
      idl_pkg::PKT_BUS: if (synced) parse(m);
      default: error($sformatf("message type %0h in a bus stream", m.mtype));
    endcase
  endfunction

  protected function bit [7:0] byte_at(bte_msg_t m, ref int unsigned p);
    if (p >= m.nbytes) begin
      error($sformatf("record runs past the end of a %0d-byte message", m.nbytes));
      p++;
      return 8'h00;
    end
    p++;
    return m.payload[p-1];
  endfunction

  protected function bit [63:0] apply_diff(int unsigned f, bit s, bit [63:0] mag);
    ref_v[f] = s ? ref_v[f] - mag : ref_v[f] + mag;
    if (f < 2) ref_v[f] = ref_v[f] & 64'h00FF_FFFF_FFFF;
    return ref_v[f];
  endfunction

  protected function bit [63:0] read_mag(bte_msg_t m, ref int unsigned p, input int unsigned n);
    bit [63:0] v = '0;
    for (int i = 0; i < int'(n); i++) v[8*i+:8] = byte_at(m, p);
    return v;
  endfunction

  protected function idl_pkg::axi_txn_t read_addr(bte_msg_t m, ref int unsigned p,
                                                  input int unsigned d);
    bit [7:0] b0 = byte_at(m, p);
    bit [7:0] b1 = byte_at(m, p);
    bit [39:0] tup;
    idl_pkg::axi_txn_t t;
    bit [63:0] a;
    if (b0[7]) begin
      if (b0[3:0] >= dict_entries || !dict_v[d][b0[3:0]])
        error($sformatf("address item hits invalid entry %0d", b0[3:0]));
      tup = dict[d][b0[3:0]];
    end else begin
      for (int i = 0; i < 5; i++) tup[8*i+:8] = byte_at(m, p);
      dict[d][widx[d]] = tup;
      dict_v[d][widx[d]] = 1;
      widx[d] = (widx[d] + 1) % dict_entries;
    end
    if (b1[2:0] > 5) error($sformatf("address difference of %0d bytes", b1[2:0]));
    a = apply_diff(d, b1[7], read_mag(m, p, b1[2:0]));
    t.id = tup[7:0];
    t.len = tup[15:8];
    t.size = tup[18:16];
    t.burst = tup[20:19];
    t.lock = tup[21];
    t.cache = tup[25:22];
    t.prot = tup[28:26];
    t.qos = tup[32:29];
    t.addr = a[idl_pkg::AXI_ADDR_W-1:0];
    return t;
  endfunction

  protected function void open_write(idl_pkg::axi_txn_t t, longint cyc, bit untracked);
    bte_dec_txn w;
    if (filt) begin
      // the filter in effect: no data before the AW item; an untracked write shows no beat
      w = new();
      w.is_write = 1;
      w.has_addr = 1;
      w.txn = t;
      w.id = t.id;
      w.cyc_addr = cyc;
      w.untracked = untracked;
      w.addr_mode = mode;
      txns.push_back(w);
      last_aw = w;
      if (untracked) return;
      wr_data_q.push_back(w);
      open_wr.push_back(w);
      return;
    end
    if (early_q.size() > 0) w = early_q.pop_front();
    else if (w_cur != null && wr_data_q.size() == 0) begin
      w = w_cur;  // the burst in progress is this write's
      wr_data_q.push_back(w);
      w_cur = null;
    end else begin
      w = new();
      wr_data_q.push_back(w);
    end
    w.is_write = 1;
    w.has_addr = 1;
    w.txn = t;
    w.id = t.id;
    w.cyc_addr = cyc;
    w.untracked = untracked;
    w.addr_mode = mode;
    open_wr.push_back(w);
    txns.push_back(w);
  endfunction

  protected function void w_beat(bit [63:0] d, bit known, bit [7:0] strb, bit last, longint cyc);
    bte_dec_txn w;
    if (filt && wr_data_q.size() == 0) begin
      error($sformatf("W item at %0d with no AW item owing data (filter in effect)", cyc));
      return;
    end
    if (wr_data_q.size() > 0) w = wr_data_q[0];
    else begin
      if (w_cur == null) w_cur = new();
      w = w_cur;
    end
    w.data.push_back(d);
    w.data_known.push_back(known);
    w.strb.push_back(strb);
    w.last.push_back(last);
    w.cyc_beat.push_back(cyc);
    if (last) begin
      if (wr_data_q.size() > 0) void'(wr_data_q.pop_front());
      else begin
        early_q.push_back(w_cur);
        w_cur = null;
      end
    end
  endfunction

  protected function void b_resp(bit [7:0] id, bit [1:0] resp, longint cyc);
    // a response is never in the cycle of its own address handshake
    foreach (open_wr[i])
    if (open_wr[i].id == id && open_wr[i].cyc_addr != cyc) begin
      open_wr[i].resp = resp;
      open_wr[i].cyc_resp = cyc;
      open_wr[i].complete = 1;
      open_wr.delete(i);
      return;
    end
    begin
      bte_dec_txn o = new();
      o.is_write = 1;
      o.orphan = 1;
      o.id = id;
      o.resp = resp;
      o.cyc_resp = cyc;
      o.complete = 1;
      txns.push_back(o);
    end
  endfunction

  protected function bte_dec_txn find_rd(bit [7:0] id, longint cyc);
    foreach (open_rd[i]) if (open_rd[i].id == id && open_rd[i].cyc_addr != cyc) return open_rd[i];
    return null;
  endfunction

  protected function void close_rd(bte_dec_txn r, bit [1:0] resp, longint cyc);
    r.resp = resp;
    r.cyc_resp = cyc;
    r.complete = 1;
    foreach (open_rd[i])
    if (open_rd[i] == r) begin
      open_rd.delete(i);
      break;
    end
  endfunction

  protected function bte_dec_txn rd_orphan(bit [7:0] id, longint cyc);
    bte_dec_txn o = new();
    o.orphan = 1;
    o.id = id;
    o.cyc_resp = cyc;
    o.complete = 1;
    txns.push_back(o);
    return o;
  endfunction

  // Group B of a recorded cycle: the AR, R and RC items (they may open the next message).
  protected function void group_b(bte_msg_t m, ref int unsigned p, input longint cyc,
                                  bit [5:0] pres, bit [1:0] code[5], bit [7:0] b1);
    bte_dec_txn rd_beat_txn;
    // AR
    if (pres[2]) begin
      idl_pkg::axi_txn_t t = read_addr(m, p, 1);
      bit xfer = (mode == idl_pkg::BMODE_MT) || code[3] == 2'b11;
      n_records++;
      if (xfer) begin
        bte_dec_txn r = new();
        r.has_addr = 1;
        r.txn = t;
        r.id = t.id;
        r.cyc_addr = cyc;
        r.untracked = b1[1];
        r.addr_mode = mode;
        if (!(filt && r.untracked)) open_rd.push_back(r);
        txns.push_back(r);
      end
    end
    // R
    rd_beat_txn = null;
    if (pres[1]) begin
      bit [7:0] r0 = byte_at(m, p);
      bit [7:0] id = byte_at(m, p);
      bit [63:0] d = '0;
      bit xfer = (mode == idl_pkg::BMODE_MT) || code[4] == 2'b11;
      n_records++;
      if (r0[3:0] > 8) error($sformatf("R difference of %0d bytes", r0[3:0]));
      if (r0[3:0] > 0) d = apply_diff(3, r0[7], read_mag(m, p, r0[3:0]));
      else d = ref_v[3];
      if (xfer) begin
        bte_dec_txn r = find_rd(id, cyc);
        if (r == null) r = rd_orphan(id, cyc);
        r.data.push_back(d);
        r.data_known.push_back(1);
        r.last.push_back(r0[6]);
        r.beat_resp.push_back(r0[5:4]);
        r.cyc_beat.push_back(cyc);
        rd_beat_txn = r;
        if (r0[6] && mode != idl_pkg::BMODE_MT && !r.orphan) close_rd(r, r0[5:4], cyc);
        else if (r.orphan) r.resp = r0[5:4];
      end
    end
    // RC (master operation level only)
    if (pres[0]) begin
      bit [7:0] c0 = byte_at(m, p);
      bit [7:0] id = byte_at(m, p);
      bte_dec_txn r = (rd_beat_txn != null) ? rd_beat_txn : find_rd(id, cyc);
      n_records++;
      if (r == null) r = rd_orphan(id, cyc);
      if (!r.orphan) close_rd(r, c0[1:0], cyc);
      else r.resp = c0[1:0];
    end
  endfunction

  protected function void parse(bte_msg_t m);
    int unsigned p = 0;
    longint tpos;
    bit have_time = 0;
    if (pend_b) begin
      pend_b = 0;
      group_b(m, p, pend_cyc, pend_pres, pend_code, pend_b1);
    end
    while (p < m.nbytes && n_err == 0) begin
      bit [7:0] b0 = byte_at(m, p);
      if (b0[7:6] == 2'b00 || b0[7:6] == 2'b01) begin
        longint v = b0[5:0];
        if (b0[6]) begin
          v += longint'(byte_at(m, p)) << 6;
          v += longint'(byte_at(m, p)) << 14;
          v += longint'(byte_at(m, p)) << 22;
        end
        if (keep_cycles && v > 0) begin
          dec_cycle_t u;
          u.cyc = base + next_pos;
          u.len = v;
          u.recorded = 0;
          u.mode = mode;
          u.code = prev;
          u.marks = 0;
          cycles.push_back(u);
        end
        next_pos += v;
        n_records++;
        have_time = 1;
      end else if (b0[7:6] == 2'b10) begin
        bit [7:0] b1 = byte_at(m, p);
        dec_cycle_t cy;
        longint cyc = base + next_pos;
        bit [1:0] code[5];
        bit [5:0] pres;
        bit f_level = (mode == idl_pkg::BMODE_FC || mode == idl_pkg::BMODE_FT);
        n_records++;
        if (mode == idl_pkg::BMODE_MT) begin
          pres = b0[5:0];
          if (b1[7:4] != 0) error($sformatf("MT CYC byte 1 %02h", b1));
        end else begin
          code[0] = b0[5:4];
          code[1] = b0[3:2];
          code[2] = b0[1:0];
          code[3] = b1[7:6];
          code[4] = b1[5:4];
          for (int ch = 0; ch < 5; ch++) begin
            bit it = f_level ? code[ch][1] : (code[ch] == 2'b11);
            if (!f_level && code[ch] == 2'b01) error("code 01 at the bus state level");
            pres[5-ch] = it;
          end
          pres[0] = 0;
          for (int ch = 0; ch < 5; ch++) prev[ch] = code[ch];
        end
        if (keep_cycles) begin
          cy.cyc = cyc;
          cy.len = 1;
          cy.recorded = 1;
          cy.mode = mode;
          cy.code = code;
          cy.marks = b1[3:0];
          if (mode == idl_pkg::BMODE_MT) cy.code = '{0, 0, 0, 0, 0};
          cycles.push_back(cy);
        end
        last_cyc = cyc;
        last_aw = null;
        // AW
        if (pres[5]) begin
          idl_pkg::axi_txn_t t = read_addr(m, p, 0);
          bit xfer = (mode == idl_pkg::BMODE_MT) || code[0] == 2'b11;
          n_records++;
          if (xfer) open_write(t, cyc, b1[0]);
        end
        // W
        if (pres[4]) begin
          bit [7:0] w0 = byte_at(m, p);
          bit [7:0] strb = 8'hFF;
          bit [63:0] d = '0;
          bit xfer = (mode == idl_pkg::BMODE_MT) || code[1] == 2'b11;
          n_records++;
          if (w0[5]) strb = byte_at(m, p);
          if (w0[3:0] > 8) error($sformatf("W difference of %0d bytes", w0[3:0]));
          if (w0[3:0] > 0) d = apply_diff(2, w0[7], read_mag(m, p, w0[3:0]));
          else d = ref_v[2];
          if (xfer) w_beat(d, 1'b1, strb, w0[6], cyc);
        end
        // B
        if (pres[3]) begin
          bit [7:0] e0 = byte_at(m, p);
          bit [7:0] id = byte_at(m, p);
          bit xfer = (mode == idl_pkg::BMODE_MT) || code[2] == 2'b11;
          n_records++;
          if (xfer) b_resp(id, e0[1:0], cyc);
        end
        if (p >= m.nbytes && pres[2:0] != 0) begin
          // group B of this cycle opens the next message
          pend_b = 1;
          pend_cyc = cyc;
          pend_pres = pres;
          pend_code = code;
          pend_b1 = b1;
        end else begin
          group_b(m, p, cyc, pres, code, b1);
        end
        next_pos = cyc - base + 1;
        have_time = 0;
      end else if (b0[7:5] == 3'b110) begin
        // XMARK of the cycle just decoded: only the data-ahead field is interpreted here
        bit [1:0] ww = b0[4:3];
        n_records++;
        if (ww != 2'b00 && !filt) error($sformatf("XMARK %02h with ww and no SYNC flag f", b0));
        if (ww != 2'b00 && last_aw == null) error($sformatf("XMARK %02h without an AW item", b0));
        n_xmark_ww[ww]++;
        if (last_aw != null && (ww == 2'b10 || ww == 2'b11)) begin
          if (last_aw.cyc_beat.size() > 0) error("write with ww 10/11 took a W item");
          foreach (wr_data_q[i])
          if (wr_data_q[i] == last_aw) begin
            wr_data_q.delete(i);
            break;
          end
        end
        if (last_aw != null && ww == 2'b01) last_aw.broken = 1;
        last_aw = null;
      end else begin
        error($sformatf("reserved record byte %02h", b0));
      end
    end
  endfunction

  // Open transactions and held write data (for the end of a test).
  function int unsigned open_count();
    return open_wr.size() + open_rd.size() + early_q.size();
  endfunction
endclass
