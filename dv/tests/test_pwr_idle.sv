// test_pwr_idle: subsystem idle and every wake source (doc/pwr.rst, Subsystem quiesce, Wake
// and QACTIVE). For each wake in +WAKES (default all of those below): random
// traffic on every core, retirement quiet, the SoC requests the subsystem quiesce, which must
// be accepted; over an idle window no clock the block gates may have an edge (clock monitor)
// while the input clocks and TCK run, and QACTIVE stays low. Then the wake:
// - tap: a debug-access read through JTAG (PWR_CTRL); QACTIVE rises, the SoC exits, the read
//   completes with the right data;
// - halt: core 0 halts by itself (its halted input rises); QACTIVE rises, the SoC exits; the
//   core is resumed through RC_CMD after the exit;
// - qch: the SoC lowers core 0's QREQn; QACTIVE rises, the SoC exits the subsystem; the core
//   quiesce then completes (accept) and the core exits;
// - apb: an APB read of PWR_CTRL; QACTIVE rises; the access completes only after the SoC has
//   raised QREQn (PREADY low meanwhile), with the right data;
// - tap_off: the TAP wake disabled in PWR_WAKE_EN: a JTAG read during the stop leaves QACTIVE
//   low over a second idle window; the SoC exits by itself and the read completes;
// - self: no wake source; the SoC exits after the window;
// - tap_stop, halt_stop: tap and halt with the system and trace input clocks stopped by the
//   SoC after the accept (QACTIVE needs no clock; the SoC restarts the clocks before it raises
//   QREQn);
// - busy: a halt handshake open on core 0 when the SoC requests: the accept comes only after
//   the handshake closed; core 0 is resumed after the exit.
// The timestamp must not count the stopped time (TS_VALUE before and after each stop). At the
// end the whole capture gets the full check (each stop flushes every core with SYNC).
class test_pwr_idle #(
  int RW = 2
) extends test_pwr_base #(RW);

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // Random pieces on every core.
  task traffic(int unsigned n, int unsigned seed);
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].gen_random($urandom_range(n / 2, n), seed * 8 + c + 1);
      env.rt[c].bubble_pct = 25;
    end
    env.run_cores(all_cores());
  endtask

  // Waits up to n controller cycles in Q_STOPPED for QACTIVE.
  task expect_active(string why, int unsigned n = 2000);
    bit seen;
    q[SYS].wait_active(n, seen);
    if (!seen)
      env.fail($sformatf("subsystem stopped, %s: QACTIVE not high within %0d cycles", why, n));
  endtask

  task read_ts(output longint v);
    logic [31:0] lo;
    logic [31:0] hi;
    env.rd(env.A_TS_VALUE_LO, lo);
    env.rd(env.A_TS_VALUE_HI, hi);
    v = {hi[15:0], lo};
  endtask

  virtual task run();
    string wakes[$];
    bit [3:0] mask;
    int unsigned window;
    int unsigned k;
    setup();
    split(arg_str("WAKES", "tap,halt,qch,apb,tap_off,self,tap_stop,halt_stop,busy"), wakes);
    window = arg_int("WINDOW", 400);
    mask = all_cores();
    env.clear_expect();
    env.fun_word_t.delete();
    env.fun_rec = 1;
    env.start_capture(0);
    env.enable_cores(mask);
    k = 0;
    foreach (wakes[w]) begin
      qres_e res;
      qres_e r2;
      longint ts0;
      longint ts1;
      time t0;
      time t1;
      int unsigned stopped;
      int unsigned elapsed;
      string wk;
      bit stopclk;
      wk = wakes[w];
      stopclk = 0;
      if (wk.len() > 5 && wk.substr(wk.len() - 5, wk.len() - 1) == "_stop") begin
        stopclk = 1;
        wk = wk.substr(0, wk.len() - 6);
      end
      traffic(300, env.seed * 101 + k);
      k++;
      if (wk == "tap_off") begin
        env.wr(A_PWR_WAKE_EN, 32'hE);
        env.wait_sys(8);
      end
      if (wk == "busy") begin
        // A halt handshake open on core 0 (the core takes 200 to 300 cycles to halt): the stop
        // waits for it, the accept comes after the handshake closed.
        env.rc[0].halt_dly_min = 200;
        env.rc[0].halt_dly_max = 300;
        env.wr(A_RC_CMD0, 32'h1);
        env.wait_sys(20);
      end
      read_ts(ts0);
      t0 = $time;
      request_sys(res);
      if (res != qch_ctrl_model::QRES_ACCEPT)
        env.fail($sformatf("%s: subsystem quiesce not accepted (%s)", wk, res.name()));
      if (wk == "busy") begin
        int unsigned nh;
        nh = env.rc[0].hs_q.size();
        if (nh == 0 || env.rc[0].hs_q[nh-1].t_rel == 0 ||
            env.rc[0].hs_q[nh-1].t_rel > acc_t[SYS][$])
          env.fail($sformatf(
                   "subsystem accepted at %0t with core 0's halt handshake open", acc_t[SYS][$]));
        env.rc[0].halt_dly_min = 0;
        env.rc[0].halt_dly_max = 4;
      end
      if (stopclk) q[SYS].stop_clock();
      idle_window(window);
      case (wk)
        "tap": begin
          logic [31:0] d;
          logic [2:0] jst;
          fork
            env.jtag.read(A_PWR_CTRL, d, jst);
            begin
              expect_active("debug-access read");
              q[SYS].wait_cycles($urandom_range(1, 40));
              q[SYS].exit(r2);
            end
          join
          if (jst != 3'b001 || d != 32'h7)
            env.fail($sformatf("JTAG read of PWR_CTRL after the wake: status %0b data %08h", jst, d
                     ));
        end
        "halt": begin
          logic [31:0] d;
          env.rc[0].halt_self();
          expect_active("core 0 halted");
          q[SYS].wait_cycles($urandom_range(1, 40));
          q[SYS].exit(r2);
          env.rc[0].wait_halted();
          env.wr(A_RC_CMD0, 32'h2);
          env.rc[0].wait_running();
          env.rd(A_RC_STATUS0, d);
          $display("%s: core 0 halted during the stop and resumed after it (RC_STATUS %08h)", name,
                   d);
        end
        "qch": begin
          qres_e rc;
          qres_e rc2;
          env.note_flush(0, 1);
          fork
            q[0].request(rc);
            begin
              expect_active("core 0 QREQn fell");
              q[SYS].wait_cycles($urandom_range(1, 40));
              q[SYS].exit(r2);
            end
          join
          if (rc != qch_ctrl_model::QRES_ACCEPT)
            env.fail($sformatf("core 0 quiesce requested during the stop: %s", rc.name()));
          q[0].wait_cycles($urandom_range(10, 100));
          q[0].exit(rc2);
        end
        "apb": begin
          logic [31:0] d;
          time t_done;
          int unsigned w0;
          w0 = env.apb.n_wait_cycles;
          fork
            begin
              env.rd(A_PWR_CTRL, d);
              t_done = $time;
            end
            begin
              expect_active("APB select");
              q[SYS].wait_cycles($urandom_range(10, 60));
              q[SYS].exit(r2);
            end
          join
          if (t_done <= q[SYS].t_exit)
            env.fail(
              $sformatf(
              "APB read during the stop completed at %0t, QREQn rose at %0t", t_done, q[SYS].t_exit
              ));
          if (d != 32'h7) env.fail($sformatf("APB read of PWR_CTRL after the wake: %08h", d));
          $display("%s: APB read waited %0d cycles with PREADY low", name,
                   env.apb.n_wait_cycles - w0);
        end
        "tap_off": begin
          logic [31:0] d;
          logic [2:0] jst;
          fork
            env.jtag.read(A_PWR_CTRL, d, jst);
            begin
              idle_window(window, 0);
              q[SYS].exit(r2);
            end
          join
          if (jst != 3'b001 || d != 32'h7)
            env.fail($sformatf("JTAG read after the exit: status %0b data %08h", jst, d));
          wait_all_run();
          env.wr(A_PWR_WAKE_EN, 32'hF);
        end
        "busy": begin
          q[SYS].exit(r2);
          env.wr(A_RC_CMD0, 32'h2);
          env.rc[0].wait_running();
        end
        default: begin
          q[SYS].exit(r2);
        end
      endcase
      read_ts(ts1);
      t1 = $time;
      stopped = trace_edges(acc_t[SYS][$], q[SYS].t_exit);
      elapsed = trace_edges(t0, t1);
      $display(
        "%s: wake by %s%s; timestamp advanced %0d over %0d trace cycles, %0d of them stopped",
        name, wk, stopclk ? " (input clocks stopped)" : "", ts1 - ts0, elapsed, stopped);
      if (ts1 - ts0 > elapsed - stopped + 16)
        env.fail($sformatf(
                 "timestamp advanced %0d over %0d trace cycles with %0d stopped",
                 ts1 - ts0,
                 elapsed,
                 stopped
                 ));
      // It held at most from the request to the return to Q_RUN.
      if (ts1 - ts0 + trace_edges(req_t[SYS][$], q[SYS].t_run) + 16 < elapsed)
        env.fail($sformatf("timestamp advanced only %0d over %0d trace cycles", ts1 - ts0, elapsed
                 ));
    end
    traffic(300, env.seed * 101 + k);
    env.stop_capture();
    env.check_capture(mask);
    $display("%s", q[SYS].summary());
  endtask
endclass
