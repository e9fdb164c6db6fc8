// test_ctm_regs: frame 6 against the register table of doc/ctm.rst (Registers) and the rules
// of doc/registers.rst. Checks, in order: every register's reset value (RC_STATUS of a
// running core: RUNNING only; RC_EVENT: halted and step done clear); PSLVERR with nothing
// changed for offsets that are not registers and for the per-core registers of cores at or
// above NUM_CORES, on reads and writes; +N random writes per RW register with random PSTRB,
// read back with the reserved bits 0 (CTM_GATE [3:0], CTM_IN_CH [31:0] but the reserved
// inputs 9-11 and 20-31, CTM_OUT_CH [9:0], RC_CTRL [2:0], [6:4]); the write-only registers
// read 0; a software pulse through a closed gate sets nothing; CTM_CH_STATUS and
// CTM_INT_STATUS (with IRQ_STATUS[0]) set by software pulses and cleared bit by bit by W1C
// (a 0 clears nothing); RC_CMD with more than one command bit answers PSLVERR and issues
// nothing, with PSTRB 0 issues nothing; RC_STATUS ignores writes; RC_STATUS and RC_EVENT
// of a core halted and resumed by RC_CMD. +N=<n> (default 24)
class test_ctm_regs #(
  int RW = 2
) extends test_ctm_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task expect_rd(logic [11:0] ofs, logic [31:0] exp_v, string nm);
    logic [31:0] d;
    crd(ofs, d);
    if (d !== exp_v)
      env.fail($sformatf("%s (0x%03h): read %08h, expected %08h", nm, ofs, d, exp_v));
  endtask

  task expect_err(logic [11:0] ofs, string nm);
    bit err;
    logic [31:0] d;
    env.apb.read(A_CTM + 17'(ofs), d, err);
    if (!err) env.fail($sformatf("%s (0x%03h): read without PSLVERR", nm, ofs));
    env.apb.write(A_CTM + 17'(ofs), 32'hFFFF_FFFF, 4'hF, err);
    if (!err) env.fail($sformatf("%s (0x%03h): write without PSLVERR", nm, ofs));
  endtask

  task check_reset();
    logic [31:0] d;
    expect_rd(O_GATE, 0, "CTM_GATE");
    expect_rd(O_SWPULSE, 0, "CTM_SWPULSE");
    expect_rd(O_CH_STATUS, 0, "CTM_CH_STATUS");
    expect_rd(O_INT_STATUS, 0, "CTM_INT_STATUS");
    for (int ch = 0; ch < 4; ch++) begin
      expect_rd(O_IN_CH + 12'(4 * ch), 0, $sformatf("CTM_IN_CH[%0d]", ch));
      expect_rd(O_OUT_CH + 12'(4 * ch), 0, $sformatf("CTM_OUT_CH[%0d]", ch));
    end
    for (int i = 0; i < env.num_cores; i++) begin
      expect_rd(rc_ofs(i, O_RC_CTRL), 0, $sformatf("RC_CTRL_%0d", i));
      expect_rd(rc_ofs(i, O_RC_CMD), 0, $sformatf("RC_CMD_%0d", i));
      expect_rd(rc_ofs(i, O_RC_STATUS), 32'h002, $sformatf("RC_STATUS_%0d", i));
      // The resumed bit may be set by the running pin's first edge after reset.
      crd(rc_ofs(i, O_RC_EVENT), d);
      if (d[31:3] != 0 || d[1:0] != 0) env.fail($sformatf("RC_EVENT_%0d after reset: %08h", i, d));
      cwr(rc_ofs(i, O_RC_EVENT), 32'h7);
      expect_rd(rc_ofs(i, O_RC_EVENT), 0, $sformatf("RC_EVENT_%0d cleared", i));
    end
  endtask

  task check_errors();
    logic [11:0] bad[$] = '{
      12'h030,
      12'h034,
      12'h03C,
      12'h040,
      12'h0FC,
      12'h140,
      12'h144,
      12'h14C,
      12'h150,
      12'h1F0,
      12'h200,
      12'h400,
      12'h800,
      12'hFFC
    };
    foreach (bad[n]) expect_err(bad[n], "not a register");
    for (int i = env.num_cores; i < 4; i++) begin
      expect_err(rc_ofs(i, O_RC_CTRL), $sformatf("RC_CTRL_%0d (absent core)", i));
      expect_err(rc_ofs(i, O_RC_CMD), $sformatf("RC_CMD_%0d (absent core)", i));
      expect_err(rc_ofs(i, O_RC_STATUS), $sformatf("RC_STATUS_%0d (absent core)", i));
      expect_err(rc_ofs(i, O_RC_EVENT), $sformatf("RC_EVENT_%0d (absent core)", i));
    end
    // The failed writes changed nothing.
    check_reset();
  endtask

  // Random writes with random strobes to one RW register, read back through its mask.
  task rw_reg(logic [11:0] ofs, logic [31:0] mask, string nm, int unsigned n);
    logic [31:0] cur = '0;
    for (int r = 0; r < int'(n); r++) begin
      logic [31:0] v = $urandom;
      logic [3:0] strb = (r < 2) ? 4'hF : 4'($urandom);
      logic [31:0] bm;
      bit err;
      for (int b = 0; b < 4; b++) bm[8*b+:8] = {8{strb[b]}};
      env.apb.write(A_CTM + 17'(ofs), v, strb, err);
      if (err) env.fail($sformatf("%s: PSLVERR on write", nm));
      cur = ((cur & ~bm) | (v & bm)) & mask;
      expect_rd(ofs, cur, $sformatf("%s after write %08h strobes %01h", nm, v, strb));
    end
    cwr(ofs, 32'h0);
  endtask

  task check_rw(int unsigned n);
    rw_reg(O_GATE, 32'h0000_000F, "CTM_GATE", n);
    for (int ch = 0; ch < 4; ch++) begin
      rw_reg(O_IN_CH + 12'(4 * ch), IN_MASK_RW, $sformatf("CTM_IN_CH[%0d]", ch), n);
      rw_reg(O_OUT_CH + 12'(4 * ch), 32'h0000_03FF, $sformatf("CTM_OUT_CH[%0d]", ch), n);
    end
    for (int i = 0; i < env.num_cores; i++)
      rw_reg(rc_ofs(i, O_RC_CTRL), 32'h0000_0077, $sformatf("RC_CTRL_%0d", i), n);
  endtask

  task check_w1c();
    logic [31:0] d;
    bit [3:0] acc;
    bit err;
    // Closed gates block software pulses; write-only registers read 0.
    set_gate(4'h0);
    sw_pulse(4'hF);
    env.wait_sys(4);
    expect_rd(O_CH_STATUS, 0, "CTM_CH_STATUS after pulses through closed gates");
    expect_rd(O_SWPULSE, 0, "CTM_SWPULSE");
    // Channel status: pulses accumulate, W1C clears exactly the bits written 1.
    set_gate(4'hF);
    acc = '0;
    for (int r = 0; r < 12; r++) begin
      bit [3:0] p = 4'($urandom);
      bit [3:0] c = 4'($urandom);
      sw_pulse(p);
      acc |= p;
      env.wait_sys(2);
      expect_rd(O_CH_STATUS, 32'(acc), $sformatf("CTM_CH_STATUS after pulses %01h", p));
      cwr(O_CH_STATUS, 32'(c));
      acc &= ~c;
      expect_rd(O_CH_STATUS, 32'(acc), $sformatf("CTM_CH_STATUS after W1C %01h", c));
    end
    // A pulse write with no strobe for byte 0 issues nothing.
    cwr(O_CH_STATUS, 32'hF);
    env.apb.write(A_CTM + 17'(O_SWPULSE), 32'hF, 4'hE, err);
    if (err) env.fail("CTM_SWPULSE: PSLVERR on a write with PSTRB 0xE");
    expect_rd(O_CH_STATUS, 0, "CTM_CH_STATUS after a pulse write without byte 0");
    // Interrupt status: channels routed to the interrupt, IRQ_STATUS[0] with them.
    for (int ch = 0; ch < 4; ch++) set_out(ch, (ch % 2 == 0) ? 10'(1 << OUT_IRQ) : 10'h0);
    env.wr(A_IRQ_STATUS, 32'h7);
    env.rd(A_IRQ_STATUS, d);
    if (d[0]) env.fail("IRQ_STATUS[0] set before any interrupt");
    sw_pulse(4'b0010);
    env.wait_sys(4);
    expect_rd(O_INT_STATUS, 0, "CTM_INT_STATUS after a channel not routed to the interrupt");
    env.rd(A_IRQ_STATUS, d);
    if (d[0]) env.fail("IRQ_STATUS[0] set by a channel not routed to the interrupt");
    sw_pulse(4'b0101);
    env.wait_sys(4);
    expect_rd(O_INT_STATUS, 32'h5, "CTM_INT_STATUS after pulses on channels 0 and 2");
    env.rd(A_IRQ_STATUS, d);
    if (!d[0]) env.fail("IRQ_STATUS[0] not set by the channel interrupt");
    cwr(O_INT_STATUS, 32'h0);
    expect_rd(O_INT_STATUS, 32'h5, "CTM_INT_STATUS after W1C 0");
    cwr(O_INT_STATUS, 32'h1);
    expect_rd(O_INT_STATUS, 32'h4, "CTM_INT_STATUS after W1C 1");
    cwr(O_INT_STATUS, 32'hF);
    expect_rd(O_INT_STATUS, 32'h0, "CTM_INT_STATUS after W1C F");
    env.wr(A_IRQ_STATUS, 32'h1);
    env.rd(A_IRQ_STATUS, d);
    if (d[0]) env.fail("IRQ_STATUS[0] not cleared");
    clear_matrix();
    clear_status();
  endtask

  task check_cmd();
    logic [31:0] d;
    bit err;
    logic [31:0] multi[4] = '{32'h3, 32'h5, 32'h6, 32'h7};
    for (int i = 0; i < env.num_cores; i++) begin
      mark();
      foreach (multi[m]) begin
        env.apb.write(A_CTM + 17'(rc_ofs(i, O_RC_CMD)), multi[m], 4'hF, err);
        if (!err) env.fail($sformatf("RC_CMD_%0d = %0h: no PSLVERR", i, multi[m]));
      end
      // No strobe on byte 0: nothing issued.
      env.apb.write(A_CTM + 17'(rc_ofs(i, O_RC_CMD)), 32'h1, 4'hE, err);
      if (err) env.fail($sformatf("RC_CMD_%0d: PSLVERR on a write with PSTRB 0xE", i));
      // RC_STATUS is read-only.
      env.apb.write(A_CTM + 17'(rc_ofs(i, O_RC_STATUS)), 32'hFFF, 4'hF, err);
      env.wait_sys(60);
      expect_rd(rc_ofs(i, O_RC_STATUS), 32'h002, $sformatf("RC_STATUS_%0d after the writes", i));
      if (env.rc[i].is_halted() || env.rc[i].n_halts != halts0[i])
        env.fail($sformatf("core %0d: a rejected RC_CMD halted it", i));
      // Halt and resume by RC_CMD: status and events.
      rc_cmd(i, CMD_HALT);
      settle($sformatf("RC_CMD_%0d halt", i));
      expect_rd(rc_ofs(i, O_RC_STATUS), 32'h001, $sformatf("RC_STATUS_%0d halted", i));
      expect_rd(rc_ofs(i, O_RC_EVENT), 32'h1, $sformatf("RC_EVENT_%0d after the halt", i));
      cwr(rc_ofs(i, O_RC_EVENT), 32'h0);
      expect_rd(rc_ofs(i, O_RC_EVENT), 32'h1, $sformatf("RC_EVENT_%0d after W1C 0", i));
      cwr(rc_ofs(i, O_RC_EVENT), 32'h1);
      expect_rd(rc_ofs(i, O_RC_EVENT), 32'h0, $sformatf("RC_EVENT_%0d after W1C 1", i));
      rc_cmd(i, CMD_RESUME);
      settle($sformatf("RC_CMD_%0d resume", i));
      expect_rd(rc_ofs(i, O_RC_STATUS), 32'h002, $sformatf("RC_STATUS_%0d resumed", i));
      expect_rd(rc_ofs(i, O_RC_EVENT), 32'h4, $sformatf("RC_EVENT_%0d after the resume", i));
      cwr(rc_ofs(i, O_RC_EVENT), 32'h4);
      if (env.rc[i].n_halts != halts0[i] + 1 || env.rc[i].n_resumes != resumes0[i] + 1)
        env.fail($sformatf(
                 "core %0d: %0d halts, %0d resumes answered",
                 i,
                 env.rc[i].n_halts - halts0[i],
                 env.rc[i].n_resumes - resumes0[i]
                 ));
    end
  endtask

  virtual task body();
    int unsigned n = arg_int("N", 24);
    start_bg();
    check_reset();
    check_errors();
    check_rw(n);
    check_w1c();
    check_cmd();
    check_reset();
  endtask
endclass
