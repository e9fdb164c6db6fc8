// test_trig_irq: the trigger interrupt (frame 0 IRQ_STATUS[0] and IRQ_ENABLE[0],
// irq_trigger_o) from a tap comparator's trigger. Enabled: the pin rises after the trigger
// (latency measured from the handshake), IRQ_STATUS[0] reads 1, writing 0 leaves it, writing
// 1 clears it and the pin falls. Disabled: the status sets, the pin stays low, enabling
// raises it, W1C lowers it. Two triggers while the status is set: one W1C clears it. The
// trigger registers and the system packets against sys_model.
class test_trig_irq #(
  int RW = 2
) extends test_trig_base #(RW);
  int unsigned lat_max = 0;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task expect_irq(bit st, bit pin, string where);
    logic [31:0] d;
    env.rd(A_IRQ_STATUS, d);
    if (d[0] != st) env.fail($sformatf("%s: IRQ_STATUS %08h, expected [0] %0d", where, d, st));
    env.wait_sys(4);
    if (irq_vif.clk !== pin)
      env.fail($sformatf("%s: irq_trigger_o %b, expected %0d", where, irq_vif.clk, pin));
  endtask

  // A trigger from tap 0; with watch set, the pin must rise within 16 system cycles of the
  // handshake's sampling edge, and must stay low otherwise.
  task fire(bit [63:0] x, bit watch, bit stay_low);
    int unsigned n;
    arm();
    drv[0].hs(trig_tap_drv::CH_AR, x);
    n = 0;
    while (n < 40) begin
      @(posedge env.ctl.sys_clk);
      n++;
      if (watch && irq_vif.clk === 1'b1) break;
      if (stay_low && irq_vif.clk !== 1'b0) env.fail("irq_trigger_o rose while disabled");
    end
    if (watch) begin
      if (irq_vif.clk !== 1'b1) env.fail("irq_trigger_o did not rise within 40 cycles");
      if (n > lat_max) lat_max = n;
      if (n > 16) env.fail($sformatf("irq_trigger_o rose %0d cycles after the handshake", n));
    end
    feed(1);
  endtask

  virtual task run();
    bit [63:0] x;
    x = 64'({$urandom} & 32'hFFFF_FF00);
    start_sys_capture(0);
    env.wr(A_IRQ_ENABLE, 0);
    env.wr(A_IRQ_STATUS, 32'h7);
    env.wr(A_IRQ_ENABLE, 1);
    expect_irq(0, 0, "idle");
    set_cmp_eq(0, idl_sys_model_pkg::CSRC_AR, 0, x);
    set_trig(1, idl_sys_model_pkg::EVT_CMP0, 0, 3, 0);
    fire(x, 1, 0);
    expect_irq(1, 1, "enabled, after the trigger");
    env.wr(A_IRQ_STATUS, 0);
    expect_irq(1, 1, "after writing 0");
    env.wr(A_IRQ_STATUS, 1);
    expect_irq(0, 0, "after W1C");
    env.wr(A_IRQ_ENABLE, 0);
    fire(x, 0, 1);
    expect_irq(1, 0, "disabled, after the trigger");
    env.wr(A_IRQ_ENABLE, 1);
    expect_irq(1, 1, "enabled with the status set");
    env.wr(A_IRQ_STATUS, 1);
    expect_irq(0, 0, "after W1C");
    fire(x, 1, 0);
    fire(x, 0, 0);
    expect_irq(1, 1, "after two triggers");
    env.wr(A_IRQ_STATUS, 1);
    expect_irq(0, 0, "one W1C after two triggers");
    check_regs("after the interrupt sequence");
    stop_sys_capture();
    read_stream();
    check_sys_pkts("irq");
    $display("FIGURE trig_irq_latency_sys_cycles %0d", lat_max);
  endtask
endclass
