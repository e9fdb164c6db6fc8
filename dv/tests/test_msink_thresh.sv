// test_msink_thresh: the fill threshold. The on-chip sink is disabled with its threshold out
// of reach, IRQ_ENABLE has the sink-threshold line; MSINK_THRESHOLD is +THRESH=<bytes>
// (default 1536). A random stream on every core is driven in +PIECES pieces with the
// retirement quiet in between; after each piece, once the responses are back, MSINK_FILL
// must equal MSINK_WPTR (mode 0, unwrapped), MSINK_STATUS[4] and IRQ_STATUS[1] must equal
// MSINK_FILL >= MSINK_THRESHOLD, and IRQ_STATUS[1] written 1 must read 1 again while the fill
// stays at or above it. After each piece MSINK_AXI gets new attributes, which the bursts of the
// next piece must carry. Both sides of the threshold must be seen; the capture is then stopped
// and checked whole.
class test_msink_thresh #(
  int RW = 2
) extends msink_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string progs[4];
    bit [3:0] mask;
    int unsigned thresh;
    int unsigned pieces;
    int unsigned below;
    int unsigned above;
    retire_bfm#(RW)::slot_t full[4][$];
    setup_agent();
    mask = all_cores();
    thresh = arg_int("THRESH", 1536);
    pieces = arg_int("PIECES", 8);
    size = 65536;
    mode = 0;
    env.clear_expect();
    env.wr(env.A_SINK_THRESH, 32'hFFFF_FFFF);
    env.wr(env.A_IRQ_ENABLE, 32'h2);
    start_msink(0, 0, 0, thresh);
    env.wr(env.A_IRQ_STATUS, 32'h7);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      progs[c] = $sformatf("random:%0d", arg_int("N", 2400));
    end
    load_progs(mask, progs);
    for (int c = 0; c < env.num_cores; c++) full[c] = env.rt[c].events;
    below = 0;
    above = 0;
    for (int p = 0; p < pieces; p++) begin
      logic [31:0] fl;
      logic [31:0] wp;
      logic [31:0] st;
      logic [31:0] irq;
      bit exp_v;
      for (int c = 0; c < env.num_cores; c++) begin
        int unsigned lo;
        int unsigned hi;
        lo = full[c].size() * p / pieces;
        hi = full[c].size() * (p + 1) / pieces;
        env.rt[c].events.delete();
        for (int unsigned i = lo; i < hi; i++) env.rt[c].events.push_back(full[c][i]);
      end
      env.run_cores(mask);
      // Let the words reach the ring and the responses come back.
      env.wait_sys(400);
      env.rd(env.A_MSINK_FILL, fl);
      env.rd(env.A_MSINK_WPTR, wp);
      env.rd(env.A_MSINK_STATUS, st);
      env.rd(env.A_IRQ_STATUS, irq);
      exp_v = (fl >= thresh);
      $display("%s: piece %0d: MSINK_FILL %0d, WPTR %0d, STATUS[4] %0d, IRQ_STATUS %0h", name, p,
               fl, wp, st[4], irq);
      if (fl != wp) env.fail($sformatf("MSINK_FILL %0d, MSINK_WPTR %0d before any wrap", fl, wp));
      if (st[4] != exp_v)
        env.fail($sformatf("MSINK_STATUS[4] %0d with fill %0d, threshold %0d", st[4], fl, thresh));
      if (irq[1] != exp_v)
        env.fail($sformatf("IRQ_STATUS[1] %0d with fill %0d, threshold %0d", irq[1], fl, thresh));
      // New AXI attributes from the next burst on (the retirement is quiet, every complete
      // burst issued).
      set_axi({20'h0, 4'(p), 1'b0, 3'(p + 1), 4'(p + 2)});
      if (exp_v) begin
        env.wr(env.A_IRQ_STATUS, 32'h2);
        env.rd(env.A_IRQ_STATUS, irq);
        if (!irq[1]) env.fail("IRQ_STATUS[1] cleared while the fill is at the threshold");
        above++;
      end else begin
        below++;
      end
    end
    for (int c = 0; c < env.num_cores; c++) env.rt[c].events = full[c];
    if (below == 0 || above == 0)
      env.fail($sformatf("threshold seen from one side only (%0d below, %0d above)", below, above));
    env.msink_stop(mode);
    check_ring(mask, 1);
    check_pcs(mask, progs, 0);
  endtask
endclass
