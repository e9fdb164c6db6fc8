// itrace_decoder: rebuilds the retired-pc sequence of one instruction source from its packet
// list, following the decoding rules of doc/stream.rst ("Instruction records", "Instruction
// messages", "Decoding"). It mirrors the target dictionary (DICT_ENTRIES entries, FIFO write
// index) and the slice reference R, steps sequential code by 4 bytes, and splits the output
// into segments: a segment starts at a SYNC_START with next_pc unknown and ends at SYNC_END,
// OVERFLOW or the end of the data. Each emitted pc is tagged with the privilege level in
// force. Traps and record statistics are kept for the scoreboard and coverage. REPEAT and
// SEQ_REPEAT expand against the repeat history (doc/stream.rst, Repeat folding): the HITs of
// the current PKT_INST packet since its last MISS, TRAP or PRIV, every expanded HIT included;
// a record of period P and count C stands for C HITs, each a copy of the P-th most recent.
// TRACE_OFF (doc/filter.rst): changes nothing; the SYNC_END that must follow it in the same
// packet sequence ends the segment (a TRACE_OFF not followed by a SYNC_END is an error).
// Written from the specification only; independent of the RTL and of the reference model.
class itrace_decoder;
  typedef enum int {
    SEG_END_SYNC,
    SEG_END_OVERFLOW,
    SEG_END_DATA
  } seg_end_e;
  localparam byte unsigned PROHIB_NIDEN = 8'h01;  // PKT_PROHIBITED reason (doc/stream.rst)
  typedef enum int {
    R_HIT,
    R_REPEAT,
    R_MISS,
    R_TRAP,
    R_PRIV,
    R_SEQ_REPEAT
  } rec_e;
  localparam int unsigned HIST_DEPTH = 4;  // largest repeat period

  int unsigned   dict_entries;
  longint unsigned max_pcs;          // bound on emitted pcs (guards a run-away step)

  // Output
  longint unsigned pcs[$];           // emitted pcs, in order
  byte unsigned    privs[$];         // privilege level of each emitted pc
  int unsigned     seg_start[$];     // index in pcs of each segment's first pc
  seg_end_e        seg_end[$];       // how each segment ended
  longint unsigned trap_epc[$];
  longint unsigned trap_handler[$];
  byte unsigned    trap_cause[$];
  bit              trap_int[$];
  int unsigned     n_overflow;       // OVERFLOW packets
  int unsigned     dropped;          // sum of their counts
  int unsigned     n_sync_start;
  int unsigned     n_sync_end;
  int unsigned     n_inst_pkts;
  int unsigned     n_ignored;        // packets before the first SYNC (or after a PROHIBITED)
  int unsigned     n_prohibited;     // PKT_PROHIBITED packets
  int unsigned     n_off;            // TRACE_OFF records
  int unsigned     n_off_rsn[4];     // by reason (off_reason_e)
  protected bit    off_open;         // a TRACE_OFF waits for its SYNC_END
  int unsigned     prohib_seg[$];    // per PKT_PROHIBITED: segments that ended before it
  // Records, for coverage: kind, and for MISS / TRAP the two slice counts
  rec_e            rec_kind[$];
  byte unsigned    rec_n0[$];
  byte unsigned    rec_n1[$];
  int unsigned     n_rec[6];
  int unsigned     repeat_total;     // HITs folded into REPEATs
  int unsigned     seq_repeat_total; // HITs folded into SEQ_REPEATs
  int unsigned     n_period[HIST_DEPTH+1];  // repeat records by period (1: REPEAT)

  // Decoder state
  protected bit              known;
  protected longint unsigned next_pc;
  protected bit              state_valid;   // dictionary and R valid (after a SYNC)
  protected longint unsigned r_ref;
  protected longint unsigned dict_b[];
  protected longint unsigned dict_t[];
  protected bit              dict_v[];
  protected int unsigned     widx;
  protected int unsigned     rhist[$];      // repeat history, most recent last
  protected byte unsigned    priv_cur;
  protected bit              in_seg;

  function new(int unsigned dict_entries, longint unsigned max_pcs = 64'd4000000);
    this.dict_entries = dict_entries;
    this.max_pcs      = max_pcs;
    dict_b = new[dict_entries];
    dict_t = new[dict_entries];
    dict_v = new[dict_entries];
  endfunction

  protected function void clear_state(longint unsigned pc);
    foreach (dict_v[i]) dict_v[i] = 0;
    widx        = 0;
    r_ref       = pc;
    state_valid = 1;
    rhist.delete();
  endfunction

  protected function void hist_push(int unsigned i);
    rhist.push_back(i);
    if (rhist.size() > HIST_DEPTH) void'(rhist.pop_front());
  endfunction

  // Expands a repeat record of period per and count cnt: each HIT is a copy of H[per].
  protected function string expand(int unsigned per, int unsigned cnt);
    string e;
    if (rhist.size() < per)
      return $sformatf(
        "repeat record of period %0d with %0d HITs in the repeat history", per, rhist.size()
      );
    for (int unsigned k = 0; k < cnt; k++) begin
      int unsigned i;
      i = rhist[rhist.size()-per];
      e = discontinuity(dict_b[i], dict_t[i]);
      if (e != "") return e;
      hist_push(i);
    end
    n_period[per]++;
    return "";
  endfunction

  protected function void open_seg();
    if (!in_seg) begin
      seg_start.push_back(pcs.size());
      in_seg = 1;
    end
  endfunction

  protected function void close_seg(seg_end_e how);
    if (in_seg) begin
      seg_end.push_back(how);
      in_seg = 0;
    end
  endfunction

  // Emits next_pc up to (incl = 0) or through (incl = 1) pc.
  protected function string emit_to(longint unsigned pc, bit incl);
    if (!known) return "";
    while (next_pc != pc) begin
      pcs.push_back(next_pc);
      privs.push_back(priv_cur);
      next_pc += 4;
      if (pcs.size() > max_pcs)
        return $sformatf("stepping from the last target does not reach %016h", pc);
    end
    if (incl) begin
      pcs.push_back(pc);
      privs.push_back(priv_cur);
      next_pc = pc + 4;
    end
    return "";
  endfunction

  // Rebuilds an address from n slices at b[p..] against R, then R := A.
  protected function longint unsigned unslice(const ref byte unsigned b[$], input int unsigned p,
                                              input int unsigned n);
    longint unsigned a;
    a = r_ref;
    for (int unsigned k = 0; k < 2 * n; k++) a[8*k+:8] = b[p+k];
    r_ref = a;
    return a;
  endfunction

  protected function string discontinuity(longint unsigned br, longint unsigned tg);
    string e;
    e = emit_to(br, 1);
    if (e != "") return e;
    if (known) next_pc = tg;
    return "";
  endfunction

  protected function string records(dts_pkt pk);
    int unsigned p;
    int unsigned n;
    string e;
    p = 0;
    n = pk.payload.size();
    if (n == 0) return "empty PKT_INST";
    if (!state_valid) return "PKT_INST while decoder state is invalid (after OVERFLOW)";
    // every message starts with an empty repeat history
    rhist.delete();
    while (p < n) begin
      byte unsigned c;
      c = pk.payload[p];
      if ((c >> 6) == 2'b00) begin
        int unsigned i;
        i = c & 8'h3F;
        if (i >= dict_entries || !dict_v[i])
          return $sformatf("HIT of index %0d, entry not valid", i);
        e = discontinuity(dict_b[i], dict_t[i]);
        if (e != "") return e;
        hist_push(i);
        rec_kind.push_back(R_HIT);
        rec_n0.push_back(0);
        rec_n1.push_back(0);
        n_rec[R_HIT]++;
        p += 1;
      end else if ((c >> 6) == 2'b01) begin
        int unsigned cnt;
        if ((c & 8'h20) == 0) begin
          cnt = (c & 8'h1F) + 1;
          p += 1;
        end else begin
          if (p + 1 >= n) return "long REPEAT cut by the end of the payload";
          cnt = {c[4:0], pk.payload[p+1]} + 1;
          p += 2;
        end
        e = expand(1, cnt);
        if (e != "") return e;
        repeat_total += cnt;
        rec_kind.push_back(R_REPEAT);
        rec_n0.push_back(1);
        rec_n1.push_back(0);
        n_rec[R_REPEAT]++;
      end else if ((c >> 6) == 2'b10) begin
        int unsigned nb;
        int unsigned nt;
        longint unsigned br;
        longint unsigned tg;
        nb = (c >> 3) & 7;
        nt = c & 7;
        if (nb > 4 || nt > 4) return $sformatf("MISS with slice counts %0d, %0d", nb, nt);
        if (p + 1 + 2 * (nb + nt) > n) return "MISS cut by the end of the payload";
        br = unslice(pk.payload, p + 1, nb);
        tg = unslice(pk.payload, p + 1 + 2 * nb, nt);
        dict_b[widx] = br;
        dict_t[widx] = tg;
        dict_v[widx] = 1;
        widx = (widx + 1 == dict_entries) ? 0 : widx + 1;
        e = discontinuity(br, tg);
        if (e != "") return e;
        rhist.delete();
        rec_kind.push_back(R_MISS);
        rec_n0.push_back(nb);
        rec_n1.push_back(nt);
        n_rec[R_MISS]++;
        p += 1 + 2 * (nb + nt);
      end else if ((c >> 5) == 3'b110) begin
        int unsigned ne;
        int unsigned nh;
        bit irq;
        byte unsigned cause;
        longint unsigned epc;
        longint unsigned hnd;
        bit unknown;
        if ((c & 8'h08) != 0) return $sformatf("TRAP byte 0 %02h has bit 3 set", c);
        if (p + 3 > n) return "TRAP cut by the end of the payload";
        irq   = c[4];
        ne    = c & 7;
        cause = pk.payload[p + 1];
        if ((pk.payload[p+2] & 8'hF8) != 0) return $sformatf("TRAP byte 2 %02h", pk.payload[p+2]);
        nh = pk.payload[p+2] & 7;
        // nh = 7: the handler is unknown (the trap was pending at a SYNC_END): no handler
        // slices, R stays at the epc, next_pc becomes unknown; the trap is not listed, as
        // the driven trap without a handler is not
        unknown = (nh == 7);
        if (unknown) nh = 0;
        if (ne > 4 || nh > 4) return $sformatf("TRAP with slice counts %0d, %0d", ne, nh);
        if (p + 3 + 2 * (ne + nh) > n) return "TRAP cut by the end of the payload";
        epc = unslice(pk.payload, p + 3, ne);
        if (!unknown) hnd = unslice(pk.payload, p + 3 + 2 * ne, nh);
        e = emit_to(epc, 0);
        if (e != "") return e;
        if (unknown) known = 0;
        else begin
          if (known) next_pc = hnd;
          trap_epc.push_back(epc);
          trap_handler.push_back(hnd);
          trap_cause.push_back(cause);
          trap_int.push_back(irq);
        end
        rhist.delete();
        rec_kind.push_back(R_TRAP);
        rec_n0.push_back(ne);
        rec_n1.push_back(unknown ? 7 : nh);
        n_rec[R_TRAP]++;
        p += 3 + 2 * (ne + nh);
      end else if ((c & 8'hFC) == 8'hE4) begin
        // TRACE_OFF: the last record of its packet, the SYNC_END follows
        if (p + 1 != n) return $sformatf("TRACE_OFF %02h not the last record of its packet", c);
        n_off++;
        n_off_rsn[c&3]++;
        off_open = 1;
        rhist.delete();
        p += 1;
      end else if ((c & 8'hFC) == 8'hE0) begin
        priv_cur = c & 3;
        rhist.delete();
        rec_kind.push_back(R_PRIV);
        rec_n0.push_back(0);
        rec_n1.push_back(0);
        n_rec[R_PRIV]++;
        p += 1;
      end else if ((c >> 4) == 4'hF && (c & 8'h0C) != 8'h0C) begin
        // SEQ_REPEAT 1111_ppcc cccc_cccc: period pp + 2 (pp = 11 reserved), count
        // {cc, byte 1} + 1
        int unsigned per;
        int unsigned cnt;
        if (p + 1 >= n) return "SEQ_REPEAT cut by the end of the payload";
        per = ((c >> 2) & 3) + 2;
        cnt = {c[1:0], pk.payload[p+1]} + 1;
        e = expand(per, cnt);
        if (e != "") return e;
        seq_repeat_total += cnt;
        rec_kind.push_back(R_SEQ_REPEAT);
        rec_n0.push_back(per);
        rec_n1.push_back(0);
        n_rec[R_SEQ_REPEAT]++;
        p += 2;
      end else begin
        return $sformatf("reserved record byte %02h", c);
      end
    end
    return "";
  endfunction

  // Decodes one source's packets. Returns "" or the first violation (with packet offset).
  function string decode(const ref dts_pkt pk[$]);
    bit seen_sync;
    string e;
    pcs.delete();
    privs.delete();
    seg_start.delete();
    seg_end.delete();
    trap_epc.delete();
    trap_handler.delete();
    trap_cause.delete();
    trap_int.delete();
    rec_kind.delete();
    rec_n0.delete();
    rec_n1.delete();
    foreach (n_rec[i]) n_rec[i] = 0;
    n_overflow   = 0;
    dropped      = 0;
    n_sync_start = 0;
    n_sync_end   = 0;
    n_inst_pkts  = 0;
    n_ignored    = 0;
    n_prohibited = 0;
    n_off        = 0;
    n_off_rsn    = '{0, 0, 0, 0};
    off_open     = 0;
    prohib_seg.delete();
    repeat_total = 0;
    seq_repeat_total = 0;
    foreach (n_period[i]) n_period[i] = 0;
    known        = 0;
    state_valid  = 0;
    in_seg       = 0;
    seen_sync    = 0;
    priv_cur     = 3;
    foreach (pk[i]) begin
      dts_pkt q;
      q = pk[i];
      if (!seen_sync && q.ptype != 1 && q.ptype != 10) begin
        n_ignored++;
        continue;
      end
      e = "";
      if (off_open && !(q.ptype == 1 && q.len == 9 && q.payload[0][2]))
        return $sformatf("packet %0d: TRACE_OFF not followed by a SYNC_END (%s)", i, q.sprint());
      case (q.ptype)
        1: begin
          longint unsigned pc;
          seen_sync = 1;
          if (q.len != 9) e = $sformatf("instruction PKT_SYNC of %0d bytes", q.len);
          else if ((q.payload[0] & 8'hF8) != 0) e = $sformatf("PKT_SYNC byte 0 %02h", q.payload[0]);
          else begin
            for (int k = 0; k < 8; k++) pc[8*k+:8] = q.payload[1+k];
            if (q.payload[0][2] == 1'b0) begin
              n_sync_start++;
              e = emit_to(pc, 0);
              open_seg();
              known   = 1;
              next_pc = pc;
            end else begin
              n_sync_end++;
              off_open = 0;
              e = emit_to(pc, 1);
              known = 0;
              close_seg(SEG_END_SYNC);
            end
            priv_cur = q.payload[0] & 3;
            clear_state(pc);
          end
        end
        2: begin
          n_inst_pkts++;
          e = records(q);
        end
        3: begin
          if (q.len != 2) e = $sformatf("PKT_OVERFLOW of %0d bytes", q.len);
          else begin
            n_overflow++;
            dropped += {q.payload[1], q.payload[0]};
            known       = 0;
            state_valid = 0;
            close_seg(SEG_END_OVERFLOW);
          end
        end
        10: begin
          // PKT_PROHIBITED (doc/stream.rst, Prohibited intervals): after the SYNC_END of a
          // traced part (never inside an open segment), the end of synchronization: next_pc
          // unknown, the source's packets ignored until its next PKT_SYNC.
          if (q.len != 1) e = $sformatf("PKT_PROHIBITED of %0d bytes", q.len);
          else if (q.payload[0] != PROHIB_NIDEN)
            e = $sformatf("PKT_PROHIBITED reason %02h", q.payload[0]);
          else if (in_seg) e = "PKT_PROHIBITED inside a traced part (no SYNC_END before it)";
          else begin
            n_prohibited++;
            prohib_seg.push_back(seg_start.size());
            known       = 0;
            state_valid = 0;
            seen_sync   = 0;
          end
        end
        default: e = $sformatf("packet type %0h from an instruction source", q.ptype);
      endcase
      if (e != "") return $sformatf("%s (packet at offset %0d: %s)", e, q.offset, q.sprint());
    end
    close_seg(SEG_END_DATA);
    return "";
  endfunction
endclass
