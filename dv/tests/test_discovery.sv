// test_discovery: frame 0 (ID, VERSION, CFG0..2, SINK_BYTES, IRQ registers, BRIDGE_TIMEOUT)
// read back against the configuration of tb_dts, reset values of the timestamp, funnel, sink
// and encoder frames, PSTRB on a writable register, the running timestamp, and PSLVERR for
// frames not present in the configuration or not yet built and for unmapped offsets, with
// a failing write changing nothing (doc/registers.rst).
class test_discovery #(
  int RW = 2
) extends dts_test #(RW);
  int unsigned max_outstanding;
  int unsigned hist_bins;

  function new(dts_env#(RW) env, string name, int unsigned max_outstanding, int unsigned hist_bins);
    super.new(env, name);
    this.max_outstanding = max_outstanding;
    this.hist_bins = hist_bins;
  endfunction

  function int unsigned log2(int unsigned v);
    int unsigned r;
    r = 0;
    while ((1 << (r + 1)) <= v) r++;
    return r;
  endfunction

  task expect_err(logic [16:0] addr, bit do_write);
    bit err;
    logic [31:0] d;
    if (do_write) env.apb.write(addr, 32'hFFFF_FFFF, 4'hF, err);
    else env.apb.read(addr, d, err);
    if (!err) env.fail($sformatf("%s of %05h: no PSLVERR", do_write ? "write" : "read", addr));
  endtask

  virtual task run();
    logic [31:0] cfg0;
    logic [31:0] cfg1;
    logic [31:0] cfg2;
    logic [31:0] w;
    logic [31:0] t0;
    logic [31:0] t1;
    bit err;
    int unsigned fw;
    fw = env.funnel_w;
    cfg0 = env.num_cores | (RW << 4) | (env.num_taps << 8) | (env.nsrc << 12) |
           (max_outstanding << 16) | (env.dict_entries << 24);
    cfg1 = (fw / 8) | (hist_bins << 8) | (log2(env.sink_bytes) << 16);
    cfg2 = 8 | (4 << 4) | (4 << 8) | (4 << 12) | (3 << 16);
    env.rd_expect(17'h00000, 32'h4944_5453, "ID");
    env.rd_expect(17'h00004, 32'h0001_0000, "VERSION");
    env.rd_expect(17'h00008, cfg0, "CFG0");
    env.rd_expect(17'h0000C, cfg1, "CFG1");
    env.rd_expect(17'h00010, cfg2, "CFG2");
    env.rd_expect(17'h00014, env.sink_bytes, "SINK_BYTES");
    env.rd_expect(17'h00020, 0, "IRQ_STATUS");
    env.rd_expect(17'h00024, 0, "IRQ_ENABLE");
    env.rd_expect(17'h00028, 0, "ERR_STATUS");
    env.rd_expect(17'h0002C, 1024, "BRIDGE_TIMEOUT");
    // PSTRB: only the strobed byte of IRQ_ENABLE changes.
    env.apb.write(17'h00024, 32'h0000_0007, 4'h0, err);
    if (err) env.fail("PSLVERR on IRQ_ENABLE write without strobes");
    env.rd_expect(17'h00024, 0, "IRQ_ENABLE after a write with PSTRB 0");
    env.apb.write(17'h00024, 32'h0000_0005, 4'h1, err);
    env.rd_expect(17'h00024, 5, "IRQ_ENABLE after a write of 5");
    env.wr(17'h00024, 0);
    // Timestamp generator: enabled at reset, counting.
    env.rd_expect(env.A_TS_CTRL, 1, "TS_CTRL");
    env.rd(env.A_TS_VALUE_LO, t0);
    env.wait_sys(100);
    env.rd(env.A_TS_VALUE_LO, t1);
    if (t1 - t0 < 90 || t1 - t0 > 400)
      env.fail($sformatf("TS_VALUE_LO %0d then %0d over 100 system cycles", t0, t1));
    // Funnel and sink reset values.
    env.rd_expect(env.A_FUN_CTRL, 0, "FUN_CTRL");
    env.rd_expect(env.A_FUN_SRC_EN, (1 << env.nsrc) - 1, "FUN_SRC_EN");
    env.rd_expect(env.A_FUN_SYNC_PER, 1024, "FUN_SYNC_PERIOD");
    env.rd_expect(env.A_FUN_STATUS, 1, "FUN_STATUS (empty) with no traffic");
    w = 0;
    for (int k = 0; k < 4; k++) if (k < env.nsrc) w |= 4 << (8 * k);
    env.rd_expect(17'h02020, w, "FUN_WEIGHT0");
    w = 0;
    for (int k = 4; k < 8; k++) if (k < env.nsrc) w |= 4 << (8 * (k - 4));
    env.rd_expect(17'h02024, w, "FUN_WEIGHT1");
    env.rd_expect(17'h02028, (env.nsrc > 8) ? 4 : 0, "FUN_WEIGHT2");
    env.rd_expect(17'h02030, 32'h0001_0408, "FUN_GROUP_WEIGHT");
    env.rd_expect(env.A_SINK_CTRL, 0, "SINK_CTRL");
    env.rd_expect(env.A_SINK_WPTR, 0, "SINK_WPTR");
    env.rd_expect(env.A_SINK_DEPTH, env.depth, "SINK_DEPTH");
    for (int c = 0; c < env.num_cores; c++) begin
      env.rd_expect(env.ite_addr(c, 12'h000), 0, "ITE_CTRL");
      env.rd_expect(env.ite_addr(c, 12'h004), 1024, "ITE_SYNC_PERIOD");
      env.rd_expect(env.ite_addr(c, 12'h008), 64, "ITE_IDLE_CLOSE");
      env.rd_expect(env.ite_addr(c, 12'h01C), 32'h8000_0010, "ITE_CLKGATE");
    end
    // Frames absent in this configuration or not yet built, reserved frames, bad offsets.
    // Frame 4 (memory sink) is built: an offset that is not one of its registers.
    expect_err(17'h04018, 0);
    expect_err(17'h04100, 0);
    // Frames 5 (trigger unit) and 8 (system source) are built: an offset past their registers.
    expect_err(17'h05FFC, 0);
    expect_err(17'h08FFC, 0);
    // Frame 9 (debug-access port status) is built: offsets that are not its registers.
    expect_err(17'h09010, 0);
    expect_err(17'h09100, 0);
    // Frame 6 (cross-trigger matrix) is built: an offset past its registers, and a per-core
    // block of an absent core.
    expect_err(17'h06FFC, 0);
    if (env.num_cores < 4) expect_err(17'h06100 | (17'(env.num_cores) << 4), 0);
    // Frame 10 (trace port and replicator filters) is built: an offset past its registers.
    expect_err(17'h0A100, 0);
    // Frame 7 (power controller) is built: offsets that are not its registers.
    expect_err(17'h07018, 0);
    expect_err(17'h07FFC, 0);
    // Frame 11 (debug authentication, AUTH = 1 in both configurations) is built: offsets
    // that are not its registers (doc/auth.rst, Registers).
    expect_err(17'h0B028, 0);
    expect_err(17'h0B04C, 0);
    expect_err(17'h0BFFC, 0);
    for (int f = 6; f < 16; f++) begin
      if (f != 6 && f != 7 && f != 8 && f != 9 && f != 10 && f != 11) begin
        expect_err(17'(f) << 12, 0);
      end
    end
    for (int f = 16 + env.num_cores; f < 20; f++) expect_err(17'(f) << 12, 0);
    for (int f = 20 + env.num_taps; f < 24; f++) expect_err(17'(f) << 12, 0);
    for (int f = 24 + env.num_taps; f < 32; f++) expect_err(17'(f) << 12, 0);
    for (int j = 0; j < env.num_taps; j++) begin
      expect_err((17'(20 + j) << 12) | 17'h100, 0);  // bus encoder: past its registers
      expect_err((17'(24 + j) << 12) | 17'hFFC, 0);  // monitor: past its snapshot registers
    end
    expect_err(17'h00100, 0);
    expect_err(17'h02100, 0);
    expect_err(17'h03100, 0);
    expect_err(env.ite_addr(0, 12'h100), 0);
    // A failing write changes nothing: a write to reserved frame 28 must not alias frame 16,
    // nor one to reserved frame 12 frame 0.
    expect_err(17'h1C000, 1);
    expect_err(17'h0C024, 1);
    env.rd_expect(env.ite_addr(0, 12'h000), 0, "ITE_CTRL after failing writes");
    env.rd_expect(17'h00024, 0, "IRQ_ENABLE after failing writes");
    // Read-only ID: a write must not change it.
    env.apb.write(17'h00000, 32'h0, 4'hF, err);
    env.rd_expect(17'h00000, 32'h4944_5453, "ID after a write");
  endtask
endclass
