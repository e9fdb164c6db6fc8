// test_tport_random: +CAPTURES captures (default 6), each with a random active width (1 to
// TP_MAX_W), framing, port source filter (0x1FF, 0 or a random mask), a random set of cores
// retiring random streams of +N events (bubbles, partly filled cycles; the narrow widths
// back-pressure the funnel through the port) and, for a flush end, a random set of taps on
// the dma profile. Each capture ends in one of (+END=flush|disable|reset|mix, default mix):
// - flush: stop with flush of the port and the sink; the port's words equal the filtered
//   sink stream, the port's stream passes the full check for its sources (capture_port),
//   except that a trace may end inside an overflow (the narrow widths back-pressure the
//   sources up to the stop) instead of with the SYNC_END of the last pc;
// - disable: EN cleared while the cores retire; the port's words are the first words of the
//   filtered sink stream, TP_BYTES counts them and the cut word (check_disable_bytes; this
//   one check is left out with +DIS_BYTES=0); the sink, not held back by the disabled port,
//   passes the full check (its trace may end inside an overflow);
// - reset: the subsystem reset while the cores retire; frame 10 then reads its reset values,
//   the pins are 0 (tport_capture checks them through the reset), and the next capture passes.
class test_tport_random #(
  int RW = 2
) extends tport_test #(RW);
  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w);
    super.new(env, name, tpc, tp_max_w);
  endfunction

  function logic [8:0] pick_filter();
    int unsigned r;
    r = $urandom_range(9, 0);
    if (r < 4) return 9'h1FF;
    if (r < 5) return 9'h000;
    return 9'($urandom());
  endfunction

  virtual task run();
    int unsigned ncap;
    int unsigned n;
    string end_arg;
    read_cfg();
    check_config();
    ncap = arg_int("CAPTURES", 6);
    n = arg_int("N", 3000);
    end_arg = arg_str("END", "mix");
    for (int k = 0; k < int'(ncap); k++) begin
      int unsigned l;
      int unsigned ct;
      logic [8:0] filt;
      bit [3:0] cmask;
      bit [3:0] tmask;
      string progs[4];
      string kind;
      l = $urandom_range(max_lw, 0);
      ct = $urandom_range(1, 0);
      filt = pick_filter();
      cmask = 4'($urandom_range(15, 1)) & all_cores();
      if (cmask == 0) cmask = 1;
      kind = end_arg;
      if (kind == "mix") begin
        int unsigned r;
        r = $urandom_range(9, 0);
        kind = (r < 6) ? "flush" : (r < 8) ? "disable" : "reset";
      end
      // The last capture always ends with a flush (a reset leaves nothing checked after it).
      if (k + 1 == int'(ncap) && kind == "reset") kind = "flush";
      // Disable and reset captures are read after the capture: shorter streams.
      for (int c = 0; c < env.num_cores; c++)
      progs[c] = $sformatf("random:%0d", (kind == "flush") ? n : n / 6);
      tmask = (kind == "flush") ? 4'($urandom_range(15, 0)) & all_taps() : 4'h0;
      $display("%s: capture %0d: WIDTH %0d, %s, filter %03h, cores %b, taps %b, end %s", name, k,
               l, ct ? "control pin" : "continuous", filt, cmask, tmask, kind);
      env.seed = env.seed + 7;
      if (kind == "flush") begin
        capture_port(l, ct, filt, cmask, progs, tmask, arg_int("PIECE", 512), 1, 0);
      end else if (kind == "disable") begin
        capture_disable(l, ct, filt, cmask, progs);
      end else begin
        capture_reset(l, ct, filt, cmask, progs);
      end
    end
  endtask

  // Drives the loaded streams; after a random part of them, do_what: 0 clears EN, 1 resets.
  task run_and(bit [3:0] cmask, int unsigned what);
    int unsigned waits;
    int unsigned at;
    for (int c = 0; c < env.num_cores; c++) if (cmask[c]) env.rt[c].done = 0;
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int cc = c;
      if (cmask[cc])
        fork
          env.rt[cc].run();
        join_none
    end
    at = $urandom_range(env.rt[0].events.size() / 2 + 1, 16);
    waits = 0;
    for (int c = 0; c < env.num_cores; c++) begin
      if (!cmask[c]) continue;
      while (env.rt[c].n_driven < at && !env.rt[c].done) begin
        env.wait_sys(1);
        waits++;
        if (waits > 400000) tp_fail("the streams did not progress");
      end
      break;
    end
    if (what == 0) begin
      // The disable cuts a running stream: at least 8 data words sent first (TP_BYTES, live
      // while EN is 1), unless the streams end before.
      logic [31:0] b;
      bit left;
      do begin
        env.rd(A_TP_BYTES, b);
        left = 0;
        for (int c = 0; c < env.num_cores; c++) if (cmask[c] && !env.rt[c].done) left = 1;
        if (b < 32'(8 * nb) && left) env.wait_sys(20);
      end while (b < 32'(8 * nb) && left);
      env.wr(A_TP_CTRL, 0);
    end else begin
      env.reset_dut(64);
    end
    for (int c = 0; c < env.num_cores; c++) if (cmask[c]) wait (env.rt[c].done);
    env.wait_sys(8);
  endtask

  task capture_disable(int unsigned l, int unsigned ct, logic [8:0] filt, bit [3:0] cmask,
                       string progs[4]);
    logic [31:0] st;
    logic [31:0] v;
    capture_begin(l, ct, filt, cmask, progs, 0);
    // The whole stream must fit the sink unread: run() loads short streams.
    run_and(cmask, 0);
    wait_status(S_TP_ON, 0, st);
    env.stop_capture();
    cap_decode();
    // A disable before the first TP_SYNC was whole leaves a capture without a pattern.
    if (tdec.aligned_cyc >= 0 || ct != 0) check_start();
    else $display("%s: the port was disabled before its first TP_SYNC", name);
    if (tdec.aligned_cyc < 0) begin
      // Fill words (0 bits), then possibly the first TP_SYNC cut by the disable before its
      // terminator (1 bits only).
      bit ones;
      ones = 0;
      foreach (tpc.rise[c]) begin
        if (!tpc.en[c]) continue;
        for (int j = 0; j < 2 * int'(w); j++) begin
          bit b;
          b = (j < int'(w)) ? tpc.rise[c][j] : tpc.fall[c][j-w];
          if (ones && !b)
            tp_fail($sformatf("cycle %0d: a 0 bit after 1 bits in a capture without a pattern", c));
          ones = ones | b;
        end
      end
    end
    env.rd(A_TP_BYTES, v);
    read_sink_rest();
    compare_port(1);
    if (arg_int("DIS_BYTES", 1) != 0) check_disable_bytes(v);
    env.sdec.take_bytes(sink_raw, 0);
    env.check_capture(cmask, 0, 0, 0, 1);
    env.disable_cores(cmask);
    tcov.sample_end(tport_coverage::E_DISABLE, ct);
  endtask

  // TP_BYTES after a disable (doc/tport.rst, Disable): the data words sent, the cut word
  // included (also one cut before its first beat reached the pins). The decoder leaves the end
  // of such a capture undecided: a run of all-ones words that no word ends (data words, or
  // the start of a pattern the disable cut) and the bits of the cut word. So TP_BYTES counts
  // the decoded words, then the next k undecided ones, k at most tail_ones + 1; each of the
  // k is the next word of the filtered sink stream (the all-ones words all 0xFF there, the
  // cut word beginning with its bits on the pins).
  function void check_disable_bytes(logic [31:0] v);
    int unsigned extra;
    int unsigned n;
    n = tdec.n_words;
    if (v % nb != 0 || v / nb < n) begin
      tp_fail($sformatf("TP_BYTES %0d after the disable, the port sent %0d whole data words", v, n
              ));
      return;
    end
    extra = v / nb - n;
    if (extra > tdec.tail_ones + 1) begin
      tp_fail($sformatf(
              "TP_BYTES %0d after the disable: %0d data words decoded, %0d %s %0d bits of a %s",
              v,
              n,
              tdec.tail_ones,
              "all-ones words undecided at the end and",
              tdec.cut_bits.size(),
              "cut word"
              ));
      return;
    end
    for (int unsigned k = 0; k < extra; k++) begin
      int unsigned base;
      base = (n + k) * nb;
      if (base + nb > port_exp.size()) begin
        tp_fail($sformatf("TP_BYTES %0d counts word %0d, past the filtered sink stream", v, n + k));
        return;
      end
      if (k < tdec.tail_ones) begin
        for (int unsigned i = 0; i < nb; i++)
        if (port_exp[base+i] != 8'hFF)
          tp_fail($sformatf(
                  "TP_BYTES %0d counts the all-ones word %0d, the filtered sink stream has %02h %s",
                  v,
                  n + k,
                  port_exp[base+i],
                  "in it"
                  ));
      end else begin
        foreach (tdec.cut_bits[i])
        if (tdec.cut_bits[i] != port_exp[base+i/8][i%8])
          tp_fail($sformatf(
                  "TP_BYTES %0d counts the cut word %0d, whose bit %0d on the pins differs %s",
                  v,
                  n + k,
                  i,
                  "from the filtered sink stream"
                  ));
      end
    end
    $display("%s: TP_BYTES %0d after the disable: %0d data words decoded, %0d of %0d %s %0d bits)",
             name, v, n, extra, tdec.tail_ones + 1,
             "undecided words at the end counted (all-ones words, then the cut word with",
             tdec.cut_bits.size());
  endfunction

  task capture_reset(int unsigned l, int unsigned ct, logic [8:0] filt, bit [3:0] cmask,
                     string progs[4]);
    capture_begin(l, ct, filt, cmask, progs, 0);
    run_and(cmask, 1);
    env.draining = 0;
    env.rd_expect(A_TP_CTRL, 0, "TP_CTRL after reset");
    env.rd_expect(A_TP_BYTES, 0, "TP_BYTES after reset");
    env.rd_expect(A_TP_SYNC_PERIOD, 8192, "TP_SYNC_PERIOD after reset");
    env.rd_expect(A_TP_POST_COUNT, 0, "TP_POST_COUNT after reset");
    env.rd_expect(A_TP_PAT_COUNT, 0, "TP_PAT_COUNT after reset");
    env.rd_expect(A_REPL_FILTER_SRAM, 32'h1FF, "REPL_FILTER_SRAM after reset");
    env.rd_expect(A_REPL_FILTER_MEM, 32'h1FF, "REPL_FILTER_MEM after reset");
    env.rd_expect(A_REPL_FILTER_TPORT, 32'h1FF, "REPL_FILTER_TPORT after reset");
    // DRAINED (bit 6) may already show the empty port in a refreshed snapshot.
    begin
      logic [31:0] st;
      env.rd(A_TP_STATUS, st);
      if ((st & ~32'h40) != 0) tp_fail($sformatf("TP_STATUS %08h after reset", st));
    end
    wait_tp(32);
    tpc.stop();
    if (tpc.n_errors != 0) tp_fail({"pins through the reset: ", tpc.first_error});
    for (int c = tpc.rise.size() - 16; c < tpc.rise.size(); c++)
      if (tpc.en[c]) tp_fail("tp_clk_en high after the reset");
    tcov.sample_end(tport_coverage::E_RESET, ct);
  endtask
endclass
