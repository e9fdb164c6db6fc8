// test_pmu_reset: register reset values, error responses, and reset under traffic. After
// the bench's reset every monitor's registers read their reset values (doc/pmu.rst,
// Registers) and the snapshot registers 0; a write to a read-only register and an access to
// an offset that is not a register (a bound at HIST_BINS - 1, a histogram bin at HIST_BINS,
// an unlisted offset) answer PSLVERR, and such a write changes nothing; writes honour the
// byte strobes (PMU_CTRL and PMU_CMD need byte 0). Then every monitor
// is programmed and started, every tap carries mixed traffic, a SNAPSHOT is taken, and the
// subsystem is reset in the middle of the traffic (the ports keep running). After reset the
// registers read their reset values again (configuration, STATUS, OVF, snapshot 0). Once the
// ports are idle a fresh run (program, START, traffic, SNAPSHOT with CLEAR during traffic,
// STOP, SNAPSHOT) matches the model.
class test_pmu_reset #(
  int RW = 2
) extends test_pmu_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task expect_err(bit wr, logic [16:0] addr, string what);
    bit err;
    logic [31:0] d;
    if (wr) env.apb.write(addr, 32'h0000_001F, 4'hF, err);
    else env.apb.read(addr, d, err);
    if (!err)
      env.fail($sformatf(
               "%s %s (%05h) answered without PSLVERR", wr ? "write to" : "read of", what, addr));
  endtask

  task check_reset_values(string where);
    for (int j = 0; j < env.num_taps; j++) begin
      string s = $sformatf("tap %0d %s: ", j, where);
      env.rd_expect(pmu_addr(j, O_CTRL), 32'h1, {s, "PMU_CTRL"});
      env.rd_expect(pmu_addr(j, O_CMD), 32'h0, {s, "PMU_CMD"});
      env.rd_expect(pmu_addr(j, O_STATUS), 32'h0, {s, "PMU_STATUS"});
      env.rd_expect(pmu_addr(j, O_OVF), 32'h0, {s, "PMU_OVF"});
      env.rd_expect(pmu_addr(j, O_RD_THRESH), 32'hFFFF, {s, "PMU_RD_LAT_THRESH"});
      env.rd_expect(pmu_addr(j, O_WR_THRESH), 32'hFFFF, {s, "PMU_WR_LAT_THRESH"});
      for (int w = 0; w < 3; w++) begin
        logic [11:0] o = O_WIN + 12'(16 * w);
        env.rd_expect(pmu_addr(j, o), 32'h0, {s, $sformatf("PMU_WIN_BASE_LO[%0d]", w)});
        env.rd_expect(pmu_addr(j, o + 12'h4), 32'h0, {s, $sformatf("PMU_WIN_BASE_HI[%0d]", w)});
        env.rd_expect(pmu_addr(j, o + 12'h8), 32'hFFFF_FFFF, {
                      s, $sformatf("PMU_WIN_LIMIT_LO[%0d]", w)});
        env.rd_expect(pmu_addr(j, o + 12'hC), 32'hFF, {s, $sformatf("PMU_WIN_LIMIT_HI[%0d]", w)});
      end
      for (int i = 0; i < int'(hist_bins) - 1; i++) begin
        env.rd_expect(pmu_addr(j, O_RD_BOUND + 12'(4 * i)), 32'(16 * (i + 1)), {
                      s, $sformatf("PMU_RD_BOUND[%0d]", i)});
        env.rd_expect(pmu_addr(j, O_WR_BOUND + 12'(4 * i)), 32'(16 * (i + 1)), {
                      s, $sformatf("PMU_WR_BOUND[%0d]", i)});
      end
      mdl[j].reset();
      check_snap(j, {where, ", snapshot registers"});
    end
  endtask

  // Byte strobes: PMU_CTRL and PMU_CMD act only with byte 0; other registers take the bytes
  // whose strobe is set.
  task strobes();
    bit err;
    for (int j = 0; j < env.num_taps; j++) begin
      env.apb.write(pmu_addr(j, O_CTRL), 32'h3F, 4'b1110, err);
      if (err) env.fail("PSLVERR on a PMU_CTRL write");
      env.rd_expect(pmu_addr(j, O_CTRL), 32'h1, "PMU_CTRL after a write without byte 0");
      env.apb.write(pmu_addr(j, O_CMD), 32'h1, 4'b1110, err);
      env.rd_expect(pmu_addr(j, O_STATUS), 32'h0, "PMU_STATUS after START without byte 0");
      env.apb.write(pmu_addr(j, O_WIN), 32'hAABB_CCDD, 4'b0101, err);
      env.rd_expect(pmu_addr(j, O_WIN), 32'h00BB_00DD, "PMU_WIN_BASE_LO[0] after bytes 0 and 2");
      env.apb.write(pmu_addr(j, O_RD_BOUND), 32'h0000_1234, 4'b0010, err);
      env.rd_expect(pmu_addr(j, O_RD_BOUND), 32'h0000_1210, "PMU_RD_BOUND[0] after byte 1");
      env.wr(pmu_addr(j, O_WIN), 32'h0);
      env.wr(pmu_addr(j, O_RD_BOUND), 32'h10);
    end
  endtask

  virtual task run();
    int unsigned n;
    setup();
    n = arg_int("N", 120);
    check_reset_values("after reset");
    for (int j = 0; j < env.num_taps; j++) begin
      expect_err(1, pmu_addr(j, O_STATUS), "PMU_STATUS");
      expect_err(1, pmu_addr(j, O_OVF), "PMU_OVF");
      expect_err(1, pmu_addr(j, O_SNAP_CYCLE_LO), "PMU_SNAP_CYCLE_LO");
      expect_err(1, pmu_addr(j, O_SNAP_RD_HIST), "PMU_SNAP_RD_HIST[0]");
      expect_err(0, pmu_addr(j, O_RD_BOUND + 12'(4 * (hist_bins - 1))),
                 "PMU_RD_BOUND[HIST_BINS-1]");
      expect_err(1, pmu_addr(j, O_WR_BOUND + 12'(4 * (hist_bins - 1))),
                 "PMU_WR_BOUND[HIST_BINS-1]");
      if (hist_bins < 16) begin
        expect_err(0, pmu_addr(j, O_SNAP_RD_HIST + 12'(4 * hist_bins)),
                   "PMU_SNAP_RD_HIST[HIST_BINS]");
        expect_err(0, pmu_addr(j, O_SNAP_WR_HIST + 12'(4 * hist_bins)),
                   "PMU_SNAP_WR_HIST[HIST_BINS]");
      end
      expect_err(0, pmu_addr(j, 12'h018), "offset 0x018");
      expect_err(1, pmu_addr(j, 12'h01C), "offset 0x01C");
      expect_err(0, pmu_addr(j, 12'h118), "offset 0x118");
    end
    // the failed writes changed nothing
    check_reset_values("after the failed writes");
    strobes();
    // reset under traffic
    for (int j = 0; j < env.num_taps; j++) begin
      profile_mixed(j, 12);
      random_windows(j);
      random_bounds(j, 30);
      mdl[j].lat_ev_en = 1;
      mdl[j].rd_thresh = 16'd10;
      mdl[j].wr_thresh = 16'd10;
      program_mon(j);
    end
    env.wait_sys(8);
    for (int j = 0; j < env.num_taps; j++) begin
      clear_agent(j);
      pmu_cmd(j, CMD_START);
    end
    traffic(all_taps(), n);
    env.wait_sys(300);
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_SNAP);
    check_snap(0, "before the reset");
    env.reset_dut(64);
    check_reset_values("after reset under traffic");
    traffic_wait(all_taps());
    // a fresh run
    for (int j = 0; j < env.num_taps; j++) begin
      random_windows(j);
      random_bounds(j, 30);
      program_mon(j);
    end
    env.wait_sys(8);
    for (int j = 0; j < env.num_taps; j++) begin
      clear_agent(j);
      pmu_cmd(j, CMD_START);
    end
    traffic(all_taps(), n / 2);
    env.wait_sys(300);
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_SNAP | CMD_CLEAR);
    for (int j = 0; j < env.num_taps; j++) check_snap(j, "after reset, SNAPSHOT with CLEAR");
    traffic_wait(all_taps());
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_STOP);
    for (int j = 0; j < env.num_taps; j++) pmu_cmd(j, CMD_SNAP);
    for (int j = 0; j < env.num_taps; j++) begin
      check_snap(j, "after reset, STOP, SNAPSHOT");
      report(j);
    end
  endtask
endclass
