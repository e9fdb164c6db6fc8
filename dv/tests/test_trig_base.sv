// test_trig_base: base of the tb_dts tests of the trigger unit and the system message source.
// It holds one trig_tap_drv per tap, the trigger interrupt pin (irq_trigger_o, carried by a
// clk_if), the reference model (idl_sys_model_pkg::sys_model) and the coverage, and gives the
// helpers the tests share:
// * register access to frame 5 (trigger unit) and frame 8 (system source), programming the
//   model and the registers together, with the comparator lock protocol of doc/trig.rst
//   (clear EN, poll CMP_STATUS.ACTIVE, write, set EN);
// * slot monitors per core (what the comparator slices sample: the pins at the falling edge
//   before the capturing edge) and the tap drivers' handshake logs, turned into the model's
//   groups in arrival order (feed): arrival estimated from doc/trig.rst, Latency (core: 3 core
//   + 5 to 6 system cycles, tap: 4 system cycles); groups that could swap order in the
//   hardware fail the test when order matters (the stimulus must space them);
// * readout of the sink and the check of the system source's packets against the model,
//   with each TRIGGER and SEQ packet's timestamp against its group's time.
class test_trig_base #(
  int RW = 2  // retirement slots per core
) extends dts_test #(RW);
  localparam logic [16:0] A_TRIG = 17'h05000;
  localparam logic [16:0] A_SYS = 17'h08000;
  localparam logic [16:0] A_IRQ_STATUS = 17'h00020;
  localparam logic [16:0] A_IRQ_ENABLE = 17'h00024;
  // Clock periods of tb_dts in its time unit (ps): core about 2222, system 2500, trace 2506.
  localparam real T_CORE = 2222.0;
  localparam real T_SYS = 2500.0;
  localparam real T_TRACE = 2506.0;

  // One model group: one core cycle with a hit, or one tap handshake.
  typedef struct {
    bit          is_tap;
    int unsigned idx;      // core or tap
    int unsigned src;      // tap: CSRC_AR..CSRC_W
    int unsigned n;        // core: valid slots
    bit [63:0]   pcs[2];   // core: slot pcs (valid slots, slot 0 first)
    int unsigned its[2];   // core: slot itypes
    bit [63:0]   x;        // tap: handshake value
    realtime     t;        // core: falling edge before the capture; tap: sampling edge
    realtime     t_arr;    // estimated arrival at the event stage
    longint      tcyc;     // trace cycles at t
    int          grp;      // model group number (-1: not fed)
  } grp_t;

  idl_sys_model_pkg::sys_model mdl;
  trig_tap_drv                 drv[4];
  virtual clk_if               irq_vif;
  trig_coverage                tcov;
  grp_t                        mon_q[$];     // core cycles seen by the monitors
  grp_t                        fed[$];       // groups given to the model, by group number
  bit                          mon_on[4];
  int                          tap_at[4];    // next handshake of drv[j].hs_q to feed
  int                          d_core_min = 1000;
  int                          d_core_max = -1000;
  int                          d_tap_min = 1000;
  int                          d_tap_max = -1000;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    tcov = new();
    mdl  = new(env.num_cores, env.num_taps);
  endfunction

  function void connect(virtual idl_axi_if taps[4], virtual tb_ctrl_if ctl, virtual clk_if irq);
    for (int j = 0; j < env.num_taps; j++) begin
      drv[j] = new(j, taps[j], ctl);
      drv[j].idle();
      tap_at[j] = 0;
      // The directed handshakes keep no AXI ordering between channels (an R beat with no AR
      // before it): the tap's protocol checker is told to accept responses with no request.
      env.bus_orphan_ok[j] = 1'b1;
    end
    irq_vif = irq;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  task twr(logic [11:0] ofs, logic [31:0] d);
    env.wr(A_TRIG + 17'(ofs), d);
  endtask

  task trd(logic [11:0] ofs, output logic [31:0] d);
    env.rd(A_TRIG + 17'(ofs), d);
  endtask

  task swr(logic [11:0] ofs, logic [31:0] d);
    env.wr(A_SYS + 17'(ofs), d);
  endtask

  task srd(logic [11:0] ofs, output logic [31:0] d);
    env.rd(A_SYS + 17'(ofs), d);
  endtask

  function logic [11:0] cmp_ofs(int k, int r);
    return 12'(idl_sys_model_pkg::O_CMP_CTRL0 + 32'h20 * k + 4 * r);
  endfunction

  function logic [11:0] cnt_ofs(int c, int r);
    return 12'(idl_sys_model_pkg::O_CNT_CTRL0 + 32'h10 * c + 4 * r);
  endfunction

  // Comparator k to configuration c by the lock protocol; EN last (with the fields).
  task set_cmp(int k, idl_sys_model_pkg::cmp_cfg_t c);
    logic [31:0] d;
    idl_sys_model_pkg::cmp_cfg_t off;
    int unsigned polls;
    off = mdl.cmp[k];
    off.en = 0;
    mdl.write_cmp(k, off);
    twr(cmp_ofs(k, 0), mdl.cmp_ctrl_word(k));
    polls = 0;
    do begin
      trd(cmp_ofs(k, 5), d);
      polls++;
      if (polls > 200) env.fail($sformatf("CMP_STATUS_%0d %08h: still active", k, d));
    end while (d[0]);
    if (d[1]) env.fail($sformatf("CMP_STATUS_%0d %08h: locked with EN 0 and ACTIVE 0", k, d));
    twr(cmp_ofs(k, 1), c.a[31:0]);
    twr(cmp_ofs(k, 2), c.a[63:32]);
    twr(cmp_ofs(k, 3), c.b[31:0]);
    twr(cmp_ofs(k, 4), c.b[63:32]);
    mdl.write_cmp(k, c);
    twr(cmp_ofs(k, 0), mdl.cmp_ctrl_word(k));
  endtask

  function idl_sys_model_pkg::cmp_cfg_t cmp_cfg(int unsigned mode, int unsigned src,
                                                int unsigned idx, bit [63:0] a, bit [63:0] b);
    idl_sys_model_pkg::cmp_cfg_t c;
    c.en   = 1;
    c.mode = mode;
    c.src  = src;
    c.idx  = idx;
    c.a    = a;
    c.b    = b;
    return c;
  endfunction

  // Comparator k matching exactly x on src/idx.
  task set_cmp_eq(int k, int unsigned src, int unsigned idx, bit [63:0] x);
    set_cmp(k, cmp_cfg(idl_sys_model_pkg::CMODE_MASK, src, idx, x, '1));
  endtask

  task set_cnt(int c, int unsigned evt, bit en, bit reload, bit [31:0] rl);
    mdl.cnt[c].evt = evt;
    mdl.cnt[c].en = en;
    mdl.cnt[c].reload = reload;
    mdl.cnt[c].rl = rl;
    twr(cnt_ofs(c, 1), rl);
    twr(cnt_ofs(c, 0), mdl.cnt_ctrl_word(c));
  endtask

  task set_seq(int s, bit en0, int unsigned evt0, int unsigned next0, bit en1 = 0,
               int unsigned evt1 = 0, int unsigned next1 = 0);
    mdl.seq[s].en0 = en0;
    mdl.seq[s].evt0 = evt0;
    mdl.seq[s].next0 = next0;
    mdl.seq[s].en1 = en1;
    mdl.seq[s].evt1 = evt1;
    mdl.seq[s].next1 = next1;
    twr(12'(idl_sys_model_pkg::O_SEQ_TRANS0 + 4 * s), mdl.seq_word(s));
  endtask

  // TRIG_CTRL write (EN set) with the trigger conditions, arming when arm is set.
  task set_trig(bit evt_en, int unsigned evt, bit seq_en, int unsigned final_st, bit arm = 1);
    idl_sys_model_pkg::trig_cfg_t t;
    t.en = 1;
    t.evt_en = evt_en;
    t.evt = evt;
    t.seq_en = seq_en;
    t.final_st = final_st;
    mdl.write_trig(t, arm);
    twr(idl_sys_model_pkg::O_TRIG_CTRL, mdl.trig_ctrl_word(arm));
  endtask

  task arm();
    mdl.write_trig(mdl.trig, 1);
    twr(idl_sys_model_pkg::O_TRIG_CTRL, mdl.trig_ctrl_word(1));
  endtask

  task disarm();
    idl_sys_model_pkg::trig_cfg_t t;
    t = mdl.trig;
    t.en = 0;
    mdl.write_trig(t, 0);
    twr(idl_sys_model_pkg::O_TRIG_CTRL, mdl.trig_ctrl_word(0));
  endtask

  task sys_enable(bit en, int unsigned period = 0);
    if (en) swr(idl_sys_model_pkg::O_SYS_SYNC_PERIOD, period);
    mdl.write_sys_en(en);
    swr(idl_sys_model_pkg::O_SYS_CTRL, 32'(en));
  endtask

  task stim(int n, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    mdl.stim(n, data, strb);
    env.apb.write(A_SYS + 17'(idl_sys_model_pkg::O_SYS_STIM1 + 4 * (n - 1)), data, strb, err);
    if (err) env.fail($sformatf("PSLVERR on SYS_STIM%0d", n));
  endtask

  // TRIG_STATUS, TRIG_COUNT, every CNT_VALUE and CMP_HITS against the model.
  task check_regs(string where);
    logic [31:0] d;
    trd(idl_sys_model_pkg::O_TRIG_STATUS, d);
    if (d != mdl.trig_status_word())
      env.fail($sformatf("%s: TRIG_STATUS %08h, model %08h", where, d, mdl.trig_status_word()));
    trd(idl_sys_model_pkg::O_TRIG_COUNT, d);
    if (d != mdl.trig_count)
      env.fail($sformatf("%s: TRIG_COUNT %0d, model %0d", where, d, mdl.trig_count));
    for (int c = 0; c < idl_pkg::NUM_CNT; c++) begin
      trd(cnt_ofs(c, 2), d);
      if (d != mdl.cnt_value[c])
        env.fail($sformatf("%s: CNT_VALUE_%0d %0d, model %0d", where, c, d, mdl.cnt_value[c]));
    end
    for (int k = 0; k < idl_pkg::NUM_CMP; k++) begin
      trd(cmp_ofs(k, 6), d);
      if (d != mdl.cmp_hits[k]) begin
        dump_trig();
        env.wait_sys(1000);
        dump_trig();
        env.fail($sformatf("%s: CMP_HITS_%0d %0d, model %0d", where, k, d, mdl.cmp_hits[k]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Slot monitors and groups
  // ---------------------------------------------------------------------------------------
  // Monitor of core c: every cycle with a valid slot, as the comparator slice samples it.
  task mon_core(int c);
    forever begin
      @(negedge env.cvif[c].clk);
      if (!mon_on[c]) continue;
      begin
        grp_t g;
        g.is_tap = 0;
        g.idx = c;
        g.n = 0;
        for (int k = 0; k < RW; k++) begin
          if (env.rvif[c].valid[k] !== 1'b1) continue;
          g.pcs[g.n] = env.rvif[c].pc[k];
          g.its[g.n] = env.rvif[c].itype[k];
          g.n++;
        end
        if (g.n == 0) continue;
        g.t = $realtime;
        g.t_arr = g.t + 3.5 * T_CORE + 5.5 * T_SYS;
        g.tcyc = env.ctl.trace_cycles;
        g.grp = -1;
        mon_q.push_back(g);
      end
    end
  endtask

  function void start_monitors();
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int cc = c;
      mon_on[cc] = 1;
      fork
        mon_core(cc);
      join_none
    end
  endfunction

  // Hits of any enabled comparator in group g under the model's configuration.
  function bit grp_hits(grp_t g);
    for (int k = 0; k < idl_pkg::NUM_CMP; k++) begin
      if (g.is_tap) begin
        if (mdl.tap_hits(k, g.idx, g.src, g.x) != 0) return 1;
      end else begin
        bit [63:0] p[$];
        int unsigned it[$];
        for (int i = 0; i < g.n; i++) begin
          p.push_back(g.pcs[i]);
          it.push_back(g.its[i]);
        end
        if (mdl.pc_hits(k, g.idx, p, it) != 0) return 1;
      end
    end
    return 0;
  endfunction

  // Gives the model every group with a hit since the last call, in estimated arrival order.
  // With ordered set, two groups whose arrivals are less than four system cycles apart fail
  // the test (their order, or their sharing one cycle, is not defined by the stimulus).
  function void feed(bit ordered = 1);
    grp_t q[$];
    foreach (mon_q[i]) if (grp_hits(mon_q[i])) q.push_back(mon_q[i]);
    mon_q.delete();
    for (int j = 0; j < env.num_taps; j++) begin
      while (tap_at[j] < drv[j].hs_q.size()) begin
        grp_t g;
        trig_tap_drv::hs_t h;
        h = drv[j].hs_q[tap_at[j]];
        tap_at[j]++;
        g.is_tap = 1;
        g.idx = j;
        g.src = 32'(h.ch) + 1;
        g.x = h.value;
        g.n = 0;
        g.t = h.t;
        g.t_arr = h.t + 3.5 * T_SYS;
        g.tcyc = h.tcyc;
        g.grp = -1;
        if (grp_hits(g)) q.push_back(g);
      end
    end
    q.sort with (item.t_arr);
    foreach (q[i]) begin
      bit [63:0] p[$];
      int unsigned it[$];
      if (ordered && i > 0 && q[i].t_arr - q[i-1].t_arr < 4.0 * T_SYS)
        env.fail($sformatf(
                 "stimulus: groups %s %0d at %0t and %s %0d at %0t arrive too close together",
                 q[i-1].is_tap ? "tap" : "core",
                 q[i-1].idx,
                 q[i-1].t,
                 q[i].is_tap ? "tap" : "core",
                 q[i].idx,
                 q[i].t
                 ));
      if (q[i].is_tap) q[i].grp = mdl.tap_hs(q[i].idx, q[i].src, q[i].x);
      else begin
        for (int s = 0; s < q[i].n; s++) begin
          p.push_back(q[i].pcs[s]);
          it.push_back(q[i].its[s]);
        end
        q[i].grp = mdl.pc_cycle(q[i].idx, p, it);
      end
      fed.push_back(q[i]);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------------------
  // Appends to core c's BFM stream n filler instructions that no comparator of the test
  // matches (sequential pcs from base), so that the events around them are spaced.
  function void push_fill(int c, int unsigned n, ref bit [63:0] fill_pc);
    for (int unsigned i = 0; i < n; i++) begin
      env.rt[c].push(fill_pc, idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 8'h00);
      fill_pc += 4;
    end
  endfunction

  // Drives core c's BFM stream (bubbles off, every slot filled) and waits for its end.
  task drive_core(int c);
    env.rt[c].bubble_pct = 0;
    env.rt[c].fill_pct = 100;
    env.rt[c].done = 0;
    env.rt[c].run();
    env.wait_sys(40);
  endtask

  // ---------------------------------------------------------------------------------------
  // Sink readout and the system source's packets
  // ---------------------------------------------------------------------------------------
  // Starts a capture of the system source only (the core encoders stay disabled), the sink
  // in mode with post words after the trigger, and the system source enabled.
  task start_sys_capture(int unsigned mode = 0, int unsigned post = 0, int unsigned period = 0);
    env.clear_expect();
    mdl.exp_q.delete();
    env.start_capture(mode, post);
    sys_enable(1, period);
  endtask

  // Ends the capture (SINK_CTRL.STOP: the system source answers the flush with a SYNC) and
  // disables the system source.
  task stop_sys_capture();
    env.stop_capture();
    mdl.flush_sync();
    sys_enable(0);
  endtask

  // Reads and decodes the whole sink.
  task read_stream(bit allow_trunc = 0);
    string e;
    env.sdec.read_sink();
    e = env.sdec.decode(env.sdec.raw, allow_trunc);
    if (e != "") env.fail({"stream decoder: ", e});
  endtask

  // The system source's packets in the decoded sink against the model's exp_q: exactly,
  // in order; every SYNC with all six timestamp bytes; each packet caused by a group with
  // its timestamp in the window that the latencies of doc/trig.rst allow after the group,
  // in trace cycles counted by the testbench (which the timestamp trails by its reset offset
  // of 2 and the system receiver's lag of 3 Ts + Tt to 5 Ts + Tt, 4 to 6 trace cycles,
  // doc/timestamp.rst): a core slot 3 core + 5 to 6 system cycles before the trigger, -3 to 6;
  // a tap handshake sampled 3 to 4 system cycles before, -7 to 3.
  function void check_sys_pkts(string where);
    int unsigned types[$];
    byte unsigned pays[$][$];
    string e;
    foreach (env.sdec.pkts[8][i]) begin
      types.push_back(env.sdec.pkts[8][i].ptype);
      pays.push_back(env.sdec.pkts[8][i].payload);
      if (env.sdec.pkts[8][i].ptype == idl_pkg::PKT_SYNC && env.sdec.pkts[8][i].tsn != 6)
        env.fail($sformatf(
                 "%s: system SYNC with %0d timestamp bytes (%s)",
                 where,
                 env.sdec.pkts[8][i].tsn,
                 env.sdec.pkts[8][i].sprint()
                 ));
    end
    e = mdl.compare(types, pays);
    if (e != "") begin
      foreach (env.sdec.pkts[8][i]) $display("  got %s", env.sdec.pkts[8][i].sprint());
      foreach (mdl.exp_q[i])
      $display(
        "  exp %s group %0d",
        idl_sys_model_pkg::sys_model::pkt_str(
          mdl.exp_q[i].ptype, mdl.exp_q[i].payload
        ),
        mdl.exp_q[i].grp
      );
      env.fail({where, ": ", e});
    end
    foreach (mdl.exp_q[i]) begin
      grp_t g;
      longint d;
      if (mdl.exp_q[i].grp < 0) continue;
      g = fed[mdl.exp_q[i].grp];
      d = longint'(env.sdec.pkts[8][i].ts) - g.tcyc;
      if (g.is_tap) begin
        if (d < d_tap_min) d_tap_min = int'(d);
        if (d > d_tap_max) d_tap_max = int'(d);
      end else begin
        if (d < d_core_min) d_core_min = int'(d);
        if (d > d_core_max) d_core_max = int'(d);
      end
      if (g.is_tap ? (d < -7 || d > 3) : (d < -3 || d > 6))
        env.fail($sformatf(
                 "%s: %s has timestamp %0d, its %s %0d group at trace cycle %0d (%0d apart)",
                 where,
                 env.sdec.pkts[8][i].sprint(),
                 env.sdec.pkts[8][i].ts,
                 g.is_tap ? "tap" : "core",
                 g.idx,
                 g.tcyc,
                 d
                 ));
    end
    tcov.sample_pkts(env.sdec.pkts[8]);
    tcov.sample_cmp(mdl);
    tcov.sample_tc(mdl);
    $display("%s: %0d system packets as the model predicts", where, types.size());
  endfunction

  // Prints the timestamp distance from a group to its packets (trace cycles).
  function void print_figures();
    if (d_core_max >= d_core_min)
      $display("FIGURE trig_core_slot_to_packet_ts %0d..%0d", d_core_min, d_core_max);
    if (d_tap_max >= d_tap_min)
      $display("FIGURE trig_tap_handshake_to_packet_ts %0d..%0d", d_tap_min, d_tap_max);
  endfunction

  // The decoded packet of the system source with type ptype, n-th (0 first); null if none.
  function dts_pkt sys_pkt(int unsigned ptype, int n = 0);
    foreach (env.sdec.pkts[8][i]) begin
      if (env.sdec.pkts[8][i].ptype != ptype) continue;
      if (n == 0) return env.sdec.pkts[8][i];
      n--;
    end
    return null;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sink positions
  // ---------------------------------------------------------------------------------------
  // Word of the sink that holds byte ofs of the decoded buffer (after read_sink).
  function int unsigned word_of(int unsigned ofs);
    int unsigned wb;
    int unsigned fill;
    int unsigned oldest;
    wb     = env.funnel_w / 8;
    fill   = env.sdec.raw.size() / wb;
    oldest = (env.sdec.wptr + env.depth - fill) % env.depth;
    return (oldest + ofs / wb) % env.depth;
  endfunction

  // Distance from a to b going forward around the buffer.
  function int unsigned fwd(int unsigned a, int unsigned b);
    return (b >= a) ? b - a : b + env.depth - a;
  endfunction

  // The sink's trigger record against the first TRIGGER packet of the decoded capture: the
  // packet lies at or after SINK_TRIG_PTR, at most max_words later. Returns the distance.
  task check_trig_pos(int unsigned max_words, output int unsigned dwords);
    logic [31:0] st;
    logic [31:0] tp;
    dts_pkt pk;
    int unsigned dtp;
    int unsigned dw;
    env.rd(env.A_SINK_STATUS, st);
    env.rd(env.A_SINK_TRIGPTR, tp);
    pk = sys_pkt(idl_pkg::PKT_TRIGGER);
    if (pk == null) env.fail("no TRIGGER packet in the sink");
    if (!st[2]) env.fail($sformatf("SINK_STATUS %08h: triggered not set", st));
    dtp = fwd(env.sdec.start_ptr, tp[30:0]);
    dw  = fwd(env.sdec.start_ptr, word_of(pk.offset));
    if (dw < dtp || dw > dtp + max_words)
      env.fail($sformatf(
               "TRIGGER packet in word %0d, SINK_TRIG_PTR %0d: not within %0d words after",
               word_of(
                 pk.offset
               ),
               tp[30:0],
               max_words
               ));
    dwords = dw - dtp;
  endtask

  task wait_stopped(output logic [31:0] st);
    int unsigned polls;
    polls = 0;
    do begin
      env.rd(env.A_SINK_STATUS, st);
      polls++;
      if (polls > 20000) begin
        dump_trig();
        env.fail($sformatf("capture did not stop (SINK_STATUS %08h)", st));
      end
    end while (!st[3]);
  endtask

  // Prints the trigger unit's and the system source's registers (diagnosis).
  task dump_trig();
    logic [31:0] d[4];
    trd(idl_sys_model_pkg::O_TRIG_CTRL, d[0]);
    trd(idl_sys_model_pkg::O_TRIG_STATUS, d[1]);
    trd(idl_sys_model_pkg::O_TRIG_COUNT, d[2]);
    srd(idl_sys_model_pkg::O_SYS_STATUS, d[3]);
    $display({"TRIG_CTRL %08h TRIG_STATUS %08h TRIG_COUNT %0d SYS_STATUS %08h ",
              "(model: status %08h count %0d)"}, d[0], d[1], d[2], d[3], mdl.trig_status_word(),
               mdl.trig_count);
    for (int k = 0; k < idl_pkg::NUM_CMP; k++) begin
      trd(cmp_ofs(k, 0), d[0]);
      trd(cmp_ofs(k, 5), d[1]);
      trd(cmp_ofs(k, 6), d[2]);
      if (d[0] != 0 || d[2] != 0 || mdl.cmp[k].en)
        $display(
          "CMP_CTRL_%0d %08h CMP_STATUS %08h CMP_HITS %0d (model: ctrl %08h hits %0d)",
          k,
          d[0],
          d[1],
          d[2],
          mdl.cmp_ctrl_word(
            k
          ),
          mdl.cmp_hits[k]
        );
    end
  endtask
endclass
