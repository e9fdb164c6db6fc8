// test_pwr_tsexit: the timestamp of the first retirement after a core quiesce (doc/timestamp.rst,
// Lag and skew bound; doc/pwr.rst, Core quiesce, Exit and Restart, and the integration rule).
// Core 0 traced with a random stream (bubbles enough that the encoder never overflows) cut
// into +QUIESCES + 1 pieces (default 8 quiesces); between pieces, with retirement quiet, the
// SoC quiesces core 0: each request must be accepted; the core stays in Q_STOPPED 5 to 40
// trace cycles (every other quiesce with the core's input clock stopped by the SoC), then
// QREQn rises and the next piece starts at QACCEPTn's rise: when QACCEPTn rises in the core
// clock's high phase the first slot is driven at once and taken at the first core edge after
// the rise, otherwise it is driven after that edge and taken at the next one. The core clock
// is tb_dts's (+CORE_HALF_PS), trace and system clocks 400 MHz.
// Checked, for the first SYNC_START after the enable and for the one after each quiesce (the
// SYNC_START with the pc of the piece's first slot, right after the quiesce's SYNC_END): its
// timestamp against the count at the core edge E that took the slot. The receiver shows the
// count lagged by 3 Td + Tt to 5 Td + Tt (Td the core period, Tt the trace period, both
// measured here), so the stamp is the count at E less the trace edges in (E - lag, E]: at
// least those in (E - 3 Td - Tt, E], at most those in (E - 5 Td - Tt, E]. The count is the
// testbench's count of the gated trace clock since rst_ni rose, less the two cycles in which
// the trace domain stays in reset (doc/integration.rst, Reset and clocks); one trace cycle of
// tolerance on each side covers edges that coincide with E. FIGURE tsexit_age_cycles gives
// the range of (count at E - stamp) over the quiesces. Then the full capture check (model
// and pc scoreboard, no OVERFLOW).
class test_pwr_tsexit #(
  int RW = 2
) extends test_pwr_base #(RW);
  localparam int unsigned RST_CYCLES = 2;  // trace cycles from rst_ni rising to the first count
  // Lag bound of the receiver in core periods, plus one trace period (doc/timestamp.rst)
  localparam int LAG_LO_TD = 3;
  localparam int LAG_HI_TD = 5;

  longint ret_t[$];  // time of core edge E for each checked SYNC_START (0: the enable's)
  longint ret_g[$];  // the testbench's gated trace count at E
  int unsigned ret_edge[$];  // core edge after the rise of QACCEPTn that took it (0: enable)
  logic [63:0] ret_pc[$];  // pc of the slot taken at E

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // Drives slot 0 with s and the other slots invalid, now.
  function void drive_now(slot_t s);
    for (int k = 0; k < RW; k++) begin
      env.rvif[0].valid[k] <= (k == 0);
      env.rvif[0].pc[k]    <= s.pc;
      env.rvif[0].itype[k] <= s.itype;
      env.rvif[0].priv[k]  <= s.priv;
      env.rvif[0].cause[k] <= s.cause;
    end
  endfunction

  // The first core edge at which a valid slot of core 0 is taken: its time and trace count.
  task watch_first();
    forever begin
      @(posedge env.cvif[0].clk);
      if (env.rvif[0].valid != 0) break;
    end
    ret_t.push_back($time);
    ret_g.push_back(env.ctl.trace_gcycles);
    ret_edge.push_back(0);
  endtask

  function bit is_sync(dts_pkt pk);
    return pk.ptype == idl_pkg::PKT_SYNC && pk.len == 9;
  endfunction

  function logic [63:0] sync_pc(dts_pkt pk);
    logic [63:0] pc;
    for (int b = 0; b < 8; b++) pc[8*b+:8] = pk.payload[1+b];
    return pc;
  endfunction

  function bit is_trap(slot_t s);
    return s.itype == idl_pkg::ITYPE_EXC || s.itype == idl_pkg::ITYPE_INT;
  endfunction

  virtual task run();
    int unsigned n;
    int unsigned nq;
    slot_t full[$];
    int unsigned cut[$];
    longint td;
    longint tt;
    longint t0;
    int n_bad;
    int age_min;
    int age_max;
    int k;
    int i;
    setup();
    n = arg_int("N", 1600);
    nq = arg_int("QUIESCES", 8);
    // The periods, measured on the running clocks.
    @(posedge env.cvif[0].clk);
    t0 = $time;
    @(posedge env.cvif[0].clk);
    td = $time - t0;
    @(posedge env.ctl.trace_clk);
    t0 = $time;
    @(posedge env.ctl.trace_clk);
    tt = $time - t0;
    $display("%s: core period %0d ps, trace period %0d ps, lag bound %0d..%0d ps", name, td, tt,
             LAG_LO_TD * td + tt, LAG_HI_TD * td + tt);
    env.clear_expect();
    env.fun_word_t.delete();
    env.start_capture(0);
    env.enable_cores(4'b0001);
    env.rt[0].gen_random(n, env.seed * 17 + 3);
    // Bubbles enough that the encoder never overflows (a flush during an overflow has no
    // SYNC_END, doc/stream.rst, Overflow).
    env.rt[0].bubble_pct = 50;
    full = env.rt[0].events;
    // Cut points; a piece never starts with a trap slot (the SYNC_START stamps the first
    // retired instruction, doc/stream.rst).
    cut.push_back(0);
    for (int i = 1; i <= nq; i++) begin
      int unsigned c;
      c = i * full.size() / (nq + 1);
      while (c < full.size() && is_trap(full[c])) c++;
      cut.push_back(c);
    end
    cut.push_back(full.size());
    if (is_trap(full[0])) env.fail("the random stream starts with a trap slot");
    // Piece 0, the first slot after the enable.
    env.rt[0].events.delete();
    for (int unsigned i = cut[0]; i < cut[1]; i++) env.rt[0].events.push_back(full[i]);
    ret_pc.push_back(full[0].pc);
    fork
      watch_first();
    join_none
    env.run_cores(4'b0001);
    for (int p = 1; p <= int'(nq); p++) begin
      qres_e res;
      qres_e r2;
      bit stop_clk;
      int unsigned hold;
      slot_t first;
      slot_t rest[$];
      stop_clk = (p % 2 == 0);
      env.note_flush(0, 1);
      q[0].request(res);
      if (res != qch_ctrl_model::QRES_ACCEPT)
        env.fail($sformatf("quiesce %0d of core 0 not accepted (%s)", p, res.name()));
      hold = $urandom_range(5, 40);
      if (stop_clk) begin
        q[0].clk_lead = 1;
        q[0].stop_clock();
      end
      while (trace_edges(acc_t[0][$], $time) + 2 * td / tt < hold) @(posedge env.ctl.trace_clk);
      first = full[cut[p]];
      rest.delete();
      for (int unsigned i = cut[p] + 1; i < cut[p+1]; i++) rest.push_back(full[i]);
      fork
        q[0].exit(r2);
        begin
          @(posedge q[0].vif.qaccept_n);
          if (env.cvif[0].clk === 1'b1) begin
            drive_now(first);
            ret_edge.push_back(1);
          end else begin
            @(posedge env.cvif[0].clk);
            drive_now(first);
            ret_edge.push_back(2);
          end
          @(posedge env.cvif[0].clk);
          ret_t.push_back($time);
          ret_g.push_back(env.ctl.trace_gcycles);
          ret_pc.push_back(first.pc);
          env.rt[0].events = rest;
          env.rt[0].done = 0;
          env.rt[0].run();
        end
      join
      env.wait_sys(8);
      $display("%s",
               $sformatf(
                 {"%s: quiesce %0d accepted, %0d trace cycles in Q_STOPPED%s, slot taken at core ",
                  "edge %0d after QACCEPTn rose"}, name, p, trace_edges(acc_t[0][$], q[0].t_exit),
                   stop_clk ? " (core clock stopped)" : "", ret_edge[$]));
    end
    env.stop_capture();
    env.check_capture(4'b0001, 0, 1, 0, 0);
    // For each retirement recorded, the SYNC_START with its pc (the first of the stream for
    // the enable, else the packet right after the quiesce's SYNC_END).
    i = 0;
    n_bad = 0;
    age_min = 1 << 30;
    age_max = -(1 << 30);
    for (k = 0; k < ret_t.size(); k++) begin
      dts_pkt pk;
      longint cnt;
      int age;
      int lo;
      int hi;
      bit found;
      string what;
      what = (k == 0) ? "the enable" : $sformatf("quiesce %0d", k);
      found = 0;
      for (; i < env.sdec.pkts[0].size(); i++) begin
        pk = env.sdec.pkts[0][i];
        if (is_sync(pk) && !pk.payload[0][2] && sync_pc(pk) == ret_pc[k]) begin
          found = 1;
          break;
        end
      end
      if (!found) env.fail($sformatf("core 0: no SYNC_START with pc %016h (%s)", ret_pc[k], what));
      if (k != 0 && !(is_sync(env.sdec.pkts[0][i-1]) && env.sdec.pkts[0][i-1].payload[0][2]))
        env.fail($sformatf(
                 "core 0: %s: the packet before the SYNC_START is not its SYNC_END: %s",
                 what,
                 env.sdec.pkts[0][i-1].sprint()
                 ));
      cnt = ret_g[k] - RST_CYCLES;
      age = int'(cnt - longint'(pk.ts));
      lo = int'(trace_edges(ret_t[k] - (LAG_LO_TD * td + tt), ret_t[k])) - 1;
      hi = int'(trace_edges(ret_t[k] - (LAG_HI_TD * td + tt), ret_t[k])) + 1;
      $display("%s",
               $sformatf(
                 {"%s: %s: SYNC_START ts %0d, count at its core edge %0d: %0d trace cycles old ",
                  "(allowed %0d..%0d)"}, name, what, pk.ts, cnt, age, lo, hi));
      if (k != 0) begin
        if (age < age_min) age_min = age;
        if (age > age_max) age_max = age;
      end
      if (age < lo || age > hi) begin
        $display(
          "%s",
          $sformatf(
            {"%s: ERROR: %s: first SYNC_START stamped %0d trace cycles before its retirement ",
             "(%0d ns), lag bound %0d..%0d cycles (3 Td + Tt .. 5 Td + Tt = %0d..%0d ps)"}, name,
              what, age, age * tt / 1000, lo, hi, LAG_LO_TD * td + tt, LAG_HI_TD * td + tt));
        n_bad++;
      end
      i++;
    end
    if (k != ret_t.size())
      env.fail($sformatf("core 0: %0d SYNC_START checked, %0d retirements recorded", k, ret_t.size()
               ));
    $display("FIGURE tsexit_age_cycles %0d..%0d (%0d quiesces, core period %0d ps)", age_min,
             age_max, nq, td);
    if (n_bad != 0)
      env.fail($sformatf(
               {
                 "core 0: %0d of %0d first SYNC_STARTs stamped outside the lag bound of their ",
                 "retirement"
               },
               n_bad,
               k
               ));
    $display("%s", q[0].summary());
  endtask
endclass
