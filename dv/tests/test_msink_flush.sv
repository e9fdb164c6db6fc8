// test_msink_flush: the final burst of a stop. +CAPTURES=<n> short captures on core 0, each a
// random stream of a random length (+NMIN, +NMAX events), stopped with MSINK_CTRL.STOP into a
// cleared memory. Each capture must end with a short final burst unless the stream ends on a
// 128-byte block: AWLEN = the beats left, WSTRB 0xFF on every beat but, with FUNNEL_W 32 and
// an odd number of words, 0x0F on the last (msink_test.check_bursts); MSINK_WPTR at the exact
// stream length; no byte written past the stream in its last block; the ring decodes whole.
// Fails when no capture ended with a short burst (with FUNNEL_W 32: with a half beat).
class test_msink_flush #(
  int RW = 2
) extends msink_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned ncap;
    int unsigned n_short;
    int unsigned n_half;
    setup_agent();
    ncap = arg_int("CAPTURES", 6);
    size = 65536;
    n_short = 0;
    n_half = 0;
    for (int k = 0; k < ncap; k++) begin
      string progs[4];
      axi_burst_rec b;
      int unsigned len;
      int unsigned tail;
      progs[0] = $sformatf("random:%0d", $urandom_range(arg_int("NMIN", 40), arg_int("NMAX", 900)));
      env.mem.clear_mem();
      mode = 0;
      env.seed = env.seed + 1;
      capture_msink(4'b0001, progs, 1);
      check_pcs(4'b0001, progs, 1);
      env.disable_cores(4'b0001);
      b = env.mem.bursts[env.mem.bursts.size()-1];
      len = check_bursts();
      tail = (len % 128 == 0) ? 0 : 128 - len % 128;
      if (env.mem.count_written(base + addr_t'(len), tail) != 0)
        env.fail($sformatf("capture %0d: bytes written past the stream end %0d", k, len));
      if (b.len != 15) n_short++;
      if (b.strb[b.strb.size()-1] != 8'hFF) n_half++;
      $display("%s: capture %0d: %0d bytes, final burst %0d beats, last WSTRB %02h", name, k, len,
               b.beats(), b.strb[b.strb.size()-1]);
    end
    $display("%s: %0d of %0d captures ended with a short burst, %0d with a half beat", name,
             n_short, ncap, n_half);
    if (n_short == 0) env.fail("no capture ended with a short final burst");
    if (wb == 4 && n_half == 0) env.fail("no capture ended with a half beat (FUNNEL_W 32)");
  endtask
endclass
