// test_trig_stim: software stimulus packets of the system source and its overflow.
// Capture 1: 40 writes to SYS_STIMn (n, data and PSTRB random; PSTRB 0 makes no event), some
// while SYS_CTRL.EN is 0 (ignored; re-enabling starts with a SYNC); every SWSTIM payload (the
// low n bytes, a byte with its strobe clear reads 0) against sys_model; SYS_STIMn read 0;
// FUN_FLUSH of the system input while it is disabled: without SYNC no packet, with SYNC a
// PKT_SYNC with the trigger unit's state.
// Capture 2: the funnel's system input disabled (FUN_SRC_EN), +M stimulus writes fill the
// FIFO and the event queue; SYS_STATUS.OVF sets, SYS_DROP_COUNT counts; the input enabled
// again and five more writes. The sink must hold the first writes in order, an OVERFLOW with
// the dropped count equal to SYS_DROP_COUNT and to the writes missing, then a SYNC, then the
// five later writes, then the flush SYNC. SYS_STATUS.OVF is W1C.
//   +M=<writes> (default 100)
class test_trig_stim #(
  int RW = 2
) extends test_trig_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // FUN_FLUSH of the system input, with or without SYNC, waiting until it is done.
  task sys_flush(bit with_sync);
    logic [31:0] d;
    int unsigned polls;
    env.wr(env.A_FUN_FLUSH, (with_sync ? 32'h8000_0000 : 0) | (1 << (env.nsrc - 1)));
    polls = 0;
    do begin
      env.rd(env.A_FUN_FLUSH, d);
      polls++;
      if (polls > 2000) env.fail($sformatf("FUN_FLUSH %08h: system input flush not done", d));
    end while (d[env.nsrc-1]);
  endtask

  task run_stim();
    logic [31:0] d;
    start_sys_capture(0);
    for (int i = 0; i < 40; i++) begin
      bit [3:0] strb;
      strb = ($urandom_range(0, 7) == 0) ? 4'h0 : ($urandom_range(0, 1) ? 4'hF : 4'($urandom));
      if (i == 20) sys_enable(0);
      if (i == 26) sys_enable(1);
      stim($urandom_range(1, 4), $urandom, strb);
      env.wait_sys($urandom_range(0, 6));
    end
    for (int n = 1; n <= 4; n++) begin
      srd(12'(idl_sys_model_pkg::O_SYS_STIM1 + 4 * (n - 1)), d);
      if (d != 0) env.fail($sformatf("SYS_STIM%0d reads %08h", n, d));
    end
    // Funnel flushes of the system input while it is disabled: without SYNC a marker only
    // (no packet), with SYNC a PKT_SYNC with the state byte.
    sys_enable(0);
    sys_flush(0);
    sys_flush(1);
    mdl.flush_sync();
    sys_enable(1);
    stop_sys_capture();
    read_stream();
    check_sys_pkts("stimulus");
  endtask

  task run_ovf();
    int unsigned m;
    int unsigned nsrc;
    int unsigned a;
    int unsigned drop;
    int unsigned ovf_cnt;
    logic [31:0] d;
    logic [31:0] st;
    bit [7:0] w[$];
    dts_pkt p[$];
    m = arg_int("M", 100);
    nsrc = env.nsrc;
    start_sys_capture(0);
    env.wait_sys(50);
    env.wr(env.A_FUN_SRC_EN, ((1 << nsrc) - 1) & ~(1 << (nsrc - 1)));
    for (int i = 0; i < int'(m); i++) begin
      bit err;
      w.push_back(8'(i + 1));
      env.apb.write(A_SYS + 17'(idl_sys_model_pkg::O_SYS_STIM1), 32'(i + 1), 4'h1, err);
      if (err) env.fail("PSLVERR on SYS_STIM1");
    end
    srd(idl_sys_model_pkg::O_SYS_STATUS, st);
    srd(idl_sys_model_pkg::O_SYS_DROP_COUNT, d);
    drop = d;
    $display("overflow: SYS_STATUS %08h, SYS_DROP_COUNT %0d after %0d writes", st, drop, m);
    if (!st[1] || drop == 0)
      env.fail($sformatf("no overflow after %0d writes (SYS_STATUS %08h)", m, st));
    env.wr(env.A_FUN_SRC_EN, (1 << nsrc) - 1);
    env.wait_sys(200);
    for (int i = 0; i < 5; i++) begin
      bit err;
      w.push_back(8'(8'hA0 + i));
      env.apb.write(A_SYS + 17'(idl_sys_model_pkg::O_SYS_STIM1), 32'(8'hA0 + i), 4'h1, err);
      env.wait_sys(10);
    end
    srd(idl_sys_model_pkg::O_SYS_DROP_COUNT, d);
    if (d != drop)
      env.fail($sformatf("SYS_DROP_COUNT %0d after the input was enabled, was %0d", d, drop));
    swr(idl_sys_model_pkg::O_SYS_STATUS, 2);
    srd(idl_sys_model_pkg::O_SYS_STATUS, st);
    if (st[1]) env.fail($sformatf("SYS_STATUS %08h: OVF not cleared by W1C", st));
    stop_sys_capture();
    read_stream();
    p = env.sdec.pkts[8];
    // SYNC, writes 0..a-1, OVERFLOW, SYNC, the rest, flush SYNC
    if (p.size() < 5 || p[0].ptype != idl_pkg::PKT_SYNC) env.fail("overflow: no starting SYNC");
    a = 0;
    while (1 + a < p.size() && p[1+a].ptype == idl_pkg::PKT_SWSTIM) begin
      if (p[1+a].len != 1 || p[1+a].payload[0] != w[a])
        env.fail($sformatf(
                 "overflow: stimulus %0d is %s, expected byte %02h", a, p[1+a].sprint(), w[a]));
      a++;
    end
    if (p[1+a].ptype != idl_pkg::PKT_OVERFLOW || p[1+a].len != 2)
      env.fail($sformatf("overflow: after %0d stimuli %s, expected OVERFLOW", a, p[1+a].sprint()));
    ovf_cnt = {p[1+a].payload[1], p[1+a].payload[0]};
    $display("overflow: %0d stimuli kept, OVERFLOW of %0d, SYS_DROP_COUNT %0d", a, ovf_cnt, drop);
    if (ovf_cnt != drop || a + drop != m)
      env.fail($sformatf(
               "overflow: %0d kept, OVERFLOW count %0d, SYS_DROP_COUNT %0d, %0d written",
               a,
               ovf_cnt,
               drop,
               m
               ));
    if (p[2+a].ptype != idl_pkg::PKT_SYNC || p[2+a].payload[0] != mdl.state_byte())
      env.fail($sformatf("overflow: %s after the OVERFLOW, expected SYNC", p[2+a].sprint()));
    for (int i = 0; i < 5; i++) begin
      if (3 + a + i >= p.size() || p[3+a+i].ptype != idl_pkg::PKT_SWSTIM ||
          p[3+a+i].payload[0] != w[m+i])
        env.fail($sformatf("overflow: later stimulus %0d missing or wrong", i));
    end
    if (p.size() != 4 + a + 5 || p[3+a+5].ptype != idl_pkg::PKT_SYNC)
      env.fail($sformatf(
               "overflow: %0d system packets, expected %0d ending with SYNC", p.size(), 4 + a + 5));
    tcov.sample_pkts(p);
    $display("FIGURE sys_src_stimuli_before_overflow %0d", a);
  endtask

  virtual task run();
    run_stim();
    run_ovf();
  endtask
endclass
