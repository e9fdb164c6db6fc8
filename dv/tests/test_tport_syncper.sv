// test_tport_syncper: a sync period other than the reset value (doc/tport.rst, Framing;
// Counting and throughput; Registers, TP_SYNC_PERIOD). TP_SYNC_PERIOD is written +PERIOD
// (a value below 64 is stored as 64, which the read-back must show); the port, at width
// +LW (default 2: narrower than the funnel, so its FIFO stays full and the data runs are
// long) and framing +CTL, and the on-chip sink capture +PROGS (commit-log names, or
// dense:<n>, n events of gen_dense; default dense:6000) on every core, read while they run
// (+PIECE events per core, default 512); stop with flush of both. The port's stream passes
// tport_test's full check (words equal the sink stream, pcs and packets; OVERFLOW allowed
// unless +OVF=0), and the spacing of its alignment syncs is checked against the page with
// floor(stored period / (W/8)) data words per period (tport_vt_test.check_sync_spacing):
// never more data words than that between syncs, exactly that many before every sync that
// does not end a gap; at least +MIN_PER (default 3) such periodic syncs must be seen.
class test_tport_syncper #(
  int RW = 2
) extends tport_vt_test #(RW);
  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w,
               virtual tport_clk_if ck);
    super.new(env, name, tpc, tp_max_w, ck);
  endfunction

  virtual task run();
    string items[$];
    string progs[4];
    bit [3:0] cmask;
    logic [31:0] period;
    logic [31:0] stored;
    logic [31:0] v;
    int unsigned pw_words;
    int unsigned n_per;
    int unsigned min_per;
    read_cfg();
    check_config();
    period = arg_int("PERIOD", 1001);
    min_per = arg_int("MIN_PER", 3);
    if (period == 8192) tp_fail("+PERIOD is the reset value: the test needs another one");
    stored = (period < 64) ? 64 : period;
    pw_words = stored / nb;
    split(arg_str("PROGS", "dense:6000"), items);
    cmask = all_cores();
    for (int c = 0; c < env.num_cores; c++) progs[c] = items[c%items.size()];
    capture_begin_period(arg_int("LW", 2), arg_int("CTL", 0), 9'h1FF, cmask, progs, 0, period);
    env.rd(A_TP_SYNC_PERIOD, v);
    if (v != stored)
      tp_fail($sformatf(
              "TP_SYNC_PERIOD reads %0d after a write of %0d, expected %0d", v, period, stored));
    run_pieces(cmask, arg_int("PIECE", 512));
    stop_both();
    capture_end_flush(cmask, 0, arg_int("OVF", 1), 0);
    n_per = check_sync_spacing(tdec, pw_words);
    $display("%s: TP_SYNC_PERIOD %0d (stored %0d): %0d data words per period, %0d periodic %s",
             name, period, stored, pw_words, n_per, "syncs, spacing as the page gives");
    vcov.cg_period.sample((period < 64) ? tport_vt_coverage::P_FLOOR : tport_vt_coverage::P_OTHER,
                          ctl, n_per != 0);
    if (n_per < min_per)
      tp_fail($sformatf(
              "%0d periodic syncs seen, %0d needed: the data runs were too short to test the %s",
              n_per,
              min_per,
              "period"
              ));
  endtask
endclass
