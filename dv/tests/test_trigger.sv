// test_trigger: software trigger (SINK_TRIGGER) and the sink's trigger modes.
//   +TMODE=post   mode 1: capture stops POST_COUNT words past the trigger; SINK_TRIG_PTR
//                 lies between the write pointers read around the trigger write, the final
//                 SINK_WPTR is SINK_TRIG_PTR + POST_COUNT (mod DEPTH) and stays there while
//                 the rest of the stream is driven; the capture decodes to a head of the
//                 driven trace
//   +TMODE=start  mode 2: nothing is captured before the trigger; SINK_TRIG_PTR is the
//                 starting write pointer; POST_COUNT words are captured (wrapping the buffer
//                 when +POST is DEPTH or more); the trace decodes from its first sync frame
//                 and SYNC
//   +TMODE=wrap   dense traffic, the write pointer started k words before the end for
//                 k = 1..+K: a trigger on the wrap cycle (SINK_STATUS[5]) must read back
//                 SINK_TRIG_PTR 0 with the wrapped flag set; every attempt is checked for
//                 the trigger-position rule of doc/registers.rst, and at least one must land
//                 on the wrap cycle
class test_trigger #(
  int RW = 2
) extends dts_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task wait_stopped(output logic [31:0] st);
    int unsigned polls;
    polls = 0;
    do begin
      env.rd(env.A_SINK_STATUS, st);
      polls++;
      if (polls > 20000) env.fail($sformatf("capture did not stop (SINK_STATUS %08h)", st));
    end while (!st[3]);
  endtask

  // Distance from a to b going forward around the buffer.
  function int unsigned fwd(int unsigned a, int unsigned b);
    return (b >= a) ? b - a : b + env.depth - a;
  endfunction

  task run_post();
    int unsigned post;
    int unsigned n;
    logic [31:0] wb;
    logic [31:0] wa;
    logic [31:0] tp;
    logic [31:0] wp;
    logic [31:0] st;
    post = arg_int("POST", env.depth / 16);
    n = arg_int("N", env.sink_bytes);
    env.clear_expect();
    env.start_capture(1, post);
    env.enable_cores(1);
    env.rt[0].gen_random(n, env.seed + 5);
    env.rt[0].done = 0;
    fork
      env.rt[0].run();
    join_none
    wait (env.rt[0].n_driven >= n / 4);
    env.rd(env.A_SINK_WPTR, wb);
    env.wr(env.A_SINK_TRIGGER, 1);
    env.rd(env.A_SINK_WPTR, wa);
    wait_stopped(st);
    if (env.rt[0].done) env.fail("the stream ended before the capture stopped; raise +N");
    env.rd(env.A_SINK_TRIGPTR, tp);
    env.rd(env.A_SINK_WPTR, wp);
    $display(
      "%s", $sformatf(
              {"trigger: WPTR %0d before, %0d after, TRIG_PTR %0d (wrapped %0d), final WPTR %0d, ",
               "SINK_STATUS %08h"}, wb, wa, tp[30:0], tp[31], wp, st));
    if (!st[2]) env.fail($sformatf("SINK_STATUS %08h: triggered not set", st));
    env.cov.sample_trig_pos(tp[31], st[5]);
    if (fwd(wb, tp[30:0]) > fwd(wb, wa))
      env.fail(
        $sformatf(
        "SINK_TRIG_PTR %0d outside the write pointers %0d..%0d around the trigger", tp[30:0], wb, wa
        ));
    if (wp != (tp[30:0] + post) % env.depth)
      env.fail(
        $sformatf(
        "stopped at SINK_WPTR %0d, expected SINK_TRIG_PTR %0d + POST_COUNT %0d", wp, tp[30:0], post
        ));
    wait (env.rt[0].done);
    begin
      logic [31:0] wp2;
      env.rd(env.A_SINK_WPTR, wp2);
      if (wp2 != wp)
        env.fail($sformatf("SINK_WPTR moved from %0d to %0d after the capture stopped", wp, wp2));
    end
    env.check_capture(1, st[1], 0, 1);
  endtask

  task run_start();
    int unsigned post;
    int unsigned n;
    logic [31:0] wb;
    logic [31:0] tp;
    logic [31:0] wp;
    logic [31:0] st;
    post = arg_int("POST", env.depth / 8);
    n = arg_int("N", env.sink_bytes);
    env.clear_expect();
    env.sync_period = 32;
    env.wr(env.A_FUN_SYNC_PER, 64);
    env.start_capture(2, post);
    env.enable_cores(1);
    env.rt[0].gen_random(n, env.seed + 9);
    env.rt[0].done = 0;
    fork
      env.rt[0].run();
    join_none
    wait (env.rt[0].n_driven >= n / 4);
    env.rd(env.A_SINK_WPTR, wb);
    if (wb != 0) env.fail($sformatf("start on trigger: SINK_WPTR %0d before the trigger", wb));
    env.wr(env.A_SINK_TRIGGER, 1);
    wait_stopped(st);
    if (env.rt[0].done) env.fail("the stream ended before the capture stopped; raise +N");
    env.rd(env.A_SINK_TRIGPTR, tp);
    env.rd(env.A_SINK_WPTR, wp);
    $display("start on trigger: TRIG_PTR %0d (wrapped %0d), final WPTR %0d, SINK_STATUS %08h",
             tp[30:0], tp[31], wp, st);
    if (tp != 0)
      env.fail($sformatf("SINK_TRIG_PTR %08h, expected 0 (capture starts at the trigger)", tp));
    if (wp != post % env.depth || st[1] != (post >= env.depth))
      env.fail(
        $sformatf(
        "stopped at SINK_WPTR %0d wrapped %0d, expected POST_COUNT %0d words", wp, st[1], post));
    wait (env.rt[0].done);
    env.check_capture(1, 1, 0, 1);
  endtask

  task run_wrap();
    int unsigned kmax;
    int unsigned k;
    int unsigned hits;
    int unsigned post;
    bit [3:0] mask;
    kmax = arg_int("K", 48);
    post = 8;
    mask = all_cores();
    hits = 0;
    env.clear_expect();
    env.use_model = 0;
    env.start_capture(0);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      gen_dense(c, 400000, env.seed * 7 + c + 1);
      env.rt[c].done = 0;
    end
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int cc = c;
      fork
        env.rt[cc].run();
      join_none
    end
    env.wait_sys(400);
    // The distance (in words) from the capture start to the trigger is measured on each
    // attempt; the next attempt starts that many words (with a random offset of -1..+1 and
    // a random delay of 0..3 system cycles before the trigger) before the end.
    k = 12;
    for (int unsigned a = 1; a <= kmax; a++) begin
      logic [31:0] tp;
      logic [31:0] wp;
      logic [31:0] st;
      int unsigned w0;
      int unsigned d;
      if (env.rt[0].done) env.fail("dense traffic ended before the sweep did");
      w0 = env.depth - k;
      d = $urandom_range(0, 3);
      env.wr(env.A_SINK_CTRL, 0);
      env.wr(env.A_SINK_WPTR, w0);
      env.wr(env.A_SINK_POST, post);
      env.wr(env.A_SINK_CTRL, (1 << 1) | 1);
      env.wait_sys(d);
      env.wr(env.A_SINK_TRIGGER, 1);
      wait_stopped(st);
      env.rd(env.A_SINK_TRIGPTR, tp);
      env.rd(env.A_SINK_WPTR, wp);
      env.cov.sample_sink(1, st);
      env.cov.sample_trig_pos(tp[31], st[5]);
      $display(
        "%s", $sformatf(
                {"attempt %0d: start %0d (k %0d, delay %0d), TRIG_PTR %0d wrapped %0d, WPTR %0d, ",
                 "SINK_STATUS %08h"}, a, w0, k, d, tp[30:0], tp[31], wp, st));
      if (wp != (tp[30:0] + post) % env.depth)
        env.fail($sformatf(
                 "attempt %0d: stopped at SINK_WPTR %0d, expected SINK_TRIG_PTR %0d + %0d",
                 a,
                 wp,
                 tp[30:0],
                 post
                 ));
      // Flag after the trigger cycle's write: set exactly when the pointer has passed the end.
      if (tp[31] != (tp[30:0] < w0))
        env.fail($sformatf(
                 "attempt %0d: SINK_TRIG_PTR %0d with wrapped flag %0d, capture started at %0d",
                 a,
                 tp[30:0],
                 tp[31],
                 w0
                 ));
      if (st[5]) begin
        hits++;
        if (tp[30:0] != 0 || !tp[31])
          env.fail($sformatf(
                   {
                     "attempt %0d: trigger on the wrap cycle reads SINK_TRIG_PTR %08h, ",
                     "expected 0 with the flag"
                   },
                   a,
                   tp
                   ));
      end
      k = fwd(w0, tp[30:0]) + $urandom_range(0, 2);
      k = (k < 2) ? 1 : k - 1;
      if (k >= env.depth / 2) k = 12;
    end
    $display("FIGURE trigger_on_wrap_hits %0d", hits);
    if (hits == 0) env.fail($sformatf("no trigger of %0d attempts landed on the wrap cycle", kmax));
  endtask

  virtual task run();
    string m;
    m = arg_str("TMODE", "post");
    if (m == "post") run_post();
    else if (m == "start") run_start();
    else if (m == "wrap") run_wrap();
    else env.fail({"unknown +TMODE=", m});
  endtask
endclass
