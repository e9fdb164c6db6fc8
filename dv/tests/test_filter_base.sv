// test_filter_base: base of the tb_dts tests of the trace filters (doc/filter.rst). It
// programs the instruction filters of each core (frame 16 + i, through dts_env.filt_write,
// which tells the reference model) and the bus filters of each tap (frame 20 + j, told to
// the bus scoreboard), drives the trigger sequencer through its registers (frame 5) with
// software pulses of the cross-trigger matrix (frame 6: channel 0 to the trigger unit's
// ext_trig_i[0], trigger event 12; each SEQ_TRANS_s steps s to s + 1 on it), and checks a
// capture: the rebuilt segments against the commit log cut by the filters (the model's
// traced bits, dts_env.sample_core), every packet against the model, and the filter status
// registers against the model and the decoder. Every capture is between a disable and an
// enable of the encoders (the filter state is set at the enable, and the quasi-static
// registers are written while disabled). The filter evaluations of the model are sampled
// into the filter covergroups (ite_filt_cov) after each capture.
class test_filter_base #(
  int RW = 2
) extends test_bus_base #(RW);
  localparam logic [16:0] A_TRIG = 17'h05000;
  localparam logic [16:0] A_CTM = 17'h06000;
  localparam logic [11:0] O_BTE_FILT_CTRL = 12'h044;
  localparam logic [11:0] O_BTE_PROT_FILT = 12'h048;
  localparam logic [11:0] O_BTE_FILT_COUNT = 12'h04C;
  localparam logic [11:0] O_BTE_RANGE_LO_L = 12'h050;
  localparam logic [11:0] O_BTE_RANGE_HI_L = 12'h058;

  ite_filt_cov fcov;
  bit [1:0]    seq_st;        // the sequencer state as driven
  int unsigned n_off_seen;    // TRACE_OFF records decoded, all captures
  int unsigned n_traced;      // retired pcs traced (expected), all captures
  int unsigned n_cut;         // retired pcs the filters cut, all captures
  int unsigned off_tot[4];    // TRACE_OFF records checked per core since reset (ITE_OFF_COUNT)
  int unsigned off_dec[4];    // and decoded

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    fcov = new();
    env.fcov_on = 1;
    env.new_models();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Instruction filters
  // ---------------------------------------------------------------------------------------
  // The filter registers of the cores in mask (their encoders disabled).
  task ite_filters(bit [3:0] mask, bit [31:0] ctrl, bit [1:0] ssc, bit [63:0] start,
                   bit [63:0] stop, bit [63:0] lo[4], bit [63:0] hi[4]);
    for (int c = 0; c < env.num_cores; c++)
      if (mask[c]) env.filt_write(c, ctrl, ssc, start, stop, lo, hi);
  endtask

  task ite_filters_reset(bit [3:0] mask);
    bit [63:0] z[4] = '{0, 0, 0, 0};
    ite_filters(mask, 32'h0000_00F7, 2'b00, 64'h0, 64'h0, z, z);
  endtask

  // One capture of the streams loaded into the BFMs of mask (programs or pushed slots),
  // driven piece events per core at a time when piece > 0 (the sink read between pieces),
  // checked whole; then the encoders are disabled.
  task capture_filtered(bit [3:0] mask, bit allow_ovf = 0, int unsigned piece = 0);
    int unsigned ncores;
    int unsigned cap;
    // The circular sink overwrites what is not read in time, so a piece must not write more
    // than the sink holds between two reads: off and on points every few instructions cost
    // up to about 6 bytes per retired instruction and core, and up to DEPTH / 4 words may be
    // left unread from the piece before, so a piece is at most SINK_BYTES / 12 events over
    // the cores traced.
    ncores = 0;
    for (int c = 0; c < env.num_cores; c++) if (mask[c]) ncores++;
    cap = (env.depth * (env.funnel_w / 8)) / (12 * ((ncores == 0) ? 1 : ncores));
    if (piece > cap) piece = cap;
    env.clear_expect();
    env.start_capture(0);
    if (piece != 0) env.start_drain();
    env.enable_cores(mask);
    if (piece != 0) run_pieces(mask, piece);
    else env.run_cores(mask);
    env.stop_capture();
    env.check_capture(mask, 0, 1, 0, allow_ovf);
    check_ite_regs(mask);
    sample_fcov();
    env.disable_cores(mask);
  endtask

  // ITE_OFF_COUNT and ITE_FILT_STATUS of the cores in mask against the model and the decoder.
  task check_ite_regs(bit [3:0] mask);
    for (int c = 0; c < env.num_cores; c++) begin
      logic [31:0] d;
      if (!mask[c]) continue;
      // ITE_OFF_COUNT counts since reset: against the sum over this run's captures
      off_tot[c] += env.model[c].n_off_taken;
      off_dec[c] += env.idec[c].n_off;
      env.rd(env.ite_addr(c, env.O_ITE_OFF_COUNT), d);
      if (d != off_tot[c])
        env.fail($sformatf(
                 "core %0d: ITE_OFF_COUNT %0d, TRACE_OFF records checked %0d", c, d, off_tot[c]));
      if (env.idec[c].n_overflow == 0 && d != off_dec[c])
        env.fail($sformatf(
                 "core %0d: ITE_OFF_COUNT %0d, TRACE_OFF records decoded %0d", c, d, off_dec[c]));
      env.rd(env.ite_addr(c, env.O_ITE_FILT_STATUS), d);
      if (d[0] !== env.model[c].f_on || d[1] !== env.model[c].f_ss || d[3:2] !== seq_st)
        env.fail($sformatf(
                 "core %0d: ITE_FILT_STATUS %08h, expected ON %0b SS %0b SEQ %0d",
                 c,
                 d,
                 env.model[c].f_on,
                 env.model[c].f_ss,
                 seq_st
                 ));
      if (env.model[c].n_off_taken > 0 && d[5:4] !== env.model[c].last_off_rsn)
        env.fail($sformatf(
                 "core %0d: ITE_FILT_STATUS.REASON %0d, last TRACE_OFF %0d",
                 c,
                 d[5:4],
                 env.model[c].last_off_rsn
                 ));
      n_off_seen += env.idec[c].n_off;
      n_traced += env.exp[c].pcs.size();
      n_cut += env.exp[c].n_untraced;
      $display("core %0d: %0d retired pcs traced, %0d cut by the filters, %0d TRACE_OFF %s", c,
               env.exp[c].pcs.size(), env.exp[c].n_untraced, env.idec[c].n_off,
               $sformatf("(range %0d stop %0d priv %0d seq %0d), %0d traps cut",
                         env.idec[c].n_off_rsn[0], env.idec[c].n_off_rsn[1],
                         env.idec[c].n_off_rsn[2], env.idec[c].n_off_rsn[3],
                         env.exp[c].n_trap_cut));
    end
  endtask

  function void sample_fcov();
    for (int c = 0; c < 4; c++)
    while (env.fcov_q[c].size() > 0) fcov.sample(env.fcov_q[c].pop_front());
  endfunction

  // ---------------------------------------------------------------------------------------
  // Synthetic streams (core c's BFM)
  // ---------------------------------------------------------------------------------------
  function void push_seq(int c, ref bit [63:0] pc, input int unsigned n, idl_pkg::priv_e p);
    for (int unsigned i = 0; i < n; i++) begin
      env.rt[c].push(pc, idl_pkg::ITYPE_SEQ, p, 8'h00);
      pc += 4;
    end
  endfunction

  // A jump at pc to tgt (pc := tgt).
  function void push_jump(int c, ref bit [63:0] pc, input bit [63:0] tgt, idl_pkg::priv_e p);
    env.rt[c].push(pc, idl_pkg::ITYPE_JUMP, p, 8'h00);
    pc = tgt;
  endfunction

  // An exception at epc pc from level p into a handler at h in level hp of n instructions
  // ending with its xret to pc + 4 (pc := pc + 4).
  function void push_trap(int c, ref bit [63:0] pc, input idl_pkg::priv_e p, bit [63:0] h,
                          idl_pkg::priv_e hp, int unsigned n, bit [7:0] cause);
    bit [63:0] q;
    env.rt[c].push(pc, idl_pkg::ITYPE_EXC, p, cause);
    q = h;
    push_seq(c, q, (n > 1) ? n - 1 : 0, hp);
    env.rt[c].push(q, idl_pkg::ITYPE_XRET, hp, 8'h00);
    pc += 4;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Trigger sequencer (frame 5) and the cross-trigger matrix's software pulse (frame 6)
  // ---------------------------------------------------------------------------------------
  // Arms the trigger unit with every SEQ_TRANS_s stepping s to s + 1 on event 12 (ext_trig
  // channel 0), no trigger condition; channel 0 of the matrix to the trigger unit only.
  task seq_setup();
    logic [31:0] d;
    env.wr(A_CTM + 17'h020, 32'h0000_0100);  // CTM_OUT_CH[0]: trigger unit only
    env.wr(A_CTM + 17'h000, 32'h0000_0001);  // CTM_GATE: channel 0 open
    for (int s = 0; s < 4; s++)
      env.wr(A_TRIG + 17'h010 + 17'(4 * s), {16'd0, 8'd0, 1'b1, 2'((s + 1) % 4), 5'd12});
    env.wr(A_TRIG + 17'h000, 32'h0000_0033);  // EN, ARM, FINAL 3, no trigger enable
    env.rd(A_TRIG + 17'h004, d);
    if (d[3:2] != 2'd0 || !d[0]) env.fail($sformatf("TRIG_STATUS %08h after the arm", d));
    seq_st = 0;
    env.wait_sys(200);
    env.filt_seq(0);
  endtask

  // Steps the sequencer by one (retirement quiet), waits longer than the crossing to the
  // core domains (doc/filter.rst, Sequencer state crossing: 33 ns at most), checks
  // TRIG_STATUS, and tells the models.
  task seq_step();
    logic [31:0] d;
    env.wr(A_CTM + 17'h004, 32'h0000_0001);  // CTM_SWPULSE channel 0
    env.wait_sys(200);
    seq_st = seq_st + 1;
    env.rd(A_TRIG + 17'h004, d);
    if (d[3:2] != seq_st)
      env.fail($sformatf("TRIG_STATUS state %0d, expected %0d after a step", d[3:2], seq_st));
    env.filt_seq(seq_st);
  endtask

  // ---------------------------------------------------------------------------------------
  // Bus filters
  // ---------------------------------------------------------------------------------------
  // The filter registers of tap j (mode off) and the scoreboard's copy.
  task bte_filters(int j, bit [31:0] ctrl, bit [31:0] prot, bit [39:0] lo[2], bit [39:0] hi[2]);
    for (int r = 0; r < 2; r++) begin
      env.wr(env.bte_addr(j, O_BTE_RANGE_LO_L + 12'(16 * r)), lo[r][31:0]);
      env.wr(env.bte_addr(j, O_BTE_RANGE_LO_L + 12'(16 * r + 4)), {24'd0, lo[r][39:32]});
      env.wr(env.bte_addr(j, O_BTE_RANGE_HI_L + 12'(16 * r)), hi[r][31:0]);
      env.wr(env.bte_addr(j, O_BTE_RANGE_HI_L + 12'(16 * r + 4)), {24'd0, hi[r][39:32]});
    end
    env.wr(env.bte_addr(j, O_BTE_PROT_FILT), prot);
    env.wr(env.bte_addr(j, O_BTE_FILT_CTRL), ctrl);
    env.bsb[j].f_ctrl = ctrl & 32'h0707;
    env.bsb[j].f_prot = prot & 32'h0707;
    env.bsb[j].f_lo = lo;
    env.bsb[j].f_hi = hi;
    env.bsb[j].f_on = ctrl[0] || ctrl[1] || ctrl[8] || ctrl[9] || prot[10:8] != 0;
  endtask

  // BTE_FILT_COUNT of tap j against the driven handshakes the filter removes.
  task check_bte_filt_count(int j);
    logic [31:0] d;
    env.rd(env.bte_addr(j, O_BTE_FILT_COUNT), d);
    $display("tap %0d: BTE_FILT_COUNT %0d; scoreboard: %0d AW/AR removed, %0d completions %s", j,
             d, env.bsb[j].n_f_hs_rm, env.bsb[j].n_f_hidden,
             $sformatf("removed, %0d restarts, kept AW by ww %0d %0d %0d %0d",
                       env.bsb[j].n_f_restarts, env.bsb[j].n_f_ww[0], env.bsb[j].n_f_ww[1],
                       env.bsb[j].n_f_ww[2], env.bsb[j].n_f_ww[3]));
    if (d != env.bsb[j].n_f_hs_rm)
      env.fail(
        $sformatf(
        "tap %0d: BTE_FILT_COUNT %0d, AW and AR handshakes removed %0d", j, d, env.bsb[j].n_f_hs_rm
        ));
  endtask
endclass
