// test_pwr_reset: reset under traffic with a quiesce open (doc/pwr.rst, Reset). Rounds, each
// with every core retiring (the quiesced one as well): a core quiesce reset while in
// Q_REQUEST, a core reset in
// Q_STOPPED with its input clock stopped by the SoC, a subsystem reset in Q_STOPPED with the
// system and trace input clocks stopped, a core reset in Q_EXIT. The SoC's controller is reset
// with the block (QREQn high, clocks running). After each reset: every channel in Q_RUN on
// the pins, frame 7 at its reset values (the sink gate bits aside), the root gates' clocks
// running (clock monitor). Then a capture with one quiesce of each core passes the full check,
// and the frame 7 counters equal the controllers' counts since the last reset.
class test_pwr_reset #(
  int RW = 2
) extends test_pwr_base #(RW);

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task traffic_bg(bit [3:0] mask, int unsigned seed);
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].gen_random(600, seed * 8 + c + 1);
      env.rt[c].bubble_pct = 20;
    end
    fork
      env.run_cores(mask);
    join_none
  endtask

  task check_after_reset(string why);
    logic [31:0] d;
    for (int ch = 0; ch < 5; ch++) begin
      if (ch < 4 && ch >= int'(env.num_cores)) continue;
      if (q[ch].state() != qch_ctrl_model::Q_RUN)
        env.fail($sformatf("%s: %s in %s after the reset", why, st_name(ch), q[ch].state_name()));
    end
    env.rd_expect(A_PWR_CTRL, 32'h7, "PWR_CTRL after reset");
    env.rd_expect(A_PWR_WAKE_EN, 32'hF, "PWR_WAKE_EN after reset");
    env.rd_expect(A_PWR_TIMEOUT, 32'h400, "PWR_TIMEOUT after reset");
    env.rd_expect(A_PWR_SRC_IDLE, 32'h10, "PWR_SRC_IDLE after reset");
    env.rd_expect(A_PWR_QREQ, 32'h10F, "PWR_QREQ after reset");
    env.rd(A_PWR_STATUS, d);
    if ((d & ~32'h0006_0000) != 0)
      env.fail($sformatf("%s: PWR_STATUS %08h after the reset", why, d));
    for (int c = 0; c < 4; c++) env.rd_expect(core_cnt_addr(c), 0, "PWR_CORE_CNT after reset");
    env.rd_expect(A_PWR_SYS_CNT, 0, "PWR_SYS_CNT after reset");
    env.cmon.start();
    env.wait_sys(100);
    env.cmon.stop();
    for (int c = 0; c < env.num_cores; c++)
      if (edges_of($sformatf("core_gclk[%0d]", c)) == 0)
        env.fail($sformatf("%s: core_gclk[%0d] stopped after the reset", why, c));
    if (edges_of("sys_gclk") == 0 || edges_of("trace_gclk") == 0)
      env.fail($sformatf("%s: sys_gclk or trace_gclk stopped after the reset", why));
  endtask

  virtual task run();
    bit [3:0] mask;
    int unsigned base_acc[5];
    int unsigned base_deny[5];
    int unsigned first_acc[4];
    setup();
    mask = all_cores();
    for (int r = 0; r < 4; r++) begin
      int c;
      int ch;
      string why;
      qres_e res;
      bit [3:0] tmask;
      c = $urandom_range(0, env.num_cores - 1);
      ch = (r == 2) ? SYS : c;
      why = $sformatf("round %0d (%s)", r, st_name(ch));
      env.clear_expect();
      env.start_capture(0);
      env.enable_cores(mask);
      // Every core retires through the handshake, the quiesced one too: its slots are
      // isolated from the request on, and nothing of this capture is checked (the reset ends
      // it).
      tmask = mask;
      traffic_bg(tmask, env.seed * 17 + r);
      case (r)
        0: begin
          fork
            q[ch].request(res);
            begin
              wait (q[ch].vif.qreq_n === 1'b0);
              q[ch].wait_cycles($urandom_range(0, 6));
              env.reset_dut();
            end
          join
        end
        1, 2: begin
          if (ch == SYS) request_sys(res);
          else q[ch].request(res);
          if (res == qch_ctrl_model::QRES_ACCEPT) begin
            q[ch].stop_clock();
            q[ch].wait_cycles($urandom_range(10, 100));
          end else begin
            $display("%s: request %s before the reset", why, res.name());
          end
          env.reset_dut();
        end
        default: begin
          qres_e r2;
          q[ch].request(res);
          fork
            if (res != qch_ctrl_model::QRES_RESET) q[ch].exit(r2);
            begin
              wait (q[ch].vif.qreq_n === 1'b1);
              q[ch].wait_cycles($urandom_range(0, 3));
              env.reset_dut();
            end
          join
        end
      endcase
      for (int k = 0; k < env.num_cores; k++) if (tmask[k]) wait (env.rt[k].done);
      env.wait_sys(16);
      check_after_reset(why);
      $display("%s: reset with the quiesce open, every channel back in Q_RUN", why);
    end
    for (int ch = 0; ch < 5; ch++) begin
      base_acc[ch]  = (ch < 4 && ch >= int'(env.num_cores)) ? 0 : q[ch].n_accept;
      base_deny[ch] = (ch < 4 && ch >= int'(env.num_cores)) ? 0 : q[ch].n_deny;
    end
    env.clear_expect();
    env.fun_word_t.delete();
    env.fun_rec = 1;
    env.start_capture(0);
    env.enable_cores(mask);
    for (int k = 0; k < env.num_cores; k++) begin
      gen_full(k, 200 * env.num_cores, env.seed * 71 + k);
      first_acc[k] = acc_t[k].size();
    end
    for (int c = 0; c < env.num_cores; c++) begin
      qres_e res;
      run_slices(mask, 200);
      quiesce_core(c, 1, 50, res);
      if (res != qch_ctrl_model::QRES_ACCEPT)
        env.fail($sformatf("core %0d: quiesce after the resets: %s", c, res.name()));
    end
    env.stop_capture();
    env.check_capture(mask);
    for (int c = 0; c < env.num_cores; c++) check_accept_words(c, first_acc[c]);
    check_counters(base_acc, base_deny);
  endtask
endclass
