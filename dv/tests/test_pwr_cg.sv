// test_pwr_cg: idle gating of the sources (doc/pwr.rst, Idle gating of sources), with
// PWR_SRC_IDLE = +SRC_IDLE (default drawn from 2..40).
// - On-chip sink: after the last funnel word of a burst the sink's gated clock (sink_gclk)
//   runs PWR_SRC_IDLE more cycles (a small allowance for the replicator register and the
//   gate's latch) and then stops until the next word; PWR_STATUS[17] shows it closed. Bursts
//   of retirement with idle gaps around PWR_SRC_IDLE cycles, so that words arrive on the
//   cycle the gate opens: nothing lost (full capture check at the end).
// - Memory sink (not capturing, so idle): its gated clock stops after PWR_SRC_IDLE cycles
//   (PWR_STATUS[18]); a register access of frame 4 after random idle times, each around the
//   closing cycle, returns the value written last (the frame's request wakes the gate).
// - SRC_CG_EN clear: both sink gates and the encoders' own gates stay open (their gated
//   clocks have as many edges as their parents over a window), although ITE_CLKGATE enables
//   gating after 16 idle cycles.
class test_pwr_cg #(
  int RW = 2
) extends test_pwr_base #(RW);

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // Clock-monitor window of n trace-clock edges, opened now.
  task window_trace(int unsigned n);
    env.cmon.start();
    repeat (n) @(posedge env.ctl.trace_clk);
    env.cmon.stop();
  endtask

  virtual task run();
    int unsigned idle;
    bit [3:0] mask;
    logic [31:0] d;
    logic [31:0] last_size;
    int unsigned worst_over;
    setup();
    idle = arg_int("SRC_IDLE", $urandom_range(2, 40));
    mask = all_cores();
    wait_all_run();
    env.wr(A_PWR_SRC_IDLE, idle);
    $display("%s: PWR_SRC_IDLE %0d", name, idle);
    env.clear_expect();
    env.fun_word_t.delete();
    env.fun_rec = 1;
    env.start_capture(0);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) gen_full(c, 2000, env.seed * 31 + c + 1, 10);
    // On-chip sink: bursts, then a window after the last word.
    worst_over = 0;
    for (int b = 0; b < 12; b++) begin
      int c;
      time t_win;
      time t_last;
      int unsigned n_before;
      longint e;
      c = b % env.num_cores;
      next_slice(c, $urandom_range(4, 60));
      env.rt[c].run();
      // Let the encoder's message out (idle close) and the funnel drain: the sink then idles.
      env.ite_flush(c, 0);
      t_win = $time;
      window_trace(3 * idle + 200);
      if (env.fun_word_t.size() == 0) env.fail("no funnel word");
      t_last = env.fun_word_t[$];
      n_before = (t_last > t_win) ? trace_edges(t_win, t_last) : 0;
      e = edges_of("sink_gclk");
      $display("burst %0d: sink_gclk %0d edges in the window, %0d up to the last word", b, e,
               n_before);
      // Open for PWR_SRC_IDLE cycles after the last word (when it came inside the window),
      // closed after that.
      if (e > n_before + idle + 6 || (t_last > t_win && e + 2 < idle))
        env.fail($sformatf(
                 {
                   "on-chip sink: %0d gated edges in the window, the last word at ",
                   "edge %0d, PWR_SRC_IDLE %0d"
                 },
                 e,
                 n_before,
                 idle
                 ));
      if (e > n_before + idle && e - n_before - idle > worst_over) worst_over = e - n_before - idle;
      env.rd(A_PWR_STATUS, d);
      if (!d[17]) env.fail($sformatf("PWR_STATUS %08h: idle on-chip sink not gated", d));
    end
    // Bursts with gaps around the closing cycle on every core at once.
    for (int b = 0; b < 8; b++) begin
      run_slices(mask, $urandom_range(2, 30));
      repeat ($urandom_range(idle / 2, 2 * idle + 4)) @(posedge env.ctl.trace_clk);
    end
    // Memory sink: idle (not capturing); its frame's accesses wake its gate.
    last_size = 32'h0000_1000;
    env.wr(env.A_MSINK_SIZE, last_size);
    for (int i = 0; i < 10; i++) begin
      int unsigned w;
      w = (i < 5) ? idle + i - 2 : $urandom_range(0, 3 * idle);
      repeat (w) @(posedge env.ctl.sys_clk);
      if (i % 2 == 0) begin
        last_size = 32'h1000 << $urandom_range(0, 8);
        env.wr(env.A_MSINK_SIZE, last_size);
      end else begin
        env.rd_expect(env.A_MSINK_SIZE, last_size, "MSINK_SIZE read through the idle gate");
      end
    end
    env.cmon.start();
    repeat (idle + 100) @(posedge env.ctl.sys_clk);
    env.cmon.stop();
    if (edges_of("msink_gclk") > idle + 6)
      env.fail($sformatf(
               "memory sink idle: %0d gated edges in %0d cycles, PWR_SRC_IDLE %0d",
               edges_of(
                 "msink_gclk"
               ),
               idle + 100,
               idle
               ));
    env.rd(A_PWR_STATUS, d);
    if (!d[18]) env.fail($sformatf("PWR_STATUS %08h: idle memory sink not gated", d));
    env.rd_expect(env.A_MSINK_SIZE, last_size, "MSINK_SIZE after the idle window");
    // SRC_CG_EN clear: every source gate stays open.
    env.wr(A_PWR_CTRL, 32'h3);
    env.wait_sys(16);
    window_trace(200);
    if (edges_of("sink_gclk") != edges_of("trace_gclk"))
      env.fail($sformatf(
               "SRC_CG_EN clear: sink_gclk %0d edges, trace_gclk %0d",
               edges_of(
                 "sink_gclk"
               ),
               edges_of(
                 "trace_gclk"
               )
               ));
    if (edges_of("msink_gclk") != edges_of("sys_gclk"))
      env.fail($sformatf(
               "SRC_CG_EN clear: msink_gclk %0d edges, sys_gclk %0d",
               edges_of(
                 "msink_gclk"
               ),
               edges_of(
                 "sys_gclk"
               )
               ));
    if (arg_int("ENC", 1) != 0) begin
      for (int c = 0; c < env.num_cores; c++) begin
        if (edges_of($sformatf("ite[%0d]", c)) != edges_of($sformatf("core_gclk[%0d]", c)))
          env.fail($sformatf(
                   "SRC_CG_EN clear: idle encoder %0d gated (%0d of %0d edges)",
                   c,
                   edges_of(
                     $sformatf("ite[%0d]", c)
                   ),
                   edges_of(
                     $sformatf("core_gclk[%0d]", c)
                   )
                   ));
      end
    end
    env.wr(A_PWR_CTRL, 32'h7);
    env.stop_capture();
    env.check_capture(mask);
    $display("%s: sink gate closed at most %0d cycles after PWR_SRC_IDLE %0d", name, worst_over,
             idle);
  endtask
endclass
