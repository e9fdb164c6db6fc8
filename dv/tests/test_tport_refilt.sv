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
//   0x1FF): the filter may change only between words, and a word is explained by one of the
//   two filters applied to the model's state (the open chunk keeps the decision of its ID
//   byte, so the rest of a chunk opened under 0x1F0 stays replaced under 0x1FF); a word that
//   neither explains fails the run, and so does a port word left over or missing;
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

  function void copy_state(repl_filter_model src, repl_filter_model dst);
    dst.in_chunk = src.in_chunk;
    dst.keep = src.keep;
    dst.left = src.left;
    dst.want_len = src.want_len;
    dst.tsn = src.tsn;
    dst.n_omitted = src.n_omitted;
    dst.n_replaced = src.n_replaced;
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

  // The port's words against the reference word by word, each under 0x1F0 or 0x1FF.
  function void compare_refilt(const ref byte unsigned refb[$]);
    repl_filter_model mf;
    repl_filter_model mg;
    logic [8:0] f;
    logic [8:0] g;
    int unsigned op;
    mf = new();
    mg = new();
    f = F_CORES_OFF;
    op = 0;
    for (int unsigned p = 0; p + nb <= refb.size(); p += nb) begin
      byte unsigned wd[$];
      byte unsigned rf[$];
      byte unsigned rg[$];
      bit ok_f;
      bit ok_g;
      bit take_g;
      wd.delete();
      for (int unsigned b = 0; b < nb; b++) wd.push_back(refb[p+b]);
      g = (f == F_ALL) ? F_CORES_OFF : F_ALL;
      copy_state(mf, mg);
      mf.filter(wd, nb, f, rf);
      mg.filter(wd, nb, g, rg);
      ok_f = fits(rf, op);
      ok_g = fits(rg, op);
      n_words++;
      // Both fit only when they are the same or one leaves the word out: a written word
      // that equals the port's next word is taken over a left-out one.
      take_g = ok_g && (!ok_f || (rf.size() == 0 && rg.size() != 0));
      if (!ok_f && !ok_g)
        tp_fail($sformatf(
                "reference word %0d (%s): port word at data byte %0d %s; %s %03h %s, %03h %s",
                p / nb,
                hex(
                  wd
                ),
                op,
                port_word(
                  op
                ),
                "filter",
                f,
                hex(
                  rf
                ),
                g,
                hex(
                  rg
                )
                ));
      if (take_g) begin
        // The filter changed at this word. With g 0x1FF: a core chunk opens here (its ID byte
        // is the first byte where the two results differ); replaced bytes before it are the
        // rest of a chunk opened under 0x1F0.
        n_sw[g==F_ALL]++;
        if (g == F_ALL && rf.size() != 0) begin
          int first;
          first = -1;
          for (int b = 0; b < int'(nb) && first < 0; b++) if (rf[b] != rg[b]) first = b;
          for (int b = 0; b < first; b++)
          if (rg[b] == 8'h00 && wd[b] != 8'h00) begin
            n_rest++;
            break;
          end
        end else if (g == F_ALL) begin
          // Left out under 0x1F0: every non-pad byte was replaced, and the first byte kept
          // under 0x1FF is the ID byte; replaced bytes before it are the open chunk's rest.
          int first;
          first = -1;
          for (int b = 0; b < int'(nb) && first < 0; b++) if (rg[b] != 8'h00) first = b;
          for (int b = 0; b < first; b++)
          if (wd[b] != 8'h00) begin
            n_rest++;
            break;
          end
        end
        $display("%s: reference word %0d: filter %03h from here (%s -> %s)", name, p / nb, g, hex(
                 rf), hex(rg));
        copy_state(mg, mf);
        f = g;
        op += rg.size();
      end else begin
        op += rf.size();
      end
    end
    if (op != tdec.bytes.size())
      tp_fail($sformatf(
              "the port sent %0d data bytes, the reference under the filters gives %0d",
              tdec.bytes.size(),
              op
              ));
    if (f != F_ALL) tp_fail($sformatf("the port stream ends under filter %03h, not 0x1FF", f));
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
    compare_refilt(refb);
    if (n_sw[1] == 0) tp_fail("no change to 0x1FF seen in the port stream: nothing tested");
    $display("%s: %0d reference words, filter changes seen: %0d to 0x1FF (%0d with the %s), %s",
             name, n_words, n_sw[1], n_rest, "rest of an open chunk replaced",
             $sformatf("%0d to 0x1F0", n_sw[0]));
    env.disable_cores(cmask);
  endtask
endclass
