// test_trig_modes: the match modes (mask, inside, outside, greater, less, reserved) on the
// retired pc of a core and on the data and address lanes of a tap, with values at and next
// to the bounds. Per round: the eight comparators get modes and bounds (round 0 directed:
// mask with a partial mask, inside [A, B], outside, greater than A, less than A, inside with
// A > B (empty), reserved mode 5, reserved source 5; later rounds random), first on the pc
// of core r mod NUM_CORES, then on the channel r mod 4 of tap r mod NUM_TAPS. The stimulus:
// A - 1, A, A + 1, B - 1, B, B + 1, 0, all ones, values under the mask, random values, in
// both slots of a cycle, in trap slots (which a pc comparator ignores) and on invalid slots
// (the BFM drives junk there, bubbles on). CMP_HITS of each comparator against sys_model.
// Also the lock rule: while a comparator is enabled, writes of CMP_A_LO and of CMP_CTRL with
// another mode answer PSLVERR and change nothing; CMP_STATUS reads locked; a write that
// sets EN clears CMP_HITS; a comparator on a core index at NUM_CORES never matches.
//   +ROUNDS=<n> (default 4)
//   +EDGES: in the random rounds every mode once a round on the eight comparators, a reserved
//     source now and then, greater than all ones and less than 0 (no hit possible)
class test_trig_modes #(
  int RW = 2
) extends test_trig_base #(RW);
  bit [63:0] vals[$];
  idl_sys_model_pkg::cmp_cfg_t ncfg[8];  // configurations picked for the round
  bit edges;  // +EDGES

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function bit [63:0] r64();
    return {$urandom, $urandom};
  endfunction

  // Modes and bounds of the eight comparators for round r on source src, index idx.
  function void pick(int r, int unsigned src, int unsigned idx, bit addr);
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] m;
    bit [63:0] lim;
    lim = addr ? 64'((1 << idl_pkg::AXI_ADDR_W) - 1) : '1;
    a = r64() & lim;
    b = a + 64'($urandom_range(2, 4000));
    if (b > lim || b < a) b = lim;
    m = r64() | 64'hF;
    if (r == 0) begin
      ncfg[0] = cmp_cfg(idl_sys_model_pkg::CMODE_MASK, src, idx, a, m & lim);
      ncfg[1] = cmp_cfg(idl_sys_model_pkg::CMODE_IN, src, idx, a, b);
      ncfg[2] = cmp_cfg(idl_sys_model_pkg::CMODE_OUT, src, idx, a, b);
      ncfg[3] = cmp_cfg(idl_sys_model_pkg::CMODE_GT, src, idx, b, 0);
      ncfg[4] = cmp_cfg(idl_sys_model_pkg::CMODE_LT, src, idx, a, 0);
      ncfg[5] = cmp_cfg(idl_sys_model_pkg::CMODE_IN, src, idx, b, a);
      ncfg[6] = cmp_cfg(5, src, idx, a, m);
      ncfg[7] = cmp_cfg(idl_sys_model_pkg::CMODE_OUT, 5, idx, a, b);
    end else begin
      for (int k = 0; k < 8; k++) begin
        bit [63:0] ka;
        bit [63:0] kb;
        int unsigned mode;
        int unsigned ksrc;
        mode = ($urandom_range(0, 15) == 0) ? $urandom_range(5, 7) : $urandom_range(0, 4);
        ksrc = src;
        // +EDGES: every mode once a round (reserved ones included), a reserved source on
        // some comparators, and greater than all ones / less than 0 (never a hit)
        if (edges) begin
          mode = (32'(k) + 32'(r)) % 8;
          if ($urandom_range(0, 3) == 0) ksrc = $urandom_range(5, 7);
        end
        ka = (k < 4) ? a : b;
        kb = (mode == idl_sys_model_pkg::CMODE_MASK) ? (r64() | 64'hFF) : b + 64'(k);
        if ($urandom_range(0, 7) == 0) kb = ka - 1;
        if (edges && mode == idl_sys_model_pkg::CMODE_GT && $urandom_range(0, 1) == 0) ka = lim;
        if (edges && mode == idl_sys_model_pkg::CMODE_LT && $urandom_range(0, 1) == 0) ka = 0;
        ncfg[k] = cmp_cfg(mode, ksrc, idx, ka, kb);
      end
    end
    vals.delete();
    for (int k = 0; k < 8; k++) begin
      bit [63:0] x[$];
      x = '{ncfg[k].a - 1, ncfg[k].a, ncfg[k].a + 1, ncfg[k].b - 1, ncfg[k].b, ncfg[k].b + 1};
      foreach (x[i]) vals.push_back(x[i] & lim);
      // values under the mask: A's bits where B is set, random elsewhere
      vals.push_back(((ncfg[k].a & ncfg[k].b) | (r64() & ~ncfg[k].b)) & lim);
    end
    vals.push_back(0);
    vals.push_back(lim);
    for (int i = 0; i < 8; i++) vals.push_back(r64() & lim);
  endfunction

  // Writes the eight picked configurations (lock protocol) and checks the lock rule on one.
  task program_all();
    for (int k = 0; k < 8; k++) set_cmp(k, ncfg[k]);
  endtask

  task check_lock(int k);
    logic [31:0] d;
    bit err;
    trd(cmp_ofs(k, 5), d);
    if (!d[1]) env.fail($sformatf("CMP_STATUS_%0d %08h: not locked while enabled", k, d));
    env.apb.write(A_TRIG + 17'(cmp_ofs(k, 1)), ~mdl.cmp[k].a[31:0], 4'hF, err);
    if (!err) env.fail($sformatf("CMP_A_LO_%0d written while locked without PSLVERR", k));
    trd(cmp_ofs(k, 1), d);
    if (d != mdl.cmp[k].a[31:0])
      env.fail($sformatf(
               "CMP_A_LO_%0d %08h after a locked write, expected %08h", k, d, mdl.cmp[k].a[31:0]));
    env.apb.write(A_TRIG + 17'(cmp_ofs(k, 0)), mdl.cmp_ctrl_word(k) ^ 32'h2, 4'hF, err);
    if (!err) env.fail($sformatf("CMP_CTRL_%0d mode changed while locked without PSLVERR", k));
    trd(cmp_ofs(k, 0), d);
    if (d != mdl.cmp_ctrl_word(k))
      env.fail($sformatf(
               "CMP_CTRL_%0d %08h after a locked write, expected %08h", k, d, mdl.cmp_ctrl_word(k)
               ));
    for (int r = 1; r <= 4; r++) begin
      trd(cmp_ofs(k, r), d);
      if (d != ((r <= 2) ? mdl.cmp[k].a[32*(r-1)+:32] : mdl.cmp[k].b[32*(r-3)+:32]))
        env.fail($sformatf("comparator %0d register %0d reads %08h", k, r, d));
    end
  endtask

  task run_pc(int r);
    int c;
    bit [63:0] fill;
    c = r % env.num_cores;
    pick(r, idl_sys_model_pkg::CSRC_PC, c, 0);
    if (r == 0 && env.num_cores < 4)
      ncfg[7] = cmp_cfg(
        idl_sys_model_pkg::CMODE_OUT, idl_sys_model_pkg::CSRC_PC, env.num_cores, 0, 0
      );
    program_all();
    check_lock(r % 8);
    env.rt[c].clear();
    foreach (vals[i]) begin
      idl_pkg::itype_e it;
      it = ($urandom_range(0, 7) == 0) ? idl_pkg::ITYPE_EXC : ($urandom_range(0, 7) == 0) ?
        idl_pkg::ITYPE_INT : idl_pkg::itype_e'($urandom_range(0, 5));
      env.rt[c].push(vals[i], it, idl_pkg::PRIV_M, 8'h02);
      // the same value in both slots of a cycle, now and then
      if ($urandom_range(0, 3) == 0)
        env.rt[c].push(vals[i], idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 0);
    end
    env.rt[c].bubble_pct = 30;
    env.rt[c].fill_pct = 70;
    env.rt[c].done = 0;
    env.rt[c].run();
    env.wait_sys(60);
    feed(0);
    check_regs($sformatf("round %0d, pc of core %0d", r, c));
    tcov.sample_cmp(mdl);
  endtask

  task run_tap(int r);
    int j;
    int ch;
    j  = r % env.num_taps;
    ch = r % 4;
    pick(r, ch + 1, j, ch < 2);
    program_all();
    foreach (vals[i]) begin
      drv[j].hs(trig_tap_drv::ch_e'(ch), vals[i], $urandom_range(0, 1));
      if ($urandom_range(0, 3) == 0) drv[j].ready_only(trig_tap_drv::ch_e'(ch), vals[i], 2);
    end
    env.wait_sys(20);
    feed(0);
    check_regs($sformatf("round %0d, channel %0d of tap %0d", r, ch, j));
    tcov.sample_cmp(mdl);
  endtask

  virtual task run();
    int unsigned rounds;
    logic [31:0] d;
    rounds = arg_int("ROUNDS", 4);
    edges  = $test$plusargs("EDGES");
    start_monitors();
    for (int r = 0; r < int'(rounds); r++) begin
      run_pc(r);
      run_tap(r);
    end
    // EN rising clears CMP_HITS
    for (int k = 0; k < 8; k++) begin
      idl_sys_model_pkg::cmp_cfg_t c;
      c = mdl.cmp[k];
      c.en = 0;
      mdl.write_cmp(k, c);
      twr(cmp_ofs(k, 0), mdl.cmp_ctrl_word(k));
      trd(cmp_ofs(k, 6), d);
      if (d != mdl.cmp_hits[k])
        env.fail($sformatf("CMP_HITS_%0d %0d after EN cleared, model %0d", k, d, mdl.cmp_hits[k]));
      c.en = 1;
      mdl.write_cmp(k, c);
      twr(cmp_ofs(k, 0), mdl.cmp_ctrl_word(k));
    end
    check_regs("after EN rose again");
    for (int k = 0; k < 8; k++)
      $display("comparator %0d: %0d groups with a hit", k, mdl.n_hit_grp[k]);
  endtask
endclass
