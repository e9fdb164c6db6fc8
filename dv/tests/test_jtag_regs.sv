// test_jtag_regs: register reads and writes through DPACC equal to the APB view
// (doc/jtag.rst, Debug-access register; doc/registers.rst): frame 0 (ID, VERSION, CFG0, CFG1,
// IRQ_ENABLE, BRIDGE_TIMEOUT), frame 9 (DAP_CTRL, DAP_STATUS with ACCESS seen as 1 through
// JTAG and 0 through APB, DAP_ERR, DAP_ERR_ADDR), trace-domain frames (TS_LOAD_LO and _HI,
// FUN_SYNC_PERIOD, FUN_WEIGHT0, SINK_POST_COUNT, SINK_THRESHOLD) and every encoder frame
// (ITE_SYNC_PERIOD, ITE_IDLE_CLOSE): each written through one host and read through both,
// in directed and random order, a write through JTAG with all four byte strobes. The TCK
// period comes from +TCK_PERIOD_PS. +NOBUSY=local (default) fails on a BUSY capture of a
// frame-0 or frame-9 access (the spec's claim for at least 4 cycles in Run-Test/Idle at up to
// 50 MHz), +NOBUSY=all on a BUSY capture of any access (its claim for a much slower TCK with
// 3 cycles), +NOBUSY=none checks neither. +N=<n> random accesses (default 40). +QUICK=1 (for a
// slow TCK) keeps ID, CFG0, frame 9 and one register of each kind of frame, checked once each
// way.
class test_jtag_regs #(
  int RW = 2
) extends test_jtag_base #(RW);
  typedef struct {
    logic [16:0] addr;
    logic [31:0] mask;  // bits that are written and read back
    bit          local_frame;  // frame 0 or 9 (system domain, no bridge)
  } reg_t;

  reg_t        regs[$];
  string       nobusy;
  bit          quick;
  int unsigned busy_local;  // BUSY captures of frame-0 and frame-9 accesses
  int unsigned busy_bridged;
  int unsigned ops_local;
  int unsigned ops_bridged;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    nobusy = arg_str("NOBUSY", "local");
    quick = arg_int("QUICK", 0) != 0;
  endfunction

  function void add(logic [16:0] addr, logic [31:0] mask);
    reg_t r;
    r.addr = addr;
    r.mask = mask;
    r.local_frame = addr[16:12] == 5'd0 || addr[16:12] == 5'd9;
    regs.push_back(r);
  endfunction

  // Counts the BUSY captures of one JTAG access and applies +NOBUSY.
  function void account(reg_t r, int unsigned busy_before);
    int unsigned b;
    b = jt.n_busy - busy_before;
    if (r.local_frame) begin
      busy_local += b;
      ops_local++;
    end else begin
      busy_bridged += b;
      ops_bridged++;
    end
    if (b != 0 && (nobusy == "all" || (nobusy == "local" && r.local_frame)))
      fail($sformatf(
           "%0d BUSY captures on an access to %05h with %0d cycles in Run-Test/Idle",
           b,
           r.addr,
           jt.rti_cycles
           ));
  endfunction

  task jtag_wr(reg_t r, logic [31:0] v);
    int unsigned b;
    b = jt.n_busy;
    jwrite(r.addr, v);
    account(r, b);
  endtask

  task jtag_rd(reg_t r, output logic [31:0] v);
    int unsigned b;
    b = jt.n_busy;
    jread(r.addr, v);
    account(r, b);
  endtask

  // Written through one host, read through both.
  task check_reg(reg_t r, bit by_jtag);
    logic [31:0] v;
    logic [31:0] a;
    logic [31:0] j;
    v = jt.rand32() & r.mask;
    if (by_jtag) jtag_wr(r, v);
    else env.wr(r.addr, v);
    env.rd(r.addr, a);
    jtag_rd(r, j);
    if ((a & r.mask) !== v)
      fail($sformatf(
           "%05h written %08h through %s, APB reads %08h", r.addr, v, by_jtag ? "JTAG" : "APB", a));
    if (j !== a) fail($sformatf("%05h: JTAG reads %08h, APB reads %08h", r.addr, j, a));
  endtask

  virtual task run();
    logic [31:0] d;
    logic [31:0] a;
    logic [7:0] csr;
    reg_t r;
    int unsigned n;
    $display("jtag: TCK period %0d ps, %0d cycles in Run-Test/Idle, TCK %s", 2 * jt.half_ps,
             jt.rti_cycles, jt.free_run ? "free-running" : "stopped between operations");
    // Constant registers: ID from the specification, the others against the APB view.
    add(A_ID, 32'h0);
    jtag_rd(regs[0], d);
    if (d !== ID_VALUE) fail($sformatf("ID through JTAG: %08h, expected %08h", d, ID_VALUE));
    jread_vs_apb(A_CFG0, "CFG0");
    if (!quick) begin
      jread_vs_apb(A_VERSION, "VERSION");
      jread_vs_apb(A_CFG1, "CFG1");
      jread_vs_apb(A_BRIDGE_TIMEOUT, "BRIDGE_TIMEOUT");
      jread_expect(A_DAP_ERR, 0, "DAP_ERR");
      jread_expect(A_DAP_ERR_ADDR, 0, "DAP_ERR_ADDR");
    end
    // Frame 9 at reset: EN set; a debugger reading DAP_STATUS sees ACCESS.
    jread_expect(A_DAP_CTRL, DAP_EN, "DAP_CTRL");
    jread_expect(A_DAP_STATUS, 32'h2, "DAP_STATUS (ACCESS, no power-up request)");
    env.rd_expect(A_DAP_STATUS, 32'h0, "DAP_STATUS through APB");
    // Power-up request: seen in frame 9 and acknowledged in DPCSR.
    jt.set_pwrup(1, csr);
    n = 0;
    do begin
      jt.read_status(csr);
      n++;
      if (n > 20) fail($sformatf("PWRUPACK not set after %0d DPCSR scans: %08b", n, csr));
    end while (!csr[jtag_bfm::CSR_PWRUPACK]);
    if (!csr[jtag_bfm::CSR_PWRUPREQ]) fail($sformatf("DPCSR %08b: PWRUPREQ not held", csr));
    env.rd_expect(A_DAP_STATUS, 32'h1, "DAP_STATUS with the power-up request");
    jread_expect(A_DAP_STATUS, 32'h3, "DAP_STATUS through JTAG with the power-up request");
    jt.set_pwrup(0, csr);
    n = 0;
    do begin
      jt.read_status(csr);
      n++;
      if (n > 20) fail($sformatf("PWRUPACK still set after %0d DPCSR scans: %08b", n, csr));
    end while (csr[jtag_bfm::CSR_PWRUPACK]);
    env.rd_expect(A_DAP_STATUS, 32'h0, "DAP_STATUS after the power-up request");
    // Writable registers of every kind of frame.
    add(A_IRQ_ENABLE, 32'h7);
    add(A_TS_LOAD_LO, 32'hFFFF_FFFF);
    add(A_FUN_SYNC_PERIOD, 32'h0000_FFFF);
    add(env.ite_addr(0, O_ITE_SYNC_PERIOD), 32'h0000_FFFF);
    if (!quick) begin
      add(A_TS_LOAD_HI, 32'h0000_FFFF);
      add(A_FUN_WEIGHT0, (env.nsrc >= 4) ? 32'hFFFF_FFFF : (1 << (8 * env.nsrc)) - 1);
      add(A_SINK_POST_COUNT, (1 << $clog2(env.depth)) - 1);
      add(A_SINK_THRESHOLD, (1 << $clog2(env.depth)) - 1);
      add(env.ite_addr(0, O_ITE_IDLE_CLOSE), 32'h0000_FFFF);
      for (int c = 1; c < env.num_cores; c++) begin
        add(env.ite_addr(c, O_ITE_SYNC_PERIOD), 32'h0000_FFFF);
        add(env.ite_addr(c, O_ITE_IDLE_CLOSE), 32'h0000_FFFF);
      end
    end
    // A JTAG write has all four strobes: every bit of TS_LOAD_LO set, then cleared.
    jtag_wr(regs[2], 32'hFFFF_FFFF);
    env.rd_expect(A_TS_LOAD_LO, 32'hFFFF_FFFF, "TS_LOAD_LO after a JTAG write of all ones");
    if (!quick) begin
      jtag_wr(regs[2], 32'h0);
      env.rd_expect(A_TS_LOAD_LO, 32'h0, "TS_LOAD_LO after a JTAG write of zero");
    end
    for (int i = 1; i < regs.size(); i++) begin
      check_reg(regs[i], 1);
      check_reg(regs[i], 0);
    end
    n = arg_int("N", quick ? 0 : 40);
    for (int unsigned i = 0; i < n; i++) begin
      r = regs[1+jt.rand32()%(regs.size()-1)];
      check_reg(r, jt.rand32() % 2);
    end
    // Back to the reset values the other frames expect.
    env.wr(A_IRQ_ENABLE, 0);
    $display("FIGURE jtag_busy_per_access_local_%0dps %0.3f", 2 * jt.half_ps,
             real'(busy_local) / real'(ops_local));
    $display("FIGURE jtag_busy_per_access_bridged_%0dps %0.3f", 2 * jt.half_ps,
             real'(busy_bridged) / real'(ops_bridged));
    report();
  endtask
endclass
