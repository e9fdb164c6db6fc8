// test_flush: flushes at random points of random streams on every core. The streams are cut
// into +PARTS pieces at random points; between pieces (retirement quiet) one of: FUN_FLUSH of
// all cores with SYNC, without SYNC, of a random subset with SYNC, ITE_FLUSH of one core with
// or without SYNC. With +LIVE=1 the flushes are issued while the cores retire (the model is
// then not used, as the flush point inside the stream is not visible at the ports); there
// each flush with SYNC of a core that retired since its previous one must show as a SYNC_END.
// Full check: a flush with SYNC splits the trace with SYNC_END / SYNC_START into contiguous
// segments; one without SYNC changes no record.
class test_flush #(
  int RW = 2
) extends dts_test #(RW);
  typedef retire_bfm#(RW)::slot_t slot_t;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // One flush of a random kind; returns the cores it flushes with SYNC.
  task one_flush(bit [3:0] mask, output bit [3:0] with_sync);
    int unsigned kind;
    int c;
    bit [3:0] sub;
    kind = $urandom_range(0, 4);
    c = $urandom_range(0, env.num_cores - 1);
    sub = 4'($urandom_range(1, 15)) & mask;
    case (kind)
      0: with_sync = mask;
      2: with_sync = sub;
      3: with_sync = 4'(1 << c);
      default: with_sync = 0;
    endcase
    case (kind)
      0: env.fun_flush(mask, 1);
      1: env.fun_flush(mask, 0);
      2: env.fun_flush(sub, 1);
      3: env.ite_flush(c, 1);
      default: env.ite_flush(c, 0);
    endcase
    $display("flush kind %0d (core %0d)", kind, c);
  endtask

  virtual task run();
    int unsigned n;
    int unsigned parts;
    bit live;
    bit [3:0] mask;
    bit [3:0] ws;
    slot_t full[4][$];
    int unsigned n_sync_flush[4];  // live: flushes with SYNC that must give a SYNC_END
    int unsigned driven_at[4];     // live: events driven at the last such flush
    n = arg_int("N", 2000);
    parts = arg_int("PARTS", 6);
    live = arg_int("LIVE", 0);
    mask = all_cores();
    env.clear_expect();
    if (live) env.use_model = 0;
    env.start_capture(0);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].gen_random(n, env.seed * 5 + c + 1);
      env.rt[c].bubble_pct = 20;
      full[c] = env.rt[c].events;
    end
    if (live) begin
      for (int c = 0; c < 4; c++) begin
        n_sync_flush[c] = 0;
        driven_at[c] = 0;
      end
      fork
        env.run_cores(mask);
      join_none
      for (int p = 0; p < parts; p++) begin
        int unsigned drv[4];
        env.wait_sys($urandom_range(50, 600));
        // A core still retiring when the request is written, with events driven since its
        // last flush with SYNC, has retired instructions for a SYNC_END by then.
        for (int c = 0; c < env.num_cores; c++) drv[c] = env.rt[c].done ? 0 : env.rt[c].n_driven;
        one_flush(mask, ws);
        for (int c = 0; c < env.num_cores; c++) begin
          if (!ws[c] || drv[c] == 0 || drv[c] == driven_at[c]) continue;
          n_sync_flush[c]++;
          driven_at[c] = drv[c];
        end
      end
      for (int c = 0; c < env.num_cores; c++) wait (env.rt[c].done);
    end else begin
      int unsigned cut[4];
      for (int c = 0; c < env.num_cores; c++) cut[c] = 0;
      for (int p = 0; p < parts; p++) begin
        for (int c = 0; c < env.num_cores; c++) begin
          int unsigned e;
          e = (p + 1 == parts) ? full[c].size() : $urandom_range(cut[c], cut[c] + 2 * n / parts);
          if (e > full[c].size()) e = full[c].size();
          env.rt[c].events.delete();
          for (int unsigned i = cut[c]; i < e; i++) env.rt[c].events.push_back(full[c][i]);
          cut[c] = e;
        end
        env.run_cores(mask);
        if (p + 1 < parts) one_flush(mask, ws);
      end
    end
    env.stop_capture();
    env.check_capture(mask);
    if (live) begin
      for (int c = 0; c < env.num_cores; c++) begin
        $display("core %0d: %0d SYNC_END, %0d flushes with SYNC during retirement", c,
                 env.idec[c].n_sync_end, n_sync_flush[c]);
        // The stop adds one more SYNC_END when the core retired after its last flush.
        if (env.idec[c].n_sync_end < n_sync_flush[c])
          env.fail($sformatf(
                   "core %0d: %0d SYNC_END for %0d flushes with SYNC during retirement",
                   c,
                   env.idec[c].n_sync_end,
                   n_sync_flush[c]
                   ));
      end
    end
  endtask
endclass
