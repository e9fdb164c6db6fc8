// test_msink_trig: the trigger record and mode 1 (doc/sink_mem.rst, Trigger position, Modes),
// with the software trigger (MSINK_TRIGGER; the hardware trigger is tied low at the top) written
// while every core retires a random stream. Captures:
// (1) mode 0: MSINK_STATUS[2] sets, capture goes on; MSINK_TRIG_PTR lies between MSINK_WPTR
//     read just before the write and the accept position at the stop; a second trigger leaves
//     the record unchanged;
// (2) mode 1 with +POST=<words> (default 200) in a 64 KiB ring and (3) mode 1 with count 0 in
//     a 4 KiB ring that wraps first: capture ends by itself; the bytes the bursts carried are
//     exactly the trigger position plus POST words (so TRIG_PTR[30:0] is that position modulo
//     the ring size and [31] tells whether it had wrapped); the sink ends stopped and idle, no
//     burst follows, and the ring decodes up to its cut end.
class test_msink_trig #(
  int RW = 2
) extends msink_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task one(int unsigned m, int unsigned ring, int unsigned post, int unsigned delay,
           bit want_wrap = 0);
    string progs[4];
    bit [3:0] mask;
    logic [31:0] st;
    logic [31:0] tp;
    logic [31:0] tp2;
    logic [31:0] wp0;
    int unsigned polls;
    int unsigned n_aw;
    int unsigned len;
    longint unsigned tpos;
    byte unsigned q[$];
    bit wrapped;
    mask = all_cores();
    size = ring;
    env.clear_expect();
    env.use_model = 0;
    start_msink(m, 0, post);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) progs[c] = $sformatf("random:%0d", arg_int("N", 8000));
    env.seed = env.seed + 5;
    load_progs(mask, progs);
    fork
      env.run_cores(mask);
    join_none
    env.wait_sys(delay);
    env.rd(env.A_MSINK_WPTR, wp0);
    env.wr(env.A_MSINK_TRIGGER, 1);
    env.rd(env.A_MSINK_TRIGPTR, tp);
    env.rd(env.A_MSINK_STATUS, st);
    if (!st[2]) env.fail($sformatf("MSINK_STATUS %08h after MSINK_TRIGGER", st));
    env.wr(env.A_MSINK_TRIGGER, 1);
    env.rd(env.A_MSINK_TRIGPTR, tp2);
    if (tp2 != tp) env.fail($sformatf("second trigger moved MSINK_TRIG_PTR %08h to %08h", tp, tp2));
    if (m == 0) begin
      env.rd(env.A_MSINK_STATUS, st);
      if (!st[0]) env.fail($sformatf("mode 0 stopped at the trigger: MSINK_STATUS %08h", st));
      for (int c = 0; c < env.num_cores; c++) wait (env.rt[c].done);
      env.msink_stop(m);
    end else begin
      polls = 0;
      do begin
        env.rd(env.A_MSINK_STATUS, st);
        polls++;
        if (polls > 4000) env.fail($sformatf("MSINK_STATUS %08h: mode 1 did not stop", st));
      end while (!st[3] || st[6]);
      if (st[0]) env.fail($sformatf("MSINK_STATUS %08h: capturing after the post count", st));
      n_aw = env.mem.n_aw;
      for (int c = 0; c < env.num_cores; c++) wait (env.rt[c].done);
      env.wait_sys(200);
      if (env.mem.n_aw != n_aw) env.fail("bursts issued after the mode 1 stop");
    end
    len = check_bursts();
    if (m == 0) begin
      // The trigger came after WPTR was read and before the stop's flush.
      tpos = tp[30:0];
      if (tp[31] || tpos < wp0 || tpos > len)
        env.fail($sformatf("MSINK_TRIG_PTR %08h: not between WPTR %0d and the end %0d", tp, wp0, len
                 ));
    end else begin
      tpos = len - post * wb;
      if (len < post * wb || tp[30:0] != tpos % size || tp[31] != (tpos >= size))
        env.fail($sformatf(
                 "%0d bytes stored, POST_COUNT %0d words: trigger at %0d, MSINK_TRIG_PTR %08h",
                 len,
                 post,
                 tpos,
                 tp
                 ));
    end
    if (want_wrap && !tp[31])
      env.fail($sformatf("MSINK_TRIG_PTR %08h: the trigger came before the ring wrapped", tp));
    $display("%s: mode %0d, ring %0d, trigger at stream byte %0d (MSINK_TRIG_PTR %08h), %0d bytes",
             name, m, size, tpos, tp, len);
    read_ring(q, wrapped, len);
    env.sdec.take_bytes(q, wrapped);
    env.check_capture(mask, wrapped, 0, 1, 1);
    env.disable_cores(mask);
    env.use_model = 1;
  endtask

  virtual task run();
    setup_agent();
    one(0, 65536, 0, 800);
    one(1, 65536, arg_int("POST", 200), 600);
    one(1, 4096, 0, arg_int("WRAP_DELAY", 9000), 1);
  endtask
endclass
