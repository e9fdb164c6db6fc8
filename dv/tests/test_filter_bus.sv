// test_filter_bus: the bus filters at the top level (doc/filter.rst, Bus encoder). Every tap
// with its own address ranges (AW and AR, include and exclude) and AxPROT filter over
// addresses masked to 64 KB, traffic with data before its address, untracked transactions
// and the busy profile's overload (so that every encoder overflows while filtering), mode
// changes during the traffic (their cycle checked against the tracker's burst levels,
// check_boundary: the filter never moves a mode change), flushes. The scoreboard computes
// the removal from the driven side alone (bus_scoreboard: pass bits, write-data order, the
// restart clearing placed at each SYNC after an OVERFLOW) and compares every recorded
// cycle, XMARK field and transaction; BTE_FILT_COUNT against the removed handshakes.
//   +ROUNDS=<n> (default 3), +N=<n> transactions per tap and round (default 120)
class test_filter_bus #(
  int RW = 2
) extends test_filter_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    read_cfg();
    for (int rd = 0; rd < int'(arg_int("ROUNDS", 3)); rd++) begin
      int unsigned modes[4];
      bit [3:0] tm;
      tm = all_taps();
      for (int j = 0; j < env.num_taps; j++) begin
        bit [39:0] lo[2];
        bit [39:0] hi[2];
        bit [31:0] ctrl;
        bit [31:0] prot;
        profile(j, (rd == 1) ? "busy" : "mixed");
        env.agt[j].addr_mask = 40'hFFFF;
        env.agt[j].w_first_pct = 40;
        env.agt[j].ctrl_pool = 16;
        for (int r = 0; r < 2; r++) begin
          lo[r] = 40'($urandom_range(16'hFFFF));
          hi[r] = lo[r] + 40'($urandom_range(16'h7FFF));
        end
        ctrl = {21'd0, 3'($urandom()), 5'd0, 3'($urandom())};
        prot = {21'd0, ($urandom_range(1) ? 3'($urandom()) : 3'd0), 5'd0, 3'($urandom())};
        if (ctrl[1:0] == 0 && ctrl[9:8] == 0 && prot[10:8] == 0) ctrl[1:0] = 2'b11;
        bte_filters(j, ctrl, prot, lo, hi);
        modes[j] = $urandom_range(1, 5);
        $display("round %0d tap %0d: FILT_CTRL %08h PROT %08h ranges %h..%h %h..%h mode %0d", rd,
                 j, ctrl, prot, lo[0], hi[0], lo[1], hi[1], modes[j]);
      end
      env.clear_expect();
      env.start_capture(0);
      bus_enable(tm, modes, 1);
      env.wait_sys(16);
      traffic(tm, arg_int("N", 120));
      for (int k = 0; k < 6; k++) begin
        env.wait_sys($urandom_range(300, 80));
        for (int j = 0; j < env.num_taps; j++) begin
          int unsigned m;
          do m = $urandom_range(1, 5); while (m == mode_now[j]);
          bus_mode(j, m);
        end
        if (k == 3)
          for (int j = 0; j < env.num_taps; j++) env.wr(env.bte_addr(j, O_BTE_FLUSH), 32'h3);
      end
      traffic_wait(tm);
      env.stop_capture();
      begin
        logic [31:0] st;
        env.rd(env.A_SINK_STATUS, st);
        if (st[1]) env.fail("the capture wrapped the sink: the test's traffic is too large for it");
      end
      env.check_capture(0, 0, 1, 0, 1);
      check_bus(tm, 1, 1);
      for (int j = 0; j < env.num_taps; j++) check_bte_filt_count(j);
      bus_disable(tm);
    end
    for (int j = 0; j < env.num_taps; j++) begin
      bit [39:0] z[2] = '{0, 0};
      bte_filters(j, 0, 0, z, z);
    end
  endtask
endclass
