// test_bus_base: base of the bus trace tests of tb_dts. It programs the bus trace encoders
// (frame 20 + j, doc/bte.rst), shapes each tap agent's traffic by a named profile, and checks
// a capture's bus sources after env.check_capture has read and split the sink: for each tap
// traced, bus_decoder rebuilds cycles and transactions from pkts[4 + j], bus_scoreboard
// places them on the agent's cycles and compares channel activity, items, marks and
// transactions (check_cycles, check_txns), and the encoder's counters are compared with what
// the stream and the agent say. Profiles:
//   mixed    every burst type, narrow and unaligned beats, random strobes, write data before
//            its address, errors, stalls on every channel, out-of-order responses, up to 4 of
//            each direction in flight, idle gaps of 10 to 60 cycles after 70 % of them
//   light    mixed with at most 2 reads and 2 writes in flight and an idle gap of 20 to 80
//            cycles after every transaction
//   dma      the no-overflow load dma_half (doc/testplan.rst): INCR bursts of 1 to 16 full
//            beats at sequential addresses, reads and writes alike, 4 IDs, up to 4 of each in
//            flight, responses after 4 to 16 cycles, idle gaps for data beats (R and W
//            together) in about half of the cycles
//   busy     mixed without idle gaps, 8 in flight per direction
//   long     16-beat INCR bursts, interleaved read beats of up to 8 reads in flight, no idle
//            (some data burst is always partly delivered)
//   full     16 IDs, single beats, responses 300 to 400 cycles late: more in flight than the
//            tracker tables hold
class test_bus_base #(
  int RW = 2
) extends dts_test #(RW);
  // Frame 20 + j (doc/bte.rst, Registers)
  localparam logic [11:0] O_BTE_CTRL = 12'h000;
  localparam logic [11:0] O_BTE_MODE_BOUND = 12'h004;
  localparam logic [11:0] O_BTE_CHAN_EN = 12'h008;
  localparam logic [11:0] O_BTE_ID_FILTER = 12'h00C;
  localparam logic [11:0] O_BTE_CLKGATE = 12'h010;
  localparam logic [11:0] O_BTE_IDLE_CLOSE = 12'h014;
  localparam logic [11:0] O_BTE_FLUSH = 12'h018;
  localparam logic [11:0] O_BTE_STATUS = 12'h01C;
  localparam logic [11:0] O_BTE_REC_COUNT = 12'h020;
  localparam logic [11:0] O_BTE_DROP_COUNT = 12'h024;
  localparam logic [11:0] O_BTE_OVF_COUNT = 12'h028;
  localparam logic [11:0] O_BTE_UNTRACKED = 12'h02C;
  localparam logic [11:0] O_BTE_ORPHAN = 12'h030;
  localparam logic [11:0] O_BTE_FORCED = 12'h034;
  localparam logic [11:0] O_BTE_SETTLE = 12'h038;
  localparam logic [11:0] O_BTE_PREEN = 12'h03C;
  localparam logic [11:0] O_BTE_EARLY_B = 12'h040;
  localparam logic [16:0] A_CFG0 = 17'h00008;
  localparam logic [16:0] A_ERR_STATUS = 17'h00028;

  int unsigned max_out;         // MAX_OUTSTANDING (CFG0)
  int unsigned mode_now[4];     // mode last written per tap
  bit          dcap;            // data capture of the current capture
  bit [3:0]    traced;          // taps enabled in the current capture
  longint      wr_at[4][$];     // agent cycle at which each mode-change write returned
  int unsigned wr_mode[4][$];   // and the mode it wrote
  int unsigned bound[4];        // BTE_MODE_BOUND per tap
  int unsigned n_ovf_total;     // OVERFLOW packets of every bus source checked
  int unsigned n_txn_total;     // transactions compared
  int unsigned n_pre_total;     // bus packets before the enabling SYNC
  longint      busy_cycles;     // run_pieces_bus: cycles with traffic running
  bit          chk_xm;          // check_counters also reads the pre-enable and early counters

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function bit [3:0] all_taps();
    return 4'((1 << env.num_taps) - 1);
  endfunction

  task read_cfg();
    logic [31:0] d;
    env.rd(A_CFG0, d);
    max_out = d[23:16];
    if (d[11:8] != env.num_taps)
      env.fail($sformatf("CFG0 %08h: NUM_TAPS is not %0d", d, env.num_taps));
    if (max_out < 1 || max_out > 16)
      env.fail($sformatf("CFG0 %08h: MAX_OUTSTANDING %0d", d, max_out));
  endtask

  // Shapes tap j's traffic (see the header).
  function void profile(int j, string p);
    axi_tap_agent a;
    a = env.agt[j];
    a.log_cycles = 1;
    a.addr_mask = 40'hFF_FFFF_FFFF;
    case (p)
      "dma": begin
        a.id_bits = 4;
        a.max_rd = 4;
        a.max_wr = 4;
        a.len_max = 15;
        a.rd_pct = 50;
        a.fixed_pct = 0;
        a.wrap_pct = 0;
        a.narrow_pct = 0;
        a.unaligned_pct = 0;
        a.strb_pct = 0;
        a.w_first_pct = 0;
        a.lock_pct = 0;
        a.ctrl_pool = 2;
        a.aw_stall_pct = 0;
        a.w_stall_pct = 5;
        a.ar_stall_pct = 0;
        a.bready_stall_pct = 0;
        a.rready_stall_pct = 5;
        a.awready_stall_pct = 10;
        a.wready_stall_pct = 10;
        a.arready_stall_pct = 10;
        a.b_stall_pct = 5;
        a.r_stall_pct = 5;
        a.resp_dly_min = 4;
        a.resp_dly_max = 16;
        a.ooo = 1;
        a.interleave = 0;
        a.err_pct = 0;
        a.idle_pct = 100;
        a.idle_min = 8;
        a.idle_max = 24;
        a.seq_pct = 100;
        a.near_pct = 0;
      end
      "busy", "mixed", "light": begin
        a.id_bits = 4;
        a.max_rd = (p == "busy") ? 8 : ((p == "light") ? 2 : 4);
        a.max_wr = (p == "busy") ? 8 : ((p == "light") ? 2 : 4);
        a.len_max = 15;
        a.rd_pct = 50;
        a.fixed_pct = 10;
        a.wrap_pct = 15;
        a.narrow_pct = 20;
        a.unaligned_pct = 10;
        a.strb_pct = 20;
        a.w_first_pct = 20;
        a.lock_pct = 5;
        a.ctrl_pool = 6;
        a.aw_stall_pct = 10;
        a.w_stall_pct = 10;
        a.ar_stall_pct = 10;
        a.bready_stall_pct = 10;
        a.rready_stall_pct = 10;
        a.awready_stall_pct = 20;
        a.wready_stall_pct = 20;
        a.arready_stall_pct = 20;
        a.b_stall_pct = 10;
        a.r_stall_pct = 10;
        a.resp_dly_min = 1;
        a.resp_dly_max = 12;
        a.ooo = 1;
        a.interleave = (p == "busy");
        a.err_pct = 5;
        a.idle_pct = (p == "busy") ? 0 : ((p == "light") ? 100 : 70);
        a.idle_min = (p == "light") ? 20 : 10;
        a.idle_max = (p == "light") ? 80 : 60;
        a.seq_pct = 50;
        a.near_pct = 30;
      end
      "long": begin
        a.id_bits = 8;
        a.max_rd = 8;
        a.max_wr = 4;
        a.len_max = 15;
        a.rd_pct = 70;
        a.fixed_pct = 0;
        a.wrap_pct = 0;
        a.narrow_pct = 0;
        a.unaligned_pct = 0;
        a.strb_pct = 10;
        a.w_first_pct = 10;
        a.lock_pct = 0;
        a.ctrl_pool = 3;
        a.aw_stall_pct = 0;
        a.w_stall_pct = 20;
        a.ar_stall_pct = 0;
        a.bready_stall_pct = 0;
        a.rready_stall_pct = 20;
        a.awready_stall_pct = 0;
        a.wready_stall_pct = 20;
        a.arready_stall_pct = 0;
        a.b_stall_pct = 0;
        a.r_stall_pct = 10;
        a.resp_dly_min = 1;
        a.resp_dly_max = 4;
        a.ooo = 1;
        a.interleave = 1;
        a.err_pct = 0;
        a.idle_pct = 0;
        a.seq_pct = 100;
        a.near_pct = 0;
      end
      "full": begin
        // Starts every 5 to 13 cycles, single beats, responses 300 to 400 cycles later: about
        // 35 in flight, more than a table holds, at a low record rate.
        a.id_bits = 16;
        a.max_rd = 2 * max_out + 2;
        a.max_wr = 2 * max_out + 2;
        a.len_max = 0;
        a.rd_pct = 50;
        a.fixed_pct = 0;
        a.wrap_pct = 0;
        a.narrow_pct = 0;
        a.unaligned_pct = 0;
        a.strb_pct = 0;
        a.w_first_pct = 10;
        a.lock_pct = 0;
        a.ctrl_pool = 2;
        a.aw_stall_pct = 0;
        a.w_stall_pct = 0;
        a.ar_stall_pct = 0;
        a.bready_stall_pct = 0;
        a.rready_stall_pct = 0;
        a.awready_stall_pct = 0;
        a.wready_stall_pct = 0;
        a.arready_stall_pct = 0;
        a.b_stall_pct = 0;
        a.r_stall_pct = 0;
        a.resp_dly_min = 300;
        a.resp_dly_max = 400;
        a.ooo = 1;
        a.interleave = 0;
        a.err_pct = 5;
        a.idle_pct = 100;
        a.idle_min = 4;
        a.idle_max = 12;
        a.seq_pct = 30;
        a.near_pct = 30;
      end
      default: env.fail({"unknown traffic profile ", p});
    endcase
    // +LEN_MAX=<n>: the largest AxLEN of every profile (AXI4 INCR bursts up to 256 beats)
    if ($test$plusargs("LEN_MAX=")) a.len_max = arg_int("LEN_MAX", 15);
  endfunction

  // Forgets the records of tap j's agent (the port must be idle).
  function void clear_agent(int j);
    if (!env.agt[j].all_done())
      env.fail($sformatf("tap %0d: agent records cleared with traffic open", j));
    env.agt[j].recs.delete();
    env.agt[j].orphans.delete();
    env.agt[j].cyc_log.delete();
    env.agt[j].log_cycles = 1;
  endfunction

  // Enables the encoders of the taps in mask with modes[j] and data capture dc; their ports
  // must be idle. Counters are cleared first.
  task bus_enable(bit [3:0] mask, int unsigned modes[4], bit dc, int unsigned bnd = 1024);
    dcap = dc;
    traced = mask;
    for (int j = 0; j < env.num_taps; j++) begin
      if (!mask[j]) continue;
      clear_agent(j);
      wr_at[j].delete();
      wr_mode[j].delete();
      bound[j] = bnd;
      env.bdec[j].dcap = dc;
      env.wr(env.bte_addr(j, O_BTE_CTRL), 32'h8000_0000);
      env.wr(env.bte_addr(j, O_BTE_STATUS), 32'h18);
      env.wr(env.bte_addr(j, O_BTE_MODE_BOUND), bnd);
      env.wr(env.bte_addr(j, O_BTE_CTRL), (32'(dc) << 8) | modes[j]);
      mode_now[j] = modes[j];
      env.bcov.sample_prog(j, modes[j]);
    end
  endtask

  // Writes a new mode to tap j while it runs; the write's return cycle is kept for
  // check_boundary when the mode changes.
  task bus_mode(int j, int unsigned m);
    env.wr(env.bte_addr(j, O_BTE_CTRL), (32'(dcap) << 8) | m);
    if (m != mode_now[j] && m != 0 && mode_now[j] != 0) begin
      wr_at[j].push_back(env.agt[j].cycle);
      wr_mode[j].push_back(m);
    end
    mode_now[j] = m;
    env.bcov.sample_prog(j, m);
  endtask

  // Waits until tap j has no mode change pending (BTE_STATUS[2]).
  task wait_mode(int j);
    logic [31:0] st;
    int unsigned polls;
    polls = 0;
    do begin
      env.rd(env.bte_addr(j, O_BTE_STATUS), st);
      polls++;
      if (polls > 4000)
        env.fail($sformatf("tap %0d: BTE_STATUS %08h: mode change still pending", j, st));
    end while (st[2]);
    if (st[10:8] != mode_now[j])
      env.fail($sformatf("tap %0d: BTE_STATUS %08h: current mode is not %0d", j, st, mode_now[j]));
  endtask

  // Disables the encoders of mask; their disable SYNC drains into the stopped sink.
  task bus_disable(bit [3:0] mask);
    for (int j = 0; j < env.num_taps; j++) begin
      if (!mask[j]) continue;
      env.wr(env.bte_addr(j, O_BTE_CTRL), 0);
      mode_now[j] = 0;
      env.bcov.sample_prog(j, 0);
    end
    env.wait_sys(200);
  endtask

  task traffic(bit [3:0] mask, int unsigned n);
    for (int j = 0; j < env.num_taps; j++) if (mask[j]) env.agt[j].start(n);
  endtask

  // Waits for the traffic of mask to complete, then holds those ports quiet (no valid, readies
  // low), so that no mode records anything more before the capture stops.
  task traffic_wait(bit [3:0] mask);
    for (int j = 0; j < env.num_taps; j++) if (mask[j]) env.agt[j].wait_done();
    for (int j = 0; j < env.num_taps; j++) if (mask[j]) env.agt[j].idle();
    // Let the last handshakes through the capture, the tracker and the encoder pipeline.
    env.wait_sys(32);
  endtask

  // Data beats (R and W handshakes) of tap j's log per cycle of cyc cycles.
  function real data_util(int j, longint cyc);
    int unsigned n;
    n = 0;
    foreach (env.agt[j].cyc_log[i]) begin
      if (env.agt[j].cyc_log[i].wvalid && env.agt[j].cyc_log[i].wready) n++;
      if (env.agt[j].cyc_log[i].rvalid && env.agt[j].cyc_log[i].rready) n++;
    end
    return (cyc <= 0) ? 0.0 : real'(n) / real'(cyc);
  endfunction

  // Checks the bus sources of mask in the capture env.check_capture decoded. With allow_ovf
  // clear an OVERFLOW fails; with check_writes the mode-change writes are matched to the
  // MODE marks (check_boundary).
  task check_bus(bit [3:0] mask, bit allow_ovf, bit check_writes = 0);
    // The checks need each stream from the enable on: a capture larger than the sink (read
    // after the stop) would have lost its start.
    if (env.sdec.wrapped) env.fail("the capture wrapped the sink: the bus trace lost its start");
    for (int j = 0; j < env.num_taps; j++) begin
      string e;
      string who;
      bus_decoder d;
      bus_scoreboard sb;
      longint tr_off;
      if (!mask[j]) continue;
      who = $sformatf("tap %0d", j);
      d = env.bdec[j];
      sb = env.bsb[j];
      if (env.sdec.pkts[4+j].size() == 0) env.fail($sformatf("%s: no packet in the sink", who));
      e = d.decode(env.sdec.pkts[4+j]);
      if (e != "") bus_fail(j, {who, ": bus decoder: ", e});
      sb.build_expected(env.agt[j], max_out);
      tr_off = env.agt[j].cycle - env.agt[0].cycle;
      e = sb.check_cycles(who, d, env.tr_map, tr_off, dcap);
      if (e != "") bus_fail(j, e);
      e = sb.check_txns(who, d, dcap);
      if (e != "") bus_fail(j, e);
      if (check_writes) begin
        e = sb.check_boundary(who, d, wr_at[j], wr_mode[j], bound[j]);
        if (e != "") bus_fail(j, e);
      end
      n_ovf_total += d.n_overflow;
      n_pre_total += d.n_pre;
      // Every capture starts before its encoders are enabled: a bus source's stream must
      // begin with the SYNC of the enable (doc/stream.rst, When a SYNC is emitted).
      if (d.n_pre != 0)
        bus_fail(j, $sformatf(
                 "tap %0d: %0d packets before the SYNC of the enable (first: %s)",
                 j,
                 d.n_pre,
                 env.sdec.pkts[4+j][0].sprint()
                 ));
      n_txn_total += sb.n_matched;
      if (!allow_ovf && d.n_overflow != 0)
        env.fail($sformatf("%s: %0d OVERFLOW in a capture that must have none", who, d.n_overflow));
      check_counters(j, d, sb);
      sample_cov(j, d);
      $display("%s",
               $sformatf(
                 {"%s: %0d packets (%0d before the first SYNC), marks%s; %0d recorded cycles and ",
                  "%0d items checked on ",
                  "%0d driven cycles, %0d transactions (%0d dropped, %0d after a restart ",
                  "not attributable), %0d partial, %0d B owed to a write before a restart, ",
                  "%0d OVERFLOW (%0d records dropped), packet ts - trace count %0d..%0d"}, who,
                   env.sdec.pkts[4+j].size(), d.n_pre, sb.mode_seen, sb.n_cycles_checked,
                   d.items.size(), sb.ecyc.size(), sb.n_matched, sb.n_dropped, sb.n_ambig,
                   sb.n_partial, d.n_owed, d.n_overflow, d.dropped, sb.ts_dmin, sb.ts_dmax));
    end
    env.bcov.sample_switches(env.sdec);
  endtask

  // Prints what tap j's decoder saw (its marks and, with +DUMP, its packets), then fails.
  function void bus_fail(int j, string e);
    bus_decoder d;
    d = env.bdec[j];
    foreach (d.marks[a])
    if (a < 60 || $test$plusargs("DUMP"))
      $display(
        "  mark %0d: %s %s forced %0b after_ovf %0b ts %0d first cycle %0d placed %0d",
        a,
        d.marks[a].is_sync ? "SYNC" : "MODE",
        d.mode_name(
          d.marks[a].mode
        ),
        d.marks[a].forced,
        d.marks[a].after_ovf,
        d.marks[a].ts,
        d.marks[a].first_cyc,
        (a < env.bsb[j].mark_at.size()) ? env.bsb[j].mark_at[a] : -1
      );
    if ($test$plusargs("DUMP"))
      foreach (env.sdec.pkts[4+j][i]) $display("  %s", env.sdec.pkts[4+j][i].sprint());
    env.fail(e);
  endfunction

  // The encoder's counters against the stream and the driven traffic (cleared at enable).
  task check_counters(int j, bus_decoder d, bus_scoreboard sb);
    logic [31:0] v;
    int unsigned untrk;
    int unsigned orph;
    int unsigned forced;
    bit sat;
    untrk = 0;
    orph = 0;
    foreach (sb.ecyc[i]) begin
      untrk += sb.ecyc[i].marks[0] + sb.ecyc[i].marks[1];
      orph += sb.ecyc[i].marks[2] + sb.ecyc[i].marks[3];
    end
    // the address filter removes marks from the stream, not from the tracker's counters
    if (sb.f_on) begin
      untrk = sb.n_raw_untrk;
      orph = sb.n_raw_orph;
    end
    forced = 0;
    foreach (d.marks[a]) if (!d.marks[a].is_sync && d.marks[a].forced) forced++;
    env.rd(env.bte_addr(j, O_BTE_OVF_COUNT), v);
    if (v != d.n_overflow)
      env.fail($sformatf("tap %0d: BTE_OVF_COUNT %0d, %0d OVERFLOW packets", j, v, d.n_overflow));
    sat = 0;
    env.rd(env.bte_addr(j, O_BTE_DROP_COUNT), v);
    if (v != d.dropped && d.dropped < 65535 * d.n_overflow)
      env.fail($sformatf("tap %0d: BTE_DROP_COUNT %0d, OVERFLOW packets count %0d", j, v, d.dropped
               ));
    if (d.n_overflow == 0) begin
      env.rd(env.bte_addr(j, O_BTE_REC_COUNT), v);
      if (v != d.n_records)
        env.fail($sformatf("tap %0d: BTE_REC_COUNT %0d, %0d records in the sink", j, v, d.n_records
                 ));
      env.rd(env.bte_addr(j, O_BTE_FORCED), v);
      if (v != forced)
        env.fail($sformatf("tap %0d: BTE_FORCED_COUNT %0d, %0d forced MODE marks", j, v, forced));
    end
    env.rd(env.bte_addr(j, O_BTE_UNTRACKED), v);
    if (v != untrk)
      env.fail($sformatf("tap %0d: BTE_UNTRACKED_COUNT %0d, the tracker rules give %0d", j, v, untrk
               ));
    env.rd(env.bte_addr(j, O_BTE_ORPHAN), v);
    if (v != orph)
      env.fail($sformatf("tap %0d: BTE_ORPHAN_COUNT %0d, the tracker rules give %0d", j, v, orph));
    env.rd(env.bte_addr(j, O_BTE_STATUS), v);
    if (v[3] != (d.n_overflow != 0) || v[4] != (orph + sb.n_xm[sb.XM_WR_EARLY] != 0))
      env.fail($sformatf(
               "tap %0d: BTE_STATUS %08h with %0d OVERFLOW, %0d orphans, %0d early write responses",
               j,
               v,
               d.n_overflow,
               orph,
               sb.n_xm[sb.XM_WR_EARLY]
               ));
    if (!chk_xm) return;
    env.rd(env.bte_addr(j, O_BTE_PREEN), v);
    if (v != sb.n_xm[sb.XM_WR_PREEN] + sb.n_xm[sb.XM_RD_PREEN])
      env.fail($sformatf(
               "tap %0d: BTE_PREEN_COUNT %0d, the tracker rules give %0d",
               j,
               v,
               sb.n_xm[sb.XM_WR_PREEN] + sb.n_xm[sb.XM_RD_PREEN]
               ));
    env.rd(env.bte_addr(j, O_BTE_EARLY_B), v);
    if (v != sb.n_xm[sb.XM_WR_EARLY])
      env.fail(
        $sformatf(
        "tap %0d: BTE_EARLY_B_COUNT %0d, the tracker rules give %0d", j, v, sb.n_xm[sb.XM_WR_EARLY]
        ));
  endtask

  function void sample_cov(int j, bus_decoder d);
    foreach (d.marks[a]) begin
      if (d.marks[a].is_sync) begin
        if (d.marks[a].mode != 0) env.bcov.sample_sync(j, d.marks[a].mode);
      end else begin
        env.bcov.sample_trans(d.marks[a].from_mode, d.marks[a].mode, d.marks[a].forced);
      end
    end
    foreach (d.ovf_mode[i]) env.bcov.sample_ovf(j, d.ovf_mode[i]);
    foreach (d.cov_kind[i]) env.bcov.sample_rec(d.cov_kind[i], d.cov_mode[i]);
    foreach (d.txns[i]) begin
      if (d.txn_partial[i]) continue;
      env.bcov.sample_txn(d.txns[i].dir == axi_txn_rec::WR, d.txns[i].nbeats(), d.txns[i].resp,
                          d.txn_amode[i]);
    end
    foreach (d.cycs[i]) begin
      if (d.cycs[i].marks[0] || d.cycs[i].marks[2])
        env.bcov.sample_mark(1, d.cycs[i].marks[0], d.cycs[i].marks[2]);
      if (d.cycs[i].marks[1] || d.cycs[i].marks[3])
        env.bcov.sample_mark(0, d.cycs[i].marks[1], d.cycs[i].marks[3]);
    end
  endfunction

  // Drives the commit-log streams loaded into the cores of cmask piece events per core at a
  // time while the taps of tmask carry traffic, and reads the sink between pieces whenever a
  // quarter of it is unread. The bus traffic stops with each piece (in-flight transactions
  // complete, the ports go quiet) so that the sink cannot be overwritten while it is read.
  task run_pieces_bus(bit [3:0] cmask, bit [3:0] tmask, int unsigned piece);
    retire_bfm#(RW)::slot_t full[4][$];
    int unsigned at[4];
    bit left;
    longint t0;
    busy_cycles = 0;
    bus_rate_pkg::clear();
    for (int c = 0; c < env.num_cores; c++) begin
      full[c] = env.rt[c].events;
      at[c]   = 0;
    end
    do begin
      left = 0;
      for (int c = 0; c < env.num_cores; c++) begin
        if (!cmask[c]) continue;
        env.rt[c].events.delete();
        for (int unsigned i = at[c]; i < at[c] + piece && i < full[c].size(); i++)
        env.rt[c].events.push_back(full[c][i]);
        at[c] += env.rt[c].events.size();
        if (at[c] < full[c].size()) left = 1;
      end
      t0 = env.agt[0].cycle;
      bus_rate_pkg::on = 1;
      traffic(tmask, 1000000);
      env.run_cores(cmask);
      for (int j = 0; j < env.num_taps; j++) if (tmask[j]) env.agt[j].drain();
      busy_cycles += env.agt[0].cycle - t0;
      bus_rate_pkg::on = 0;
      for (int j = 0; j < env.num_taps; j++) if (tmask[j]) env.agt[j].idle();
      env.wait_sys(32);
      env.drain(env.depth / 4);
    end while (left);
    for (int c = 0; c < env.num_cores; c++) env.rt[c].events = full[c];
  endtask

  // Figures of the rate monitor (bus_rate_pkg) over the traffic of the last capture, per tap
  // of tmask: what the tap asks of the encoder's message builder and where the path held it
  // back; brief: only the entries asked, the funnel's words and the dropped cycles.
  function void rate_figures(string tag, bit [3:0] tmask, bit brief = 0);
    real c;
    real tc;
    c  = (bus_rate_pkg::cyc == 0) ? 1.0 : real'(bus_rate_pkg::cyc);
    tc = (bus_rate_pkg::tcyc == 0) ? 1.0 : real'(bus_rate_pkg::tcyc);
    for (int j = 0; j < env.num_taps; j++) begin
      if (!tmask[j]) continue;
      $display("FIGURE %s_buf_entries_per_cycle_tap%0d %.3f", tag, j, bus_rate_pkg::ent[j] / c);
      if (!brief) begin
        $display("FIGURE %s_builder_entries_per_cycle_tap%0d %.3f", tag, j,
                 bus_rate_pkg::pop[j] / c);
        $display("FIGURE %s_messages_per_cycle_tap%0d %.3f", tag, j, bus_rate_pkg::msgs[j] / c);
        $display("FIGURE %s_pktz_stall_tap%0d %.3f", tag, j, bus_rate_pkg::msg_stall[j] / c);
        $display("FIGURE %s_pktz_words_per_cycle_tap%0d %.3f", tag, j, bus_rate_pkg::words[j] / c);
        $display("FIGURE %s_pktz_fifo_wait_tap%0d %.3f", tag, j, bus_rate_pkg::fifo_wait[j] / c);
        $display("FIGURE %s_funnel_wait_tap%0d %.3f", tag, j, bus_rate_pkg::fun_wait[j] / tc);
      end
      $display("FIGURE %s_funnel_words_per_cycle_tap%0d %.3f", tag, j,
               bus_rate_pkg::fun_words[j] / tc);
      $display("FIGURE %s_dropped_cycles_tap%0d %0d (builder %0d, packetizer %0d, funnel %0d)",
               tag, j, bus_rate_pkg::drop[j], bus_rate_pkg::drop_bld[j],
               bus_rate_pkg::drop_pktz[j], bus_rate_pkg::drop_fun[j]);
    end
  endfunction

  // One capture of bus traffic on the taps of tmask in modes[j] (n transactions each), with
  // the cores of cmask running random streams of ncore events at the same time, then the
  // full check of both.
  task capture_bus(bit [3:0] tmask, int unsigned modes[4], bit dc, int unsigned n,
                   bit [3:0] cmask = 0, int unsigned ncore = 0, bit allow_ovf = 1);
    env.clear_expect();
    env.start_capture(0);
    if (cmask != 0) env.enable_cores(cmask);
    bus_enable(tmask, modes, dc);
    env.wait_sys(16);
    for (int c = 0; c < env.num_cores; c++) begin
      if (!cmask[c]) continue;
      env.rt[c].gen_random(ncore, env.seed * 29 + c + 1);
      env.rt[c].bubble_pct = 30;
    end
    bus_rate_pkg::clear();
    bus_rate_pkg::on = 1;
    traffic(tmask, n);
    if (cmask != 0) env.run_cores(cmask);
    traffic_wait(tmask);
    bus_rate_pkg::on = 0;
    env.stop_capture();
    begin
      logic [31:0] st;
      env.rd(env.A_SINK_STATUS, st);
      if (st[1]) env.fail("the capture wrapped the sink: the test's traffic is too large for it");
    end
    env.check_capture(cmask, 0, 1, 0, 1);
    check_bus(tmask, allow_ovf);
    bus_disable(tmask);
    if (cmask != 0) env.disable_cores(cmask);
  endtask
endclass
