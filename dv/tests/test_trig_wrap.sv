// test_trig_wrap: a hardware trigger on the wrap cycle of the on-chip sink (the requirements'
// corner case), through a pc comparator. Every core but core 0 retires dense traffic (a
// jump in every slot) for the whole test, so the funnel stays loaded; per attempt core 0
// retires a fixed stream S of dense jumps to distinct pcs, and comparator 0 is set to S[i];
// before S starts the sink is set to start +K words before the end (mode 1, POST_COUNT 32)
// and the trigger armed. Each attempt measures where the trigger landed and moves i by the
// words missed (about RETIRE_WIDTH x 1.13 instructions per word, plus a random -1..+1), so
// the attempts close in on the wrap cycle. Every attempt: SINK_WPTR = SINK_TRIG_PTR +
// POST_COUNT, the wrapped flag of the record set exactly when the pointer passed the end;
// on the wrap cycle (SINK_STATUS[5]) SINK_TRIG_PTR reads 0 with the flag set, and the first
// such capture is read back and decoded: its TRIGGER packet at or after word 0.
//   +K=<words> (default 64), +ATTEMPTS=<n> (default 40)
class test_trig_wrap #(
  int RW = 2
) extends test_trig_base #(RW);
  localparam int unsigned POST = 32;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned kw;
    int unsigned attempts;
    int unsigned hits;
    int i;
    int len;
    real rate;
    bit [63:0] s[$];
    bit [31:0] xs;
    bit checked;
    kw = arg_int("K", 64);
    attempts = arg_int("ATTEMPTS", 40);
    len = 1200;
    rate = real'(RW) * T_TRACE / T_CORE;
    env.use_model = 0;
    env.wr(env.A_FUN_SYNC_PER, 64);
    env.start_capture(0);
    sys_enable(1);
    env.enable_cores(all_cores());
    for (int c = 1; c < env.num_cores; c++) begin
      automatic int cc = c;
      gen_dense(cc, 400000, env.seed * 7 + cc + 1);
      env.rt[cc].done = 0;
      fork
        env.rt[cc].run();
      join_none
    end
    xs = 32'h2468_ace1 ^ env.seed;
    for (int n = 0; n < len; n++) begin
      xs ^= xs << 13;
      xs ^= xs >> 17;
      xs ^= xs << 5;
      s.push_back({32'h0, 4'h9, xs[27:2], 2'b00} + 64'(n) * 64'h1_0000_0000);
    end
    env.wait_sys(400);
    i = int'(real'(kw) * rate);
    hits = 0;
    checked = 0;
    for (int a = 1; a <= int'(attempts); a++) begin
      logic [31:0] st;
      logic [31:0] tp;
      logic [31:0] wp;
      int unsigned w0;
      int unsigned m;
      if (env.num_cores > 1 && env.rt[1].done) env.fail("dense traffic ended before the sweep did");
      w0 = env.depth - kw;
      set_cmp_eq(0, idl_sys_model_pkg::CSRC_PC, 0, s[i]);
      env.rt[0].clear();
      foreach (s[n]) env.rt[0].push(s[n], idl_pkg::ITYPE_JUMP_IND, idl_pkg::PRIV_M, 8'h00);
      env.wr(env.A_SINK_CTRL, 0);
      env.wr(env.A_SINK_WPTR, w0);
      env.wr(env.A_SINK_POST, POST);
      env.wr(env.A_SINK_CTRL, (1 << 1) | 1);
      set_trig(1, idl_sys_model_pkg::EVT_CMP0, 0, 3, 1);
      drive_core(0);
      wait_stopped(st);
      env.rd(env.A_SINK_TRIGPTR, tp);
      env.rd(env.A_SINK_WPTR, wp);
      env.cov.sample_sink(1, st);
      env.cov.sample_trig_pos(tp[31], st[5]);
      m = fwd(w0, tp[30:0]);
      $display({"attempt %0d: pc index %0d, TRIG_PTR %0d wrapped %0d (%0d words from the start), ",
                "WPTR %0d, SINK_STATUS %08h"}, a, i, tp[30:0], tp[31], m, wp, st);
      if (wp != (tp[30:0] + POST) % env.depth)
        env.fail($sformatf(
                 "attempt %0d: stopped at SINK_WPTR %0d, expected SINK_TRIG_PTR %0d + %0d",
                 a,
                 wp,
                 tp[30:0],
                 POST
                 ));
      if (tp[31] != (tp[30:0] < w0))
        env.fail(
          $sformatf(
          "attempt %0d: SINK_TRIG_PTR %0d with wrapped flag %0d, start %0d", a, tp[30:0], tp[31], w0
          ));
      if (st[5]) begin
        hits++;
        if (tp[30:0] != 0 || !tp[31])
          env.fail($sformatf(
                   "attempt %0d: trigger on the wrap cycle reads SINK_TRIG_PTR %08h", a, tp));
        if (!checked) begin
          int unsigned dw;
          env.sdec.start_ptr = w0;
          read_stream(1);
          check_trig_pos(POST, dw);
          $display("wrap-cycle capture: TRIGGER packet %0d words after SINK_TRIG_PTR 0", dw);
          checked = 1;
        end
      end
      i += int'(real'(int'(kw) - int'(m)) * rate) + $urandom_range(0, 2) - 1;
      if (i < 1) i = 1;
      if (i >= len - 1) i = len - 2;
    end
    $display("FIGURE trigger_hw_on_wrap_hits %0d of %0d", hits, attempts);
    if (hits == 0)
      env.fail($sformatf("no trigger of %0d attempts landed on the wrap cycle", attempts));
  endtask
endclass
