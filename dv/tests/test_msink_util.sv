// test_msink_util: the write-data utilization target (doc/sink_mem.rst, Utilization; the
// load and the window are defined in doc/testplan.rst, Memory sink). Load: every core
// retires a dense-discontinuity stream (every slot a jump to a random address, two slots per
// cycle in main), far more trace than the funnel drains, so every encoder overflows; the
// memory sink captures alone (the on-chip sink discards) in mode 0 into a 256 KiB ring; the
// slave keeps AWREADY and WREADY high and answers every burst 40 cycles after its last beat
// (+MS_LAT); run with +CLK_EQUAL=1. Window: +WINDOW=<n> system cycles (default 8000),
// starting +WARMUP=<n> cycles (default 1500) after the first write beat; every core must
// still be retiring when it ends. Figure: FIGURE msink_wdata_util, the percentage of window
// cycles with WVALID and WREADY both high; the test fails below +TARGET=<pct> (95). The
// capture is then stopped and checked (addresses, ring content, decode from the oldest data).
// +FIG=<name> renames the figure, +REACH_OUT=<n> fails a run that never had n bursts
// outstanding (for runs at other latencies, with +TARGET=0).
class test_msink_util #(
  int RW = 2
) extends msink_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    bit [3:0] mask;
    int unsigned n;
    int unsigned window;
    int unsigned warmup;
    int unsigned beats;
    longint ws;
    real util;
    int unsigned target;
    logic [31:0] d;
    setup_agent();
    mask = all_cores();
    n = arg_int("N", 30000);
    window = arg_int("WINDOW", 8000);
    warmup = arg_int("WARMUP", 1500);
    target = arg_int("TARGET", 95);
    size = 262144;
    mode = 0;
    env.clear_expect();
    env.use_model = 0;
    start_msink(0);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      gen_dense(c, n, env.seed * 13 + c + 1);
      env.rt[c].fill_pct   = 100;
      env.rt[c].bubble_pct = 0;
    end
    fork
      env.run_cores(mask);
    join_none
    wait (env.mem.n_wbeats != 0);
    ws = env.mem.cyc + warmup;
    wait (env.mem.cyc >= ws + window);
    for (int c = 0; c < env.num_cores; c++)
      if (env.rt[c].done) env.fail($sformatf("core %0d stopped retiring inside the window", c));
    beats = env.mem.beats_between(ws, ws + window);
    util = 100.0 * real'(beats) / real'(window);
    $display(
      "%s: %0d write beats in %0d cycles from slave cycle %0d, %0d bursts, most %0d outstanding",
      name, beats, window, ws, env.mem.n_aw, env.mem.max_outstanding);
    $display("FIGURE %s %.2f", arg_str("FIG", "msink_wdata_util"), util);
    if (env.mem.max_outstanding < arg_int("REACH_OUT", 0))
      env.fail($sformatf(
               "at most %0d bursts outstanding, the run must reach %0d",
               env.mem.max_outstanding,
               arg_int(
                 "REACH_OUT", 0
               )
               ));
    for (int c = 0; c < env.num_cores; c++) wait (env.rt[c].done);
    env.wait_sys(8);
    for (int c = 0; c < env.num_cores; c++) begin
      env.rd(env.ite_addr(c, env.O_ITE_OVF), d);
      if (d == 0) env.fail($sformatf("core %0d never overflowed: the load is not full", c));
    end
    env.msink_stop(mode);
    // A dense stream ends in overflow: after the last OVERFLOW no instruction retires, so no
    // SYNC_START and no SYNC_END follow (doc/stream.rst, Overflow); the end is not checked.
    check_ring(mask, 1, 0, 0);
    if (util < real'(target))
      env.fail($sformatf("write-data utilization %.2f %%, target at least %0d %%", util, target));
  endtask
endclass
