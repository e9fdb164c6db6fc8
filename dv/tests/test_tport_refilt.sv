// test_tport_refilt: the port's source filter written while the cores trace (doc/tport.rst,
// Replicator: Filter, "A chunk's decision for an output is taken from the output's filter at
// its ID byte and holds to the chunk's end", the filters "may be written at any time"; What
// an output sees). The port starts with REPL_FILTER_TPORT 0x1F0 (the cores' chunks replaced
// with FUN_PAD); streams (+PROGS, one per core in turn: commit-log programs, or dense:<n>,
// n events of gen_dense, every slot a discontinuity; default dense:6000, the sources then
// overflow, which the check does not mind) run on every core without pause; meanwhile
// REPL_FILTER_TPORT is written +WRITES times (odd, default 7), 0x1FF, 0x1F0, 0x1FF, ...
// ending with 0x1FF, each after a random 20 to +GAP_MAX system cycles (default 300), so that
// most writes land while a core's chunk is open. The memory sink (REPL_FILTER_MEM 0x1FF, a
// 4 MiB ring that does not wrap) holds the funnel stream, the reference; the on-chip sink
// runs circular and is not read. All three stop with flush together. Checks:
// * the port's data words are the reference's words put through repl_filter_model word by
//   word, each word under the filter in force when the replicator classified it (0x1F0 or
//   0x1FF): the filter may change only between words, at most +WRITES times, and the model's
//   state carries over (the open chunk keeps the decision of its ID byte, so the rest of a
//   chunk opened under 0x1F0 stays replaced under 0x1FF). Every choice of the filter per word
//   is followed, as one word's choice may be told only by later words; the run fails when no
//   choice explains the port's bytes (a word that neither filter fits, a port word left over
//   or missing);
// * at the end the filter in force is 0x1FF (chunks opened after the last write pass);
// * TP_BYTES and the start of the capture as tport_test checks them.
// The port's packets are not decoded: a core whose chunks were dropped and then pass again
// sends packets whose tsn counts the bytes that differ from its previous packet, one the port
// never sent (doc/stream.rst, Packets), so its timestamps on the port cannot be rebuilt
// until its next SYNC.
// Preconditions: the programs still run after the last write, and a change to 0x1FF is seen.
// Reported: the changes to 0x1FF seen at a word that also holds replaced bytes of a core
// chunk opened before it (the rest of a chunk opened under 0x1F0 replaced under 0x1FF). A
// lower bound of the case: the words of such a chunk between the change and the next core
// ID byte are replaced under either filter, so the stream does not show where it fell.
class test_tport_refilt #(
  int RW = 2
) extends tport_vt_test #(RW);
  localparam logic [39:0] RING_BASE = 40'h80_0000_0000;
  localparam int unsigned RING_SIZE = 1 << 22;
  localparam logic [8:0] F_CORES_OFF = 9'h1F0;
  localparam logic [8:0] F_ALL = 9'h1FF;

  int unsigned n_sw[2];   // filter changes seen in the port stream, to 0x1F0 and to 0x1FF
  int unsigned n_rest;    // changes to 0x1FF at a word holding the rest of a replaced chunk
  int unsigned n_words;   // reference words compared

  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w,
               virtual tport_clk_if ck);
    super.new(env, name, tpc, tp_max_w, ck);
  endfunction

  // Does result r (empty: the word left out) fit the port's bytes at op?
  function bit fits(byte unsigned r[$], int unsigned op);
    if (r.size() == 0) return 1;
    if (op + r.size() > tdec.bytes.size()) return 0;
    foreach (r[i]) if (tdec.bytes[op+i] != r[i]) return 0;
    return 1;
  endfunction

  function string hex(byte unsigned r[$]);
    string s;
    if (r.size() == 0) return "(left out)";
    s = "";
    foreach (r[i]) s = {s, $sformatf("%02h", r[i])};
    return s;
  endfunction

  // The port's word at data byte op, in hex.
  function string port_word(int unsigned op);
    byte unsigned r[$];
    if (op + nb > tdec.bytes.size()) return "missing";
    for (int unsigned i = 0; i < nb; i++) r.push_back(tdec.bytes[op+i]);
    return hex(r);
  endfunction

  // One explanation of the port's data bytes up to a reference word: the port's data byte
  // reached, the filter in force, the model's state after the word, the filter changes so far
  // and the explanation of the word before that it extends.
  typedef struct {
    int unsigned op;
    logic [8:0]  f;
    bit          in_chunk;
    bit          keep;
    int unsigned left;
    bit          want_len;
    int unsigned tsn;
    int unsigned n_chg;
    int          prev;   // index among the explanations of the word before (-1: none)
    bit          chg;    // the filter changed to f at this word
    bit          rest;   // a change to 0x1FF at a word holding the rest of a replaced chunk
  } expl_t;

  localparam int unsigned MAX_EXPL = 4096;  // explanations kept per word

  function void put_state(input expl_t e, input repl_filter_model m);
    m.in_chunk = e.in_chunk;
    m.keep = e.keep;
    m.left = e.left;
    m.want_len = e.want_len;
    m.tsn = e.tsn;
  endfunction

  function void get_state(input repl_filter_model m, inout expl_t e);
    e.in_chunk = m.in_chunk;
    e.keep = m.keep;
    e.left = m.left;
    e.want_len = m.want_len;
    e.tsn = m.tsn;
  endfunction

  function bit same_expl(input expl_t a, input expl_t b);
    return a.op == b.op && a.f == b.f && a.in_chunk == b.in_chunk && a.keep == b.keep &&
           a.left == b.left && a.want_len == b.want_len && a.tsn == b.tsn;
  endfunction

  // With the filter changed from f to 0x1FF at word wd (rf under f, rg under 0x1FF): does the
  // word hold replaced bytes of a core chunk opened before the change?
  function bit rest_at(const ref byte unsigned wd[$], const ref byte unsigned rf[$],
                       const ref byte unsigned rg[$]);
    int first;
    first = -1;
    if (rf.size() != 0) begin
      // a core chunk opens at the first byte where the two results differ
      for (int b = 0; b < int'(nb) && first < 0; b++) if (rf[b] != rg[b]) first = b;
      for (int b = 0; b < first; b++) if (rg[b] == 8'h00 && wd[b] != 8'h00) return 1;
    end else begin
      // left out under f: the first byte kept under 0x1FF is the ID byte
      for (int b = 0; b < int'(nb) && first < 0; b++) if (rg[b] != 8'h00) first = b;
      for (int b = 0; b < first; b++) if (wd[b] != 8'h00) return 1;
    end
    return 0;
  endfunction

  // The port's words against the reference words, each word under 0x1F0 or 0x1FF. A choice at
  // one word can be told only from later words (a word left out under 0x1F0 may, under 0x1FF,
  // equal a later word the port sent), so every explanation is followed: per reference word,
  // the set of (port byte, filter, model state) that some choice of the filter per word, with
  // at most nw changes, gives while every written word fits the port's bytes; of equal ones
  // the one with fewer changes is kept. The run passes when an explanation uses the port's
  // bytes exactly and ends under 0x1FF; the changes reported are those of one such explanation.
  function void compare_refilt(const ref byte unsigned refb[$], input int unsigned nw);
    repl_filter_model m;
    expl_t hist[$][$];
    expl_t cur[$];
    expl_t nxt[$];
    expl_t e0;
    int fin;
    int unsigned p_last;
    int unsigned op_far;  // the furthest port byte an explanation reached, and the word after
    int unsigned p_far;
    m = new();
    e0 = '{op: 0, f: F_CORES_OFF, in_chunk: 0, keep: 1, left: 0, want_len: 0, tsn: 0, n_chg: 0,
           prev: -1, chg: 0, rest: 0};
    cur.push_back(e0);
    hist.push_back(cur);
    p_last = 0;
    op_far = 0;
    p_far = 0;
    for (int unsigned p = 0; p + nb <= refb.size(); p += nb) begin
      byte unsigned wd[$];
      wd.delete();
      for (int unsigned b = 0; b < nb; b++) wd.push_back(refb[p+b]);
      n_words++;
      nxt.delete();
      foreach (cur[i]) begin
        byte unsigned rf[$];
        byte unsigned rg[$];
        expl_t e[2];
        for (int alt = 0; alt < 2; alt++) begin
          e[alt] = cur[i];
          e[alt].f = (alt == 0) ? cur[i].f : ((cur[i].f == F_ALL) ? F_CORES_OFF : F_ALL);
          put_state(cur[i], m);
          if (alt == 0) m.filter(wd, nb, e[alt].f, rf);
          else m.filter(wd, nb, e[alt].f, rg);
          get_state(m, e[alt]);
          e[alt].op = cur[i].op + ((alt == 0) ? rf.size() : rg.size());
          e[alt].n_chg = cur[i].n_chg + alt;
          e[alt].prev = i;
          e[alt].chg = (alt == 1);
        end
        e[1].rest = (e[1].f == F_ALL) && rest_at(wd, rf, rg);
        for (int alt = 0; alt < 2; alt++) begin
          int k;
          if (alt == 1 && cur[i].n_chg >= nw) continue;
          if (alt == 0 && !fits(rf, cur[i].op)) continue;
          if (alt == 1 && !fits(rg, cur[i].op)) continue;
          k = -1;
          foreach (nxt[j]) if (k < 0 && same_expl(nxt[j], e[alt])) k = j;
          if (k < 0) nxt.push_back(e[alt]);
          else if (e[alt].n_chg < nxt[k].n_chg) nxt[k] = e[alt];
        end
        if (nxt.size() > MAX_EXPL)
          tp_fail(
            $sformatf(
            "reference word %0d: more than %0d explanations of the port's words", p / nb, MAX_EXPL
            ));
      end
      if (nxt.size() == 0) begin
        // report the explanation that reached furthest into the port's bytes
        int best;
        byte unsigned rf[$];
        byte unsigned rg[$];
        logic [8:0] g;
        best = 0;
        foreach (cur[i]) if (cur[i].op > cur[best].op) best = i;
        g = (cur[best].f == F_ALL) ? F_CORES_OFF : F_ALL;
        put_state(cur[best], m);
        m.filter(wd, nb, cur[best].f, rf);
        put_state(cur[best], m);
        m.filter(wd, nb, g, rg);
        tp_fail($sformatf(
                "reference word %0d (%s): port word at data byte %0d %s; %s %03h %s, %03h %s%s",
                p / nb,
                hex(
                  wd
                ),
                cur[best].op,
                port_word(
                  cur[best].op
                ),
                "filter",
                cur[best].f,
                hex(
                  rf
                ),
                g,
                hex(
                  rg
                ),
                $sformatf(
                  " (%0d explanations up to it; the furthest matched %0d %s %0d)",
                  cur.size(),
                  op_far,
                  "port bytes, up to reference word",
                  p_far
                )
                ));
        return;
      end
      foreach (nxt[j])
      if (nxt[j].op > op_far) begin
        op_far = nxt[j].op;
        p_far  = p / nb + 1;
      end
      hist.push_back(nxt);
      cur = nxt;
      p_last = p / nb + 1;
    end
    fin = -1;
    foreach (cur[i])
    if (cur[i].op == tdec.bytes.size() && cur[i].f == F_ALL &&
        (fin < 0 || cur[i].n_chg < cur[fin].n_chg))
      fin = i;
    if (fin < 0) begin
      int unsigned op_max;
      bit other_f;
      op_max = 0;
      other_f = 0;
      foreach (cur[i]) begin
        if (cur[i].op > op_max) op_max = cur[i].op;
        if (cur[i].op == tdec.bytes.size()) other_f = 1;
      end
      if (other_f) tp_fail("the port stream ends under filter 1f0 in every explanation, not 0x1FF");
      tp_fail($sformatf(
              "the port sent %0d data bytes, the reference under the filters gives at most %0d",
              tdec.bytes.size(),
              op_max
              ));
      return;
    end
    // the changes of the chosen explanation, first to last
    begin
      int w[$];
      int k;
      k = fin;
      for (int q = int'(p_last); q > 0; q--) begin
        if (hist[q][k].chg) w.push_front(q - 1);
        k = hist[q][k].prev;
      end
      k = fin;
      for (int q = int'(p_last); q > 0; q--) begin
        if (hist[q][k].chg) begin
          n_sw[hist[q][k].f==F_ALL]++;
          if (hist[q][k].rest) n_rest++;
        end
        k = hist[q][k].prev;
      end
      foreach (w[i]) begin
        k = fin;
        for (int q = int'(p_last); q > w[i] + 1; q--) k = hist[q][k].prev;
        $display("%s: reference word %0d: filter %03h from here", name, w[i], hist[w[i]+1][k].f);
      end
    end
  endfunction

  virtual task run();
    string items[$];
    string progs[4];
    bit [3:0] cmask;
    int unsigned nw;
    int unsigned gap_max;
    bit cores_done;
    bit wr_done;
    byte unsigned refb[$];
    logic [31:0] st;
    logic [31:0] wp;
    read_cfg();
    check_config();
    split(arg_str("PROGS", "dense:6000"), items);
    cmask = all_cores();
    nw = arg_int("WRITES", 7) | 1;
    gap_max = arg_int("GAP_MAX", 300);
    for (int c = 0; c < env.num_cores; c++) progs[c] = items[c%items.size()];
    env.clear_expect();
    env.wr(env.A_FUN_CTRL, 0);
    env.wr(A_REPL_FILTER_SRAM, 32'(F_ALL));
    env.wr(A_REPL_FILTER_MEM, 32'(F_ALL));
    tp_start(arg_int("LW", max_lw), arg_int("CTL", 0), F_CORES_OFF);
    cap_start(64);
    env.mem.clear();
    env.mem.clear_mem();
    env.msink_start(RING_BASE, RING_SIZE, 0, 0, 32'hFFFF_FFFF, st);
    if (st[11:9] != 0 || !st[0])
      tp_fail($sformatf("MSINK_STATUS %08h after a start on a valid ring", st));
    env.start_capture(0);
    env.enable_cores(cmask);
    for (int c = 0; c < env.num_cores; c++) begin
      if (progs[c].substr(0, 5) == "dense:")
        gen_dense(c, progs[c].substr(6, progs[c].len() - 1).atoi(), env.seed * 13 + c + 1);
      else env.load_prog(c, progs[c]);
      env.rt[c].fill_pct = 100;
      env.rt[c].bubble_pct = 0;
    end
    cores_done = 0;
    wr_done = 0;
    fork
      begin
        env.run_cores(cmask);
        cores_done = 1;
      end
      begin
        for (int unsigned i = 0; i < nw; i++) begin
          logic [8:0] v;
          env.wait_sys($urandom_range(gap_max, 20));
          if (cores_done) tp_fail($sformatf("the programs ended before filter write %0d", i));
          v = (i % 2 == 0) ? F_ALL : F_CORES_OFF;
          env.wr(A_REPL_FILTER_TPORT, 32'(v));
          $display("%s: REPL_FILTER_TPORT %03h written at system cycle %0d", name, v,
                   env.ctl.sys_cycles);
        end
        env.wait_sys(200);
        if (cores_done)
          tp_fail("the programs ended within 200 system cycles of the last filter write");
        wr_done = 1;
      end
    join
    tp_filt = F_ALL;
    stop_three();
    cap_decode();
    check_start();
    check_bytes();
    env.rd(env.A_MSINK_STATUS, st);
    env.rd(env.A_MSINK_WPTR, wp);
    if (st[1]) tp_fail($sformatf("MSINK_STATUS %08h: the ring wrapped", st));
    env.mem.get_bytes(RING_BASE, wp, refb);
    $display("%s: reference %0d bytes, port %0d data bytes", name, refb.size(), tdec.bytes.size());
    compare_refilt(refb, nw);
    if (n_sw[1] == 0) tp_fail("no change to 0x1FF seen in the port stream: nothing tested");
    $display("%s: %0d reference words, filter changes seen: %0d to 0x1FF (%0d with the %s), %s",
             name, n_words, n_sw[1], n_rest, "rest of an open chunk replaced",
             $sformatf("%0d to 0x1F0", n_sw[0]));
    env.disable_cores(cmask);
  endtask
endclass
