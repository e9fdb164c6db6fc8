// test_msink_ring: frame 4 reset values and the start rules (doc/sink_mem.rst, Ring, Capture,
// Registers). Reset values; PSLVERR at 0x018 and past 0x040; MSINK_RPTR bits [2:0] read 0.
// Each misconfigured ring (base not a multiple of 128; size 0, not a power of two, below 4096,
// above 2^31; ring past 2^40; and both a bad base and a bad size, which gives the first code)
// must refuse to start with its code in MSINK_STATUS[11:9], capturing low, EN reading 1, and no
// burst while core 0 retires into the funnel; ring registers written while EN is 1 keep their
// value. A stop followed at once by EN 0 leaves the marker outstanding: a start must then be
// refused with code 5 until the sink is idle, and succeed after. The last valid ring (it ends
// exactly at 2^40) then takes a capture that is checked whole.
class test_msink_ring #(
  int RW = 2
) extends msink_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task expect_refused(addr_t b, logic [31:0] sz, int unsigned code, string what);
    logic [31:0] st;
    logic [31:0] d;
    env.msink_start(b, sz, 0, 0, 32'hFFFF_FFFF, st);
    if (st[11:9] != code || st[0])
      env.fail($sformatf(
               "%s (base %010h size %08h): MSINK_STATUS %08h, expected code %0d, not capturing",
               what,
               b,
               sz,
               st,
               code
               ));
    env.rd_expect(env.A_MSINK_CTRL, 1, {what, ": MSINK_CTRL after a refused start"});
    // Ring registers are not written while EN is 1.
    env.wr(env.A_MSINK_BASE_LO, 32'h0000_1000);
    env.wr(env.A_MSINK_SIZE, 32'h0000_2000);
    env.rd_expect(env.A_MSINK_BASE_LO, b[31:0], {what, ": MSINK_BASE_LO written while EN is 1"});
    env.rd_expect(env.A_MSINK_SIZE, sz, {what, ": MSINK_SIZE written while EN is 1"});
    $display("%s: %s refused with code %0d", name, what, code);
  endtask

  virtual task run();
    logic [31:0] d;
    logic [31:0] st;
    bit err;
    string progs[4];
    int unsigned polls;
    setup_agent();
    // Reset values
    env.rd_expect(env.A_MSINK_CTRL, 0, "MSINK_CTRL at reset");
    env.rd_expect(env.A_MSINK_STATUS, 0, "MSINK_STATUS at reset");
    env.rd_expect(env.A_MSINK_WPTR, 0, "MSINK_WPTR at reset");
    env.rd_expect(env.A_MSINK_TRIGPTR, 0, "MSINK_TRIG_PTR at reset");
    env.rd_expect(env.A_MSINK_POST, 0, "MSINK_POST_COUNT at reset");
    env.rd_expect(env.A_MSINK_RPTR, 0, "MSINK_RPTR at reset");
    env.rd_expect(env.A_MSINK_THRESH, 32'hFFFF_FFFF, "MSINK_THRESHOLD at reset");
    env.rd_expect(env.A_MSINK_FILL, 0, "MSINK_FILL at reset");
    env.rd_expect(env.A_MSINK_BASE_LO, 0, "MSINK_BASE_LO at reset");
    env.rd_expect(env.A_MSINK_BASE_HI, 0, "MSINK_BASE_HI at reset");
    env.rd_expect(env.A_MSINK_SIZE, 0, "MSINK_SIZE at reset");
    env.rd_expect(env.A_MSINK_AXI, 32'h023, "MSINK_AXI at reset");
    env.rd_expect(env.A_MSINK_ERR, 0, "MSINK_ERR at reset");
    env.rd_expect(env.A_MSINK_ERR_LO, 0, "MSINK_ERR_ADDR_LO at reset");
    env.rd_expect(env.A_MSINK_ERR_HI, 0, "MSINK_ERR_ADDR_HI at reset");
    for (int k = 0; k < 3; k++) begin
      logic [16:0] a;
      a = (k == 0) ? 17'h04018 : (k == 1) ? 17'h04044 : 17'h04FFC;
      env.apb.read(a, d, err);
      if (!err) env.fail($sformatf("read of %05h answered without PSLVERR", a));
    end
    env.wr(env.A_MSINK_RPTR, 32'h0000_0ABF);
    env.rd_expect(env.A_MSINK_RPTR, 32'h0000_0AB8, "MSINK_RPTR bits [2:0]");
    env.wr(env.A_MSINK_RPTR, 0);
    // Core 0 retires into the funnel while the starts are refused: nothing may be written.
    env.mem.clear();
    env.wr(env.A_SINK_CTRL, 0);
    env.wr(env.A_FUN_CTRL, 1);
    env.enable_cores(4'b0001);
    env.rt[0].gen_random(3000, env.seed * 3 + 1);
    fork
      env.run_cores(4'b0001);
    join_none
    expect_refused(40'h80_0000_0040, 32'h0001_0000, 1, "base not a multiple of 128");
    expect_refused(40'h80_0000_0000, 32'h0000_0000, 2, "size 0");
    expect_refused(40'h80_0000_0000, 32'h0000_3000, 2, "size not a power of two");
    expect_refused(40'h80_0000_0000, 32'h0000_0800, 2, "size below 4096");
    expect_refused(40'h00_0000_0000, 32'h0000_0000, 2, "size 0 at base 0");
    expect_refused(40'h00_0000_0000, 32'h8000_1000, 2, "size not a power of two above 2^31");
    expect_refused(40'h00_0000_0000, 32'hC000_0000, 2, "size above 2^31");
    expect_refused(40'hFF_FFFF_F000, 32'h0000_2000, 3, "ring past 2^40");
    expect_refused(40'hFF_C000_0000, 32'h8000_0000, 3, "2 GiB ring past 2^40");
    expect_refused(40'h80_0000_0008, 32'h0000_0100, 1, "bad base and bad size");
    wait (env.rt[0].done);
    env.wait_sys(200);
    if (env.mem.n_aw != 0) env.fail($sformatf("%0d bursts issued by refused starts", env.mem.n_aw));
    env.disable_cores(4'b0001);
    env.wr(env.A_MSINK_CTRL, 0);
    // Marker outstanding: STOP, then EN 0 at once; a start must wait for it.
    base = 40'h80_0000_0000;
    size = 65536;
    mode = 0;
    start_msink(0);
    env.enable_cores(4'b0001);
    env.rt[0].gen_random(400, env.seed * 3 + 2);
    env.run_cores(4'b0001);
    env.wr(env.A_MSINK_CTRL, 32'h9);
    env.wr(env.A_MSINK_CTRL, 32'h0);
    env.wr(env.A_MSINK_CTRL, 32'h1);
    env.rd(env.A_MSINK_STATUS, st);
    if (st[11:9] != 5 || st[0])
      env.fail($sformatf(
               "start with the stop's marker outstanding: MSINK_STATUS %08h, code 5 expected", st));
    polls = 0;
    do begin
      env.wr(env.A_MSINK_CTRL, 32'h0);
      wait_not_busy();
      env.wr(env.A_MSINK_CTRL, 32'h1);
      env.rd(env.A_MSINK_STATUS, st);
      polls++;
      if (polls > 20) env.fail($sformatf("MSINK_STATUS %08h: start still refused", st));
    end while (st[11:9] != 0);
    if (!st[0]) env.fail($sformatf("MSINK_STATUS %08h: started, not capturing", st));
    env.disable_cores(4'b0001);
    env.wr(env.A_MSINK_CTRL, 32'h0);
    wait_not_busy();
    // The last ring of the address space takes a whole capture.
    size = 8192;
    base = 40'hFF_FFFF_E000;
    axi_attr = 32'h5A7;
    progs[0] = "random:1500";
    capture_msink(4'b0001, progs, 1);
    check_pcs(4'b0001, progs, 0);
  endtask
endclass
