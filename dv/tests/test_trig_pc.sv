// test_trig_pc: a pc comparator on each core triggers the on-chip sink through the hardware
// path (doc/trig.rst). Per core c, in turn: a random stream on core c (its encoder enabled),
// comparator 3c+1 (mod 8) set to equal the pc of an instruction retired once, +AT events
// into the stream; the trigger armed on that comparator's event; the sink in mode 1 with
// POST_COUNT words after the trigger; the system source enabled. Checks: the capture stops
// at SINK_TRIG_PTR + POST_COUNT; TRIG_STATUS, TRIG_COUNT, CMP_HITS and the counters against
// sys_model; the system source's packets (SYNC, the arm's SEQ, TRIGGER) exactly as the model
// predicts, the TRIGGER timestamp in the latency window after the slot that hit; the
// TRIGGER packet at or after SINK_TRIG_PTR and inside the captured POST_COUNT words; the
// decoded pc sequence a head of the driven one that reaches the triggering pc. The stream has
// a bubble in half of its cycles, so that the encoder rarely overflows.
//   +N=<n> events per core (default 12000), +AT=<event> (default 1500), +POST=<words>
//   (default DEPTH / 32)
class test_trig_pc #(
  int RW = 2
) extends test_trig_base #(RW);
  int unsigned dist_min = 1 << 30;
  int unsigned dist_max = 0;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task run_core(int c, int unsigned n, int unsigned at, int unsigned post);
    int          k;
    int          i0;
    int          ri;
    bit [63:0]   target;
    logic [31:0] st;
    logic [31:0] tp;
    logic [31:0] wp;
    dts_pkt      pk;
    int unsigned dtp;
    int unsigned dw;
    bit          found;
    idl_sys_model_pkg::cmp_cfg_t off;
    k = (3 * c + 1) % idl_pkg::NUM_CMP;
    env.rt[c].gen_random(n, env.seed * 13 + c + 1);
    // The first retired instruction at or after event at whose pc no retired instruction
    // before it has.
    i0 = -1;
    ri = 0;
    for (int i = 0; i < env.rt[c].events.size() && i0 < 0; i++) begin
      bit seen;
      if (env.rt[c].events[i].itype >= idl_pkg::ITYPE_EXC) continue;
      if (i >= int'(at)) begin
        seen = 0;
        for (int r = 0; r < ri; r++)
        if (env.rt[c].retired_pcs[r] == env.rt[c].events[i].pc) seen = 1;
        if (!seen) i0 = i;
      end
      if (i0 < 0) ri++;
    end
    if (i0 < 0) env.fail($sformatf("core %0d: no pc retired once in the stream", c));
    target = env.rt[c].events[i0].pc;
    $display("core %0d: comparator %0d on pc %016h (retired instruction %0d)", c, k, target, ri);
    mdl.exp_q.delete();
    env.clear_expect();
    env.start_capture(1, post);
    sys_enable(1);
    set_cmp_eq(k, idl_sys_model_pkg::CSRC_PC, c, target);
    set_trig(1, k, 0, 3, 1);
    env.enable_cores(4'(1 << c));
    env.rt[c].done = 0;
    env.rt[c].bubble_pct = 50;
    fork
      env.rt[c].run();
    join_none
    do begin
      env.wait_sys(200);
      env.rd(env.A_SINK_STATUS, st);
      if (env.rt[c].done && !st[3]) begin
        dump_trig();
        env.fail($sformatf("SINK_STATUS %08h: the stream ended before the capture stopped", st));
      end
    end while (!st[3]);
    if (env.rt[c].done) env.fail("the stream ended before the capture stopped; raise +N");
    wait (env.rt[c].done);
    env.wait_sys(40);
    feed(0);
    env.disable_cores(4'(1 << c));
    if (mdl.trig_grp < 0) env.fail($sformatf("core %0d: the model saw no trigger", c));
    check_regs($sformatf("core %0d", c));
    env.rd(env.A_SINK_TRIGPTR, tp);
    env.rd(env.A_SINK_WPTR, wp);
    $display("core %0d: TRIG_PTR %0d (wrapped %0d), final WPTR %0d, SINK_STATUS %08h", c, tp[30:0],
             tp[31], wp, st);
    if (!st[2]) env.fail($sformatf("SINK_STATUS %08h: triggered not set", st));
    if (st[1]) env.fail("the sink wrapped before the trigger; lower +N or +POST");
    if (wp != (tp[30:0] + post) % env.depth)
      env.fail(
        $sformatf(
        "stopped at SINK_WPTR %0d, expected SINK_TRIG_PTR %0d + POST_COUNT %0d", wp, tp[30:0], post
        ));
    env.check_capture(4'(1 << c), 0, 0, 1);
    check_sys_pkts($sformatf("core %0d", c));
    pk = sys_pkt(idl_pkg::PKT_TRIGGER);
    if (pk == null) env.fail("no TRIGGER packet in the sink");
    dtp = fwd(env.sdec.start_ptr, tp[30:0]);
    dw  = fwd(env.sdec.start_ptr, word_of(pk.offset));
    $display("core %0d: TRIGGER packet in word %0d, SINK_TRIG_PTR %0d", c, word_of(pk.offset),
             tp[30:0]);
    if (dw < dtp || dw >= dtp + post)
      env.fail($sformatf(
               "TRIGGER packet in word %0d, outside SINK_TRIG_PTR %0d .. + POST_COUNT %0d",
               word_of(
                 pk.offset
               ),
               tp[30:0],
               post
               ));
    if (dw - dtp < dist_min) dist_min = dw - dtp;
    if (dw - dtp > dist_max) dist_max = dw - dtp;
    // The decoded trace (a head of the driven one, checked by check_capture) reaches the pc:
    // at its index when no OVERFLOW cut a gap into the trace before it.
    found = 0;
    foreach (env.idec[c].pcs[i]) if (env.idec[c].pcs[i] == target) found = 1;
    if (!found || (env.idec[c].n_overflow == 0 && env.idec[c].pcs[ri] != target))
      env.fail($sformatf(
               "core %0d: decoded trace has %0d pcs, does not reach pc %016h at instruction %0d",
               c,
               env.idec[c].pcs.size(),
               target,
               ri
               ));
    off = mdl.cmp[k];
    off.en = 0;
    mdl.write_cmp(k, off);
    twr(cmp_ofs(k, 0), mdl.cmp_ctrl_word(k));
    sys_enable(0);
  endtask

  virtual task run();
    int unsigned n;
    int unsigned at;
    int unsigned post;
    n = arg_int("N", 12000);
    at = arg_int("AT", 1500);
    post = arg_int("POST", env.depth / 32);
    start_monitors();
    for (int c = 0; c < env.num_cores; c++) run_core(c, n, at, post);
    $display("FIGURE trig_pkt_words_after_trig_ptr %0d..%0d", dist_min, dist_max);
    print_figures();
  endtask
endclass
