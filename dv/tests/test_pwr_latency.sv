// test_pwr_latency: the quiesce-latency target of the requirements: a core quiesce is accepted
// within 32 trace-clock cycles of the last retirement while the sink drains (the on-chip
// sink capturing, no backpressure). Per core, +ROUNDS times: a short random stream (1 to
// +MAXLEN events, so that the encoder holds an open message or not), then the SoC lowers
// QREQn at its first controller edge after the last slot; the latency is the number of
// rising trace_clk_i edges after the core-clock edge that took the last valid slot, up to
// and including the edge at which QACCEPTn falls. The other cores stay quiet (the funnel
// serves the flushed core alone). Prints
//   FIGURE quiesce_latency <worst> trace cycles (<config>, ...)
// and fails when the worst exceeds +TARGET (32). The capture gets the full check at the end.
class test_pwr_latency #(
  int RW = 2
) extends test_pwr_base #(RW);

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned rounds;
    int unsigned maxlen;
    int unsigned target;
    int unsigned worst;
    int unsigned best;
    int unsigned sum;
    int unsigned nlat;
    int unsigned worst_core;
    bit [3:0] mask;
    setup();
    rounds = arg_int("ROUNDS", 24);
    maxlen = arg_int("MAXLEN", 40);
    target = arg_int("TARGET", 32);
    mask = all_cores();
    env.clear_expect();
    env.fun_word_t.delete();
    env.fun_rec = 1;
    env.start_capture(0);
    env.enable_cores(mask);
    worst = 0;
    best = '1;
    sum = 0;
    nlat = 0;
    worst_core = 0;
    for (int r = 0; r < rounds; r++) begin
      for (int c = 0; c < env.num_cores; c++) begin
        qres_e res;
        qres_e r2;
        int unsigned lat;
        env.rt[c].gen_random($urandom_range(1, maxlen), env.seed * 977 + r * 4 + c + 1);
        env.rt[c].bubble_pct = (r % 2 == 0) ? 0 : 30;
        env.rt[c].done = 0;
        env.rt[c].run();
        env.note_flush(c, 1);
        q[c].request(res);
        if (res != qch_ctrl_model::QRES_ACCEPT)
          env.fail($sformatf("core %0d: quiesce not accepted (%s)", c, res.name()));
        lat = trace_edges(acc_ret_t[c][$], acc_t[c][$]);
        if (acc_ret_t[c][$] == 0) env.fail($sformatf("core %0d: no retirement seen", c));
        if (lat > worst) begin
          worst = lat;
          worst_core = c;
        end
        if (lat < best) best = lat;
        sum += lat;
        nlat++;
        q[c].wait_cycles($urandom_range(4, 40));
        q[c].exit(r2);
      end
    end
    env.stop_capture();
    env.check_capture(mask);
    for (int c = 0; c < env.num_cores; c++) check_accept_words(c);
    $display("FIGURE quiesce_latency %0d trace cycles (%s, %s)", worst, cfg_name,
             $sformatf("worst of %0d quiesces, core %0d; best %0d, mean %0.1f; target %0d", nlat,
                       worst_core, best, real'(sum) / real'(nlat), target));
    if (worst > target)
      env.fail($sformatf("quiesce latency %0d trace cycles, target %0d", worst, target));
  endtask
endclass
