// test_msink_err: a bus error on one burst with later bursts outstanding (the requirements'
// corner case). Dense streams on every core keep the sink busy; the slave answers burst
// +ERR_BURST=<k> (default 6) with +RESP=slverr|decerr and burst k + 2 with the other error,
// after +MS_LAT cycles. Checks (doc/sink_mem.rst, Errors):
// - when the failing response is taken, at least one later burst is outstanding (else the
//   corner is not reached and the test fails), and burst k + 2 is issued (else the later
//   error is not exercised);
// - no burst has AWVALID rising later than the cycle after the failing response;
// - every issued burst sends all its beats and gets its response; the sink ends stopped, not
//   capturing, not busy, with MSINK_STATUS[8];
// - the log: MSINK_ERR = {BRESP of burst k, 1}, MSINK_ERR_ADDR = its AWADDR, the later error
//   changes neither; frame 0 ERR_STATUS[1] and IRQ_STATUS[2] set;
// - MSINK_WPTR and MSINK_FILL at burst k's ring offset; the ring up to there holds the stream
//   of bursts 0 .. k-1 and decodes (cut end allowed) with each core's pcs a prefix of its own;
// - a start with the error not cleared is refused with code 4 and writes nothing; after
//   MSINK_ERR is cleared (MSINK_ERR_ADDR keeps its value) a start succeeds at ring offset 0 and
//   a commit-log capture passes the full check.
class test_msink_err #(
  int RW = 2
) extends msink_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string progs[4];
    bit [3:0] mask;
    int unsigned k;
    logic [1:0] resp;
    logic [1:0] resp2;
    axi_burst_rec bk;
    logic [31:0] st;
    logic [31:0] d;
    int unsigned later_out;
    int unsigned okay_len;
    byte unsigned q[$];
    bit wrapped;
    int unsigned polls;
    setup_agent();
    mask = all_cores();
    k = arg_int("ERR_BURST", 6);
    resp = (arg_str("RESP", "slverr") == "decerr") ? idl_pkg::AXI_RESP_DECERR :
        idl_pkg::AXI_RESP_SLVERR;
    resp2 = (resp == idl_pkg::AXI_RESP_SLVERR) ? idl_pkg::AXI_RESP_DECERR :
        idl_pkg::AXI_RESP_SLVERR;
    size = 65536;
    base = 40'h80_0004_0000;
    mode = 0;
    env.clear_expect();
    env.use_model = 0;
    env.wr(env.A_ERR_STATUS, 32'h7);
    env.wr(env.A_IRQ_STATUS, 32'h7);
    start_msink(0);
    env.mem.err_at_num[k] = resp;
    env.mem.err_at_num[k+2] = resp2;
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) gen_dense(c, arg_int("N", 3000), env.seed * 11 + c + 1);
    env.run_cores(mask);
    polls = 0;
    do begin
      env.rd(env.A_MSINK_STATUS, st);
      polls++;
      if (polls > 4000) env.fail($sformatf("MSINK_STATUS %08h: not stopped after the error", st));
    end while (!st[3] || st[6]);
    env.disable_cores(mask);
    if (env.mem.bursts.size() <= k + 2)
      env.fail($sformatf("only %0d bursts: burst %0d + 2 never issued", env.mem.bursts.size(), k));
    bk = env.mem.bursts[k];
    later_out = 0;
    foreach (env.mem.bursts[i]) begin
      axi_burst_rec b;
      b = env.mem.bursts[i];
      if (i > k && b.aw_cyc <= bk.b_cyc) later_out++;
      if (b.aw_valid_cyc > bk.b_cyc + 1)
        env.fail($sformatf(
                 "%s: AWVALID rose at %0d, after the error response at %0d",
                 b.sprint(),
                 b.aw_valid_cyc,
                 bk.b_cyc
                 ));
      if (b.b_cyc < 0 || b.data.size() != b.beats())
        env.fail($sformatf("%s: issued but not completed", b.sprint()));
    end
    $display("%s: %s on burst %0d at %010h, %0d later bursts outstanding, %0d bursts in all", name,
             resp == idl_pkg::AXI_RESP_SLVERR ? "SLVERR" : "DECERR", k, bk.addr, later_out,
             env.mem.bursts.size());
    if (later_out == 0) env.fail("no later burst outstanding at the error: corner not reached");
    if (env.mem.bursts[k+2].aw_cyc > bk.b_cyc)
      env.fail("burst k + 2 issued after the error: the later error is not exercised");
    if (st[0] || !st[8]) env.fail($sformatf("MSINK_STATUS %08h after the error", st));
    env.rd_expect(env.A_MSINK_ERR, {29'h0, resp, 1'b1}, "MSINK_ERR");
    env.rd_expect(env.A_MSINK_ERR_LO, bk.addr[31:0], "MSINK_ERR_ADDR_LO");
    env.rd_expect(env.A_MSINK_ERR_HI, 32'(bk.addr[39:32]), "MSINK_ERR_ADDR_HI");
    env.rd(env.A_ERR_STATUS, d);
    if (!d[1]) env.fail($sformatf("ERR_STATUS %08h: memory sink bus error not set", d));
    env.rd(env.A_IRQ_STATUS, d);
    if (!d[2]) env.fail($sformatf("IRQ_STATUS %08h: error interrupt not set", d));
    // Valid data ends at burst k.
    okay_len = 0;
    for (int unsigned i = 0; i < k; i++) okay_len += env.mem.bursts[i].beats() * 8;
    if (bk.addr != base + addr_t'(okay_len))
      env.fail($sformatf("%s: expected at ring offset %0d", bk.sprint(), okay_len));
    void'(check_bursts());
    read_ring(q, wrapped, okay_len);
    env.sdec.take_bytes(q, 0);
    env.check_capture(mask, 0, 0, 1, 1);
    // Re-enable needs the error cleared.
    env.wr(env.A_MSINK_CTRL, 0);
    env.mem.clear();
    env.wr(env.A_MSINK_CTRL, 1);
    env.rd(env.A_MSINK_STATUS, st);
    if (st[11:9] != 4 || st[0])
      env.fail($sformatf("start with the bus error set: MSINK_STATUS %08h, code 4 expected", st));
    env.wait_sys(200);
    if (env.mem.n_aw != 0) env.fail("bursts issued by a refused start");
    env.wr(env.A_MSINK_CTRL, 0);
    env.wr(env.A_MSINK_ERR, 1);
    env.rd_expect(env.A_MSINK_ERR, 0, "MSINK_ERR after clearing");
    env.rd_expect(env.A_MSINK_ERR_LO, bk.addr[31:0], "MSINK_ERR_ADDR_LO after clearing");
    env.wr(env.A_ERR_STATUS, 32'h2);
    env.wr(env.A_IRQ_STATUS, 32'h4);
    env.rd(env.A_ERR_STATUS, d);
    if (d[1]) env.fail($sformatf("ERR_STATUS %08h: bus error did not clear", d));
    env.use_model = 1;
    for (int c = 0; c < env.num_cores; c++) progs[c] = arg_str("PROGS", "trap_timer");
    capture_msink(mask, progs, 0);
    check_pcs(mask, progs, 1);
  endtask
endclass
