// test_pwr_race: the corner case of the requirements "a halt request racing a core's quiesce"
// (doc/ctm.rst, Halt against quiesce), swept cycle by cycle. For each core of +RCORES
// (default core 0) and each offset d from +D_LO to +D_HI system cycles (default -12..24): the
// APB write of RC_CMD.HALT starts d system cycles after the SoC starts its QREQn fall (before
// it when d < 0), so that the halt event and the quiesce meet in the hub at every relative
// cycle across the window. Exactly one wins, and neither hangs:
// - halt done first (the halt handshake closed before the quiesce was decided): the quiesce
//   of the halted core is accepted with no wake;
// - halt first: the quiesce is denied, the core halts, software resumes it;
// - quiesce first: the quiesce is accepted, the hub holds the halt and raises QACTIVE, the SoC
//   exits, the halt reaches the core only after QACCEPTn rose, the core halts, software
//   resumes it.
// Between offsets the core retires a short piece, from +PIECE_DELAY system cycles (default 0)
// after the core runs again; the capture gets the full check (no trace lost). The deny and
// the held halt must both appear in the sweep (the window was crossed).
// Prints FIGURE race_window with the offsets of each outcome.
class test_pwr_race #(
  int RW = 2
) extends test_pwr_base #(RW);

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function logic [16:0] rc_addr(int c, logic [16:0] a0);
    return a0 + 17'(16 * c);
  endfunction

  virtual task run();
    bit [3:0] mask;
    bit [3:0] rcores;
    int d_lo;
    int d_hi;
    int unsigned piece_delay;
    setup();
    mask = all_cores();
    rcores = 4'(arg_int("RCORES", 1)) & mask;
    d_lo = -int'(arg_int("D_NEG", 12));
    d_hi = arg_int("D_HI", 24);
    piece_delay = arg_int("PIECE_DELAY", 0);
    env.clear_expect();
    env.fun_word_t.delete();
    env.fun_rec = 1;
    env.start_capture(0);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      int n_halt_first;
      int n_q_first;
      int n_done_first;
      string s_halt;
      string s_q;
      string s_done;
      if (!rcores[c]) continue;
      n_halt_first = 0;
      n_q_first = 0;
      n_done_first = 0;
      s_halt = "";
      s_q = "";
      s_done = "";
      for (int d = d_lo; d <= d_hi; d++) begin
        qres_e res;
        qres_e r2;
        int unsigned nh;
        env.wait_sys(piece_delay);
        env.rt[c].gen_random($urandom_range(5, 40), env.seed * 211 + c * 64 + d + 32);
        env.rt[c].bubble_pct = 20;
        env.rt[c].done = 0;
        env.rt[c].run();
        env.note_flush(c, 1);
        nh = env.rc[c].hs_q.size();
        fork
          begin
            if (d < 0) repeat (-d) @(posedge env.ctl.sys_clk);
            q[c].request(res);
          end
          begin
            if (d > 0) repeat (d) @(posedge env.ctl.sys_clk);
            env.wr(rc_addr(c, A_RC_CMD0), 32'h1);
          end
        join
        if (res == qch_ctrl_model::QRES_DENY) begin
          n_halt_first++;
          s_halt = {s_halt, $sformatf(" %0d", d)};
          q[c].wait_cycles($urandom_range(1, 10));
          q[c].exit(r2);
          env.rc[c].wait_halted();
        end else if (res == qch_ctrl_model::QRES_ACCEPT && env.rc[c].hs_q.size() > nh) begin
          // The core saw the halt before the accept: its handshake must have closed first.
          n_done_first++;
          s_done = {s_done, $sformatf(" %0d", d)};
          if (env.rc[c].hs_q[nh].t_rel == 0 || env.rc[c].hs_q[nh].t_rel > acc_t[c][$])
            env.fail($sformatf(
                     "core %0d, offset %0d: accepted at %0t with the halt handshake open",
                     c,
                     d,
                     acc_t[c][$]
                     ));
          q[c].wait_cycles($urandom_range(1, 10));
          q[c].exit(r2);
          env.rc[c].wait_halted();
        end else if (res == qch_ctrl_model::QRES_ACCEPT) begin
          bit seen;
          n_q_first++;
          s_q = {s_q, $sformatf(" %0d", d)};
          q[c].wait_active(4000, seen);
          if (!seen)
            env.fail($sformatf("core %0d, offset %0d: quiesced with a halt held, no QACTIVE", c, d
                     ));
          if (env.rc[c].hs_q.size() != nh)
            env.fail($sformatf("core %0d, offset %0d: halt request seen while quiesced", c, d));
          q[c].wait_cycles($urandom_range(1, 10));
          q[c].exit(r2);
          env.rc[c].wait_halted();
          if (env.rc[c].hs_q[nh].t_req < q[c].t_run)
            env.fail($sformatf(
                     "core %0d, offset %0d: halt request at %0t, QACCEPTn rose at %0t",
                     c,
                     d,
                     env.rc[c].hs_q[nh].t_req,
                     q[c].t_run
                     ));
        end else begin
          env.fail($sformatf("core %0d, offset %0d: %s", c, d, res.name()));
        end
        if (env.rc[c].hs_q.size() != nh + 1)
          env.fail($sformatf(
                   "core %0d, offset %0d: %0d halt handshakes for one halt",
                   c,
                   d,
                   env.rc[c].hs_q.size() - nh
                   ));
        env.wr(rc_addr(c, A_RC_CMD0), 32'h2);
        env.rc[c].wait_running();
        if ($test$plusargs("VERBOSE")) begin
          $display("core %0d offset %0d %s: QREQn low %0t, answer %0t, QREQn high %0t, Q_RUN %0t",
                   c, d, res.name(), q[c].t_req, q[c].t_resp, q[c].t_exit, q[c].t_run);
          $display("  halted %0t, running %0t, next piece from %0t", time'(env.rc[c].t_halted),
                   time'(env.rc[c].t_running), $time);
        end
      end
      $display("FIGURE race_window core %0d (%s): halt done first at offsets%s; %s%s; %s%s", c,
               cfg_name, s_done, "halt won (deny) at offsets", s_halt,
               "quiesce won (halt held) at offsets", s_q);
      if (n_halt_first == 0 || n_q_first == 0)
        env.fail($sformatf(
                 "core %0d: the sweep %0d..%0d did not cross the race (%0d halt, %0d quiesce)",
                 c,
                 d_lo,
                 d_hi,
                 n_halt_first,
                 n_q_first
                 ));
    end
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].gen_random(50, env.seed * 7 + c);
    end
    env.run_cores(mask);
    env.stop_capture();
    env.check_capture(mask);
    for (int c = 0; c < env.num_cores; c++) check_accept_words(c);
  endtask
endclass
