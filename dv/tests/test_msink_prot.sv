// test_msink_prot: write-response protocol errors of the memory sink (doc/sink_mem.rst,
// Errors, Protocol errors), from a faulty slave (axi_mem_agent.inject_b: an extra response
// that answers no burst). +FAULT=bid: dense streams on every core keep the sink busy; once
// +ERR_BURST=<k> (default 5) bursts are issued, two answered and one outstanding, the slave
// sends a response with BID +BID=<n> (default 0x5A, not the sink's AWID 0) and a random BRESP.
// +FAULT=orphan: capture runs with the cores quiet and no burst issued; the slave sends a
// response with the sink's BID 0 and a random BRESP. Checks:
// - the corner is reached: at the injected response a burst is outstanding (bid) or none is
//   (orphan);
// - no burst has AWVALID rising later than the cycle after the injected response; every
//   issued burst sends all its beats and gets its own response; the sink ends stopped, not
//   capturing, not busy, with MSINK_STATUS[12] and without the bus-error flag [8];
// - the log: MSINK_ERR[3] set, [4] the cause (1: BID not the sink's, 0: nothing
//   outstanding), [6:5] the injected BRESP, [15:8] the injected BID, [0] clear; frame 0
//   ERR_STATUS[4] and IRQ_STATUS[2] set, ERR_STATUS[1] clear;
// - MSINK_WPTR and MSINK_FILL at the bytes of the bursts answered before the injected
//   response (bid), or 0 (orphan); the ring up to there decodes (cut end allowed) with each
//   core's pcs a prefix of its own;
// - a start with the protocol error not cleared is refused with code 4 and issues nothing;
//   writing 1 to MSINK_ERR[3] clears [15:3]; then a commit-log capture passes the full check.
class test_msink_prot #(
  int RW = 2
) extends msink_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string progs[4];
    bit [3:0] mask;
    bit is_bid;
    int unsigned k;
    logic [7:0] bid;
    logic [1:0] resp;
    logic [31:0] st;
    logic [31:0] d;
    longint ce;
    int unsigned out_at;
    int unsigned okay_len;
    byte unsigned q[$];
    bit wrapped;
    int unsigned polls;
    setup_agent();
    mask = all_cores();
    is_bid = arg_str("FAULT", "bid") == "bid";
    k = arg_int("ERR_BURST", 5);
    bid = is_bid ? 8'(arg_int("BID", 32'h5A)) : 8'h00;
    resp = 2'($urandom_range(0, 3));
    size = 65536;
    base = 40'h80_0008_0000;
    mode = 0;
    env.clear_expect();
    env.use_model = 0;
    env.msink_fault_ok = 1;
    env.wr(env.A_ERR_STATUS, 32'h1F);
    env.wr(env.A_IRQ_STATUS, 32'h7);
    start_msink(0);
    if (is_bid) begin
      env.enable_cores(mask);
      for (int c = 0; c < env.num_cores; c++)
      gen_dense(c, arg_int("N", 3000), env.seed * 13 + c + 1);
      fork
        env.run_cores(mask);
        begin
          // Some bursts answered (valid data before the fault) and one outstanding.
          while (env.mem.n_aw < k || env.mem.n_b < 2 || env.mem.outstanding() == 0) env.wait_sys(1);
          env.mem.inject_b(bid, resp);
        end
      join
    end else begin
      env.wait_sys(200);
      if (env.mem.n_aw != 0) env.fail("a burst was issued with the cores quiet");
      env.mem.inject_b(bid, resp);
    end
    polls = 0;
    do begin
      env.wait_sys(4);
      polls++;
      if (polls > 4000) env.fail("the injected response was never taken");
    end while (env.mem.n_inj_b == 0);
    polls = 0;
    do begin
      env.rd(env.A_MSINK_STATUS, st);
      polls++;
      if (polls > 4000)
        env.fail($sformatf("MSINK_STATUS %08h: not stopped after the protocol error", st));
    end while (!st[3] || st[6]);
    if (is_bid) env.disable_cores(mask);
    ce = env.mem.inj_b_cyc[0];
    out_at = 0;
    okay_len = 0;
    foreach (env.mem.bursts[i]) begin
      axi_burst_rec b;
      b = env.mem.bursts[i];
      if (b.aw_cyc < ce && b.b_cyc > ce) out_at++;
      if (b.b_cyc >= 0 && b.b_cyc < ce) okay_len += b.beats() * 8;
      if (b.aw_valid_cyc > ce + 1)
        env.fail(
          $sformatf(
          "%s: AWVALID rose at %0d, after the protocol error at %0d", b.sprint(), b.aw_valid_cyc, ce
          ));
      if (b.b_cyc < 0 || b.data.size() != b.beats())
        env.fail($sformatf("%s: issued but not completed", b.sprint()));
      if (b.resp != idl_pkg::AXI_RESP_OKAY) env.fail($sformatf("%s: not OKAY", b.sprint()));
    end
    $display(
      "%s: response BID %02h BRESP %0d injected at cycle %0d, %0d bursts outstanding, %0d in all",
      name, bid, resp, ce, out_at, env.mem.bursts.size());
    if (is_bid && out_at == 0)
      env.fail("no burst outstanding at the wrong BID: corner not reached");
    if (!is_bid && out_at != 0) env.fail("a burst outstanding at the orphan response");
    if (st[0] || st[8] || !st[12])
      env.fail($sformatf(
               "MSINK_STATUS %08h after the protocol error ([12] set, [8] and [0] clear)", st));
    env.rd_expect(env.A_MSINK_ERR, {16'h0, bid, 1'b0, resp, is_bid, 1'b1, 3'b000}, "MSINK_ERR");
    env.rd(env.A_ERR_STATUS, d);
    if (!d[4] || d[1])
      env.fail($sformatf("ERR_STATUS %08h: memory sink protocol error [4] not set or [1] set", d));
    env.rd(env.A_IRQ_STATUS, d);
    if (!d[2]) env.fail($sformatf("IRQ_STATUS %08h: error interrupt not set", d));
    if (is_bid) begin
      void'(check_bursts());
      read_ring(q, wrapped, okay_len);
      env.sdec.take_bytes(q, 0);
      env.check_capture(mask, 0, 0, 1, 1);
    end else begin
      env.rd_expect(env.A_MSINK_WPTR, 0, "MSINK_WPTR after the orphan response");
      env.rd_expect(env.A_MSINK_FILL, 0, "MSINK_FILL after the orphan response");
    end
    // Re-enable needs the protocol error cleared.
    env.wr(env.A_MSINK_CTRL, 0);
    env.mem.clear();
    env.wr(env.A_MSINK_CTRL, 1);
    env.rd(env.A_MSINK_STATUS, st);
    if (st[11:9] != 4 || st[0])
      env.fail($sformatf("start with the protocol error set: MSINK_STATUS %08h, code 4 expected", st
               ));
    env.wait_sys(200);
    if (env.mem.n_aw != 0) env.fail("bursts issued by a refused start");
    env.wr(env.A_MSINK_CTRL, 0);
    env.wr(env.A_MSINK_ERR, 32'h8);
    env.rd_expect(env.A_MSINK_ERR, 0, "MSINK_ERR after clearing");
    env.rd(env.A_MSINK_STATUS, st);
    if (st[12]) env.fail($sformatf("MSINK_STATUS %08h: [12] after clearing MSINK_ERR[3]", st));
    env.wr(env.A_ERR_STATUS, 32'h10);
    env.wr(env.A_IRQ_STATUS, 32'h4);
    env.rd(env.A_ERR_STATUS, d);
    if (d[4]) env.fail($sformatf("ERR_STATUS %08h: protocol error did not clear", d));
    env.msink_fault_ok = 0;
    env.use_model = 1;
    for (int c = 0; c < env.num_cores; c++) progs[c] = arg_str("PROGS", "trap_timer");
    capture_msink(mask, progs, 0);
    check_pcs(mask, progs, 1);
  endtask
endclass
