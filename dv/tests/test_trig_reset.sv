// test_trig_reset: reset under traffic. The trigger unit and the system source configured
// and running (pc comparators on every core, an outside-range comparator on tap 0 read data,
// a counter, the sequencer, the trigger armed, the system source with a 100-cycle SYNC
// period, the trigger interrupt enabled) while every core retires a random stream with its
// encoder enabled and tap 0 carries read beats; reset at a random point inside that
// traffic. After reset, with the traffic still running: frame 5 and frame 8 at their reset
// values (TRIG_CTRL FINAL 3, SYS_SYNC_PERIOD 65536, SYS_STATUS queue empty, all else 0),
// IRQ_STATUS[0] clear and irq_trigger_o low. Then, the traffic over, one tap trigger round
// with the full check of the system packets and the sink's trigger record.
class test_trig_reset #(
  int RW = 2
) extends test_trig_base #(RW);
  bit tap_run;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task tap_traffic();
    while (tap_run) begin
      drv[0].hs(trig_tap_drv::CH_R, {$urandom, $urandom}, $urandom_range(0, 2));
      drv[0].gap($urandom_range(0, 6));
    end
  endtask

  task expect_rd(logic [16:0] a, logic [31:0] v, string name);
    logic [31:0] d;
    env.rd(a, d);
    if (d != v) env.fail($sformatf("after reset: %s reads %08h, expected %08h", name, d, v));
  endtask

  virtual task run();
    bit [63:0] x;
    int unsigned dw;
    env.use_model = 0;
    env.start_capture(0);
    sys_enable(1, 100);
    env.wr(A_IRQ_ENABLE, 1);
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].gen_random(6000, env.seed * 5 + c);
      set_cmp_eq(c, idl_sys_model_pkg::CSRC_PC, c, env.rt[c].events[100].pc);
    end
    set_cmp(7, cmp_cfg(idl_sys_model_pkg::CMODE_OUT, idl_sys_model_pkg::CSRC_R, 0, 64'h100, '1));
    set_cnt(0, idl_sys_model_pkg::EVT_CMP0 + 7, 1, 1, 3);
    set_seq(0, 1, idl_sys_model_pkg::EVT_TC0, 1);
    set_trig(0, 0, 1, 3, 1);
    env.enable_cores(all_cores());
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int cc = c;
      env.rt[cc].done = 0;
      fork
        env.rt[cc].run();
      join_none
    end
    tap_run = 1;
    fork
      tap_traffic();
    join_none
    env.wait_sys($urandom_range(1000, 3000));
    env.reset_dut($urandom_range(20, 80));
    mdl.reset();
    mon_q.delete();
    fed.delete();
    for (int j = 0; j < env.num_taps; j++) begin
      drv[j].hs_q.delete();
      tap_at[j] = 0;
    end
    check_regs("after reset");
    expect_rd(A_TRIG + 17'(idl_sys_model_pkg::O_TRIG_CTRL), 32'h30, "TRIG_CTRL");
    for (int s = 0; s < 4; s++)
      expect_rd(A_TRIG + 17'(idl_sys_model_pkg::O_SEQ_TRANS0 + 4 * s), 0, $sformatf(
                "SEQ_TRANS_%0d", s));
    for (int c = 0; c < 4; c++) begin
      expect_rd(A_TRIG + 17'(cnt_ofs(c, 0)), 0, $sformatf("CNT_CTRL_%0d", c));
      expect_rd(A_TRIG + 17'(cnt_ofs(c, 1)), 0, $sformatf("CNT_RELOAD_%0d", c));
    end
    for (int k = 0; k < 8; k++)
      for (int r = 0; r < 6; r++)
        expect_rd(A_TRIG + 17'(cmp_ofs(k, r)), 0, $sformatf("comparator %0d register %0d", k, r));
    expect_rd(A_SYS + 17'(idl_sys_model_pkg::O_SYS_CTRL), 0, "SYS_CTRL");
    expect_rd(A_SYS + 17'(idl_sys_model_pkg::O_SYS_SYNC_PERIOD), 65536, "SYS_SYNC_PERIOD");
    expect_rd(A_SYS + 17'(idl_sys_model_pkg::O_SYS_STATUS), 4, "SYS_STATUS");
    expect_rd(A_SYS + 17'(idl_sys_model_pkg::O_SYS_DROP_COUNT), 0, "SYS_DROP_COUNT");
    expect_rd(A_IRQ_STATUS, 0, "IRQ_STATUS");
    if (irq_vif.clk !== 1'b0) env.fail("irq_trigger_o not low after reset");
    tap_run = 0;
    for (int c = 0; c < env.num_cores; c++) wait (env.rt[c].done);
    env.wait_sys(100);
    for (int j = 0; j < env.num_taps; j++) begin
      drv[j].hs_q.delete();
      tap_at[j] = 0;
    end
    mon_q.delete();
    x = 64'({$urandom} & 32'hFFFF_FFF0);
    start_sys_capture(0);
    set_cmp_eq(0, idl_sys_model_pkg::CSRC_AW, 0, x);
    set_trig(1, idl_sys_model_pkg::EVT_CMP0, 0, 3, 1);
    drv[0].hs(trig_tap_drv::CH_AW, x);
    drv[0].gap(30);
    feed(1);
    check_regs("trigger after reset");
    stop_sys_capture();
    read_stream();
    check_sys_pkts("after reset");
    check_trig_pos(16, dw);
  endtask
endclass
