// test_pwr_core: quiesce and wake of each core under traffic (doc/pwr.rst, Core quiesce).
// Random streams on every core, cut into +ROUNDS pieces. In each round every core drives its
// piece; one core (round robin, then random) is quiesced as soon as its piece is done while
// the others keep retiring: the SoC lowers its QREQn, waits for the accept, with probability
// +STOP_CLK (percent) stops the core's input clock, keeps the core quiesced for a random
// time (no edge of core_gclk[i], of the encoder's gate or of the core's comparator slices
// meanwhile), restarts the clock and raises QREQn (the wake of a core by a held halt is
// test_pwr_halt's).
// Checks: every request accepted; the full capture check (the model and the pc scoreboard:
// the trace up to each quiesce ends with SYNC_END at the last driven pc and restarts with
// SYNC_START, no packet lost); each accept came after the core's last packet had left the
// funnel (check_accept_words); the accept counters of frame 7.
class test_pwr_core #(
  int RW = 2
) extends test_pwr_base #(RW);
  typedef retire_bfm#(RW)::slot_t slot_t;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned n;
    int unsigned rounds;
    int unsigned stop_pct;
    bit [3:0] mask;
    slot_t full[4][$];
    int unsigned cut[4];
    int unsigned z[5];
    setup();
    for (int i = 0; i < 5; i++) z[i] = 0;
    n = arg_int("N", 1200);
    rounds = arg_int("ROUNDS", 3 * env.num_cores);
    stop_pct = arg_int("STOP_CLK", 50);
    mask = all_cores();
    env.clear_expect();
    env.fun_word_t.delete();
    env.fun_rec = 1;
    env.start_capture(0);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].gen_random(n, env.seed * 13 + c + 1);
      env.rt[c].bubble_pct = 20;
      full[c] = env.rt[c].events;
      cut[c] = 0;
    end
    for (int r = 0; r <= rounds; r++) begin
      int qc;
      qc = (r < 2 * env.num_cores) ? r % env.num_cores : $urandom_range(0, env.num_cores - 1);
      for (int c = 0; c < env.num_cores; c++) begin
        int unsigned e;
        e = (r == rounds) ? full[c].size() : $urandom_range(cut[c], cut[c] + 2 * n / rounds);
        if (e > full[c].size()) e = full[c].size();
        env.rt[c].events.delete();
        for (int unsigned i = cut[c]; i < e; i++) env.rt[c].events.push_back(full[c][i]);
        cut[c] = e;
      end
      if (r == rounds) begin
        env.run_cores(mask);
        break;
      end
      fork
        env.run_cores(mask & ~(4'(1) << qc));
        begin
          qres_e res;
          bit stop_clk;
          env.rt[qc].done = 0;
          env.rt[qc].run();
          stop_clk = ($urandom_range(1, 100) <= stop_pct);
          quiesce_core(qc, stop_clk, $urandom_range(20, 400), res);
          if (res != qch_ctrl_model::QRES_ACCEPT)
            env.fail($sformatf("round %0d: core %0d quiesce not accepted (%s)", r, qc, res.name()));
          $display("round %0d: core %0d quiesced (%0d trace cycles from its last slot)%s", r, qc,
                   trace_edges(acc_ret_t[qc][$], acc_t[qc][$]), stop_clk ? ", clock stopped" : "");
        end
      join
    end
    env.stop_capture();
    env.check_capture(mask);
    for (int c = 0; c < env.num_cores; c++) check_accept_words(c);
    check_counters(z, z);
    for (int c = 0; c < env.num_cores; c++) $display("%s", q[c].summary());
  endtask
endclass
