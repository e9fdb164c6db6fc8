// test_pwr_halt: a core quiesce against run control (doc/pwr.rst, Core quiesce; doc/ctm.rst,
// Halt against quiesce), with the run-control core model. For each core:
// - deny while a halt is open: software halts the core (RC_CMD.HALT) and the core takes 150
//   to 250 cycles to answer; with the halt handshake open (RC_STATUS.HALT_OPEN) the SoC
//   requests the quiesce, which must be denied; the halt completes, software resumes;
// - wake by a held halt: the quiesce is accepted first; a halt written then is held by the
//   hub, which raises the core's QACTIVE; the SoC exits; the halt request reaches the core
//   only after QACCEPTn rose (never while quiesced), the core halts, software resumes.
// Retirement between the steps; the capture gets the full check at the end (each quiesce,
// accepted or denied after its start, flushed the core with SYNC).
class test_pwr_halt #(
  int RW = 2
) extends test_pwr_base #(RW);

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function logic [16:0] rc_addr(int c, logic [16:0] a0);
    return a0 + 17'(16 * c);
  endfunction

  task rc_status_wait(int c, int bitn, bit val, string why);
    logic [31:0] d;
    int unsigned polls;
    polls = 0;
    do begin
      env.rd(rc_addr(c, A_RC_STATUS0), d);
      polls++;
      if (polls > 2000) env.fail($sformatf("core %0d: RC_STATUS %08h, %s", c, d, why));
    end while (d[bitn] != val);
  endtask

  task piece(int c, int unsigned seed);
    env.rt[c].gen_random($urandom_range(20, 120), seed);
    env.rt[c].bubble_pct = 20;
    env.rt[c].done = 0;
    env.rt[c].run();
  endtask

  task resume(int c);
    env.wr(rc_addr(c, A_RC_CMD0), 32'h2);
    env.rc[c].wait_running();
    rc_status_wait(c, 5, 0, "still busy after the resume");
  endtask

  virtual task run();
    bit [3:0] mask;
    setup();
    mask = all_cores();
    env.clear_expect();
    env.fun_word_t.delete();
    env.fun_rec = 1;
    env.start_capture(0);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      qres_e res;
      qres_e r2;
      bit seen;
      int unsigned nh;
      // Deny while the halt handshake is open.
      piece(c, env.seed * 41 + 2 * c);
      env.rc[c].halt_dly_min = 150;
      env.rc[c].halt_dly_max = 250;
      env.wr(rc_addr(c, A_RC_CMD0), 32'h1);
      rc_status_wait(c, 2, 1, "the halt request is not open");
      env.note_flush(c, 1);
      q[c].request(res);
      if (res != qch_ctrl_model::QRES_DENY)
        env.fail($sformatf("core %0d: quiesce with a halt open: %s", c, res.name()));
      q[c].wait_cycles($urandom_range(1, 20));
      q[c].exit(r2);
      env.rc[c].wait_halted();
      env.rc[c].halt_dly_min = 0;
      env.rc[c].halt_dly_max = 4;
      resume(c);
      $display("core %0d: quiesce denied while the halt was open", c);
      // Wake by a halt held while quiesced.
      piece(c, env.seed * 41 + 2 * c + 1);
      env.note_flush(c, 1);
      q[c].request(res);
      if (res != qch_ctrl_model::QRES_ACCEPT)
        env.fail($sformatf("core %0d: quiesce with run control idle: %s", c, res.name()));
      nh = env.rc[c].hs_q.size();
      env.wr(rc_addr(c, A_RC_CMD0), 32'h1);
      q[c].wait_active(4000, seen);
      if (!seen) env.fail($sformatf("core %0d quiesced: a halt held, but QACTIVE stays low", c));
      if (env.rc[c].hs_q.size() != nh)
        env.fail($sformatf("core %0d: halt request seen while quiesced", c));
      q[c].wait_cycles($urandom_range(1, 20));
      q[c].exit(r2);
      env.rc[c].wait_halted();
      if (env.rc[c].hs_q.size() <= nh) env.fail($sformatf("core %0d: no halt handshake logged", c));
      if (env.rc[c].hs_q[nh].t_req < q[c].t_run)
        env.fail($sformatf(
                 "core %0d: halt request seen at %0t, before QACCEPTn rose at %0t",
                 c,
                 env.rc[c].hs_q[nh].t_req,
                 q[c].t_run
                 ));
      resume(c);
      $display("core %0d: woken by a held halt, halted after the exit", c);
    end
    for (int c = 0; c < env.num_cores; c++) piece(c, env.seed * 43 + c);
    env.stop_capture();
    env.check_capture(mask);
    for (int c = 0; c < env.num_cores; c++) check_accept_words(c);
  endtask
endclass
