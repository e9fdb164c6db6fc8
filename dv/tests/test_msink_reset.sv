// test_msink_reset: reset asserted while the memory sink has bursts in flight (every core
// retires a random stream, the slave answers after +MS_LAT cycles). The slave drops what was
// in flight; after reset frame 4 reads its reset values, no burst is issued, and a fresh
// capture of new streams passes the full check.
class test_msink_reset #(
  int RW = 2
) extends msink_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string progs[4];
    bit [3:0] mask;
    int unsigned n;
    int unsigned waits;
    setup_agent();
    mask = all_cores();
    n = arg_int("N", 4000);
    size = 65536;
    mode = 0;
    env.clear_expect();
    start_msink(0);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) progs[c] = $sformatf("random:%0d", n);
    load_progs(mask, progs);
    for (int c = 0; c < env.num_cores; c++) env.rt[c].done = 0;
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int cc = c;
      fork
        env.rt[cc].run();
      join_none
    end
    waits = 0;
    while (env.mem.outstanding() == 0 || env.rt[0].n_driven < n / 4) begin
      env.wait_sys(1);
      waits++;
      if (waits > 20000) env.fail("no burst outstanding during the stream");
    end
    $display("%s: reset with %0d bursts outstanding", name, env.mem.outstanding());
    env.reset_dut(64);
    if (env.mem.n_aborted == 0) env.fail("the slave saw no burst cut by the reset");
    env.rd_expect(env.A_MSINK_CTRL, 0, "MSINK_CTRL after reset");
    env.rd_expect(env.A_MSINK_STATUS, 0, "MSINK_STATUS after reset");
    env.rd_expect(env.A_MSINK_WPTR, 0, "MSINK_WPTR after reset");
    env.rd_expect(env.A_MSINK_FILL, 0, "MSINK_FILL after reset");
    env.rd_expect(env.A_MSINK_SIZE, 0, "MSINK_SIZE after reset");
    env.rd_expect(env.A_MSINK_ERR, 0, "MSINK_ERR after reset");
    env.rd_expect(env.A_MSINK_AXI, 32'h023, "MSINK_AXI after reset");
    for (int c = 0; c < env.num_cores; c++) wait (env.rt[c].done);
    env.wait_sys(100);
    if (env.mem.outstanding() != 0) env.fail("a burst was issued after the reset");
    for (int c = 0; c < env.num_cores; c++) progs[c] = "random:2000";
    env.seed = env.seed + 3;
    capture_msink(mask, progs, 1);
    check_pcs(mask, progs, 1);
  endtask
endclass
