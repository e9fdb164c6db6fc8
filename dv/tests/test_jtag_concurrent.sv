// test_jtag_concurrent: JTAG and APB accesses at the same time (doc/regs_uarch.rst,
// idl_reg_arb: round robin, neither host starved; doc/jtag.rst). APB issues back-to-back
// writes and read-backs of its own registers (frame 0, a trace-domain frame, an encoder frame)
// and reads DAP_STATUS (ACCESS set only while a debug operation is open: a request waiting
// behind the APB access; counted) while the debugger runs random READ,
// WRITE, NOP and undefined-code scans on other registers with 0 to 4 cycles in Run-Test/Idle
// and random NOP fields aimed at its own registers (an undefined code acts as NOP, so a mirror
// of every register catches one taken as a write). Both hosts check every value.
// Starvation bounds: an APB access waits at most its own solo latency plus the longest solo
// latency of a register the debugger uses plus 4 cycles of arbitration (at most one access of
// the other host); a debug operation sees at most 2 BUSY captures in a row (one is expected
// with no idle cycle; a second means it waited longer than a whole DPACC scan).
// +N=<n> debug operations (default 30).
class test_jtag_concurrent #(
  int RW = 2
) extends test_jtag_base #(RW);
  typedef struct {
    logic [16:0] addr;
    logic [31:0] mask;
    logic [31:0] value;  // mirror
  } reg_t;

  reg_t        apb_regs[$];
  reg_t        jtag_regs[$];
  int unsigned solo_wait[logic [16:0]];  // most access-phase wait cycles with JTAG idle
  int unsigned conc_wait[logic [16:0]];
  bit          jtag_done;
  int unsigned n_apb;
  bit          jtag_in_op;     // the debugger is inside a READ or WRITE (issue to result)
  int unsigned n_access_seen;  // APB reads of DAP_STATUS with ACCESS set

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function reg_t mk(logic [16:0] addr, logic [31:0] mask, logic [31:0] value);
    reg_t r;
    r.addr = addr;
    r.mask = mask;
    r.value = value;
    return r;
  endfunction

  // One of the codes that act as NOP other than NOP itself (doc/jtag.rst: NOP 000, READ 101,
  // WRITE 110).
  function logic [2:0] undef_op();
    logic [2:0] c[5] = '{3'b001, 3'b010, 3'b011, 3'b100, 3'b111};
    return c[jt.rand32()%5];
  endfunction

  // APB access with its access-phase wait cycles.
  task apb_wr(logic [16:0] addr, logic [31:0] data, output int unsigned waits);
    int unsigned w0;
    w0 = env.apb.n_wait_cycles;
    env.wr(addr, data);
    waits = env.apb.n_wait_cycles - w0;
  endtask

  task apb_rd(input logic [16:0] addr, output logic [31:0] data, output int unsigned waits);
    int unsigned w0;
    w0 = env.apb.n_wait_cycles;
    env.rd(addr, data);
    waits = env.apb.n_wait_cycles - w0;
  endtask

  function void note(ref int unsigned tbl[logic [16:0]], input logic [16:0] a, int unsigned w);
    if (!tbl.exists(a) || tbl[a] < w) tbl[a] = w;
  endfunction

  task apb_traffic();
    int unsigned w;
    logic [31:0] d;
    while (!jtag_done) begin
      int k;
      k = jt.rand32() % (apb_regs.size() + 1);
      if (k == apb_regs.size()) begin
        apb_rd(A_DAP_STATUS, d, w);
        note(conc_wait, A_DAP_STATUS, w);
        if (d[1] === 1'b1 && !jtag_in_op)
          fail($sformatf("DAP_STATUS read through APB: %08h, ACCESS set with no debug operation", d
               ));
        if (d[1] === 1'b1) n_access_seen++;
      end else begin
        apb_regs[k].value = jt.rand32() & apb_regs[k].mask;
        apb_wr(apb_regs[k].addr, apb_regs[k].value, w);
        note(conc_wait, apb_regs[k].addr, w);
        apb_rd(apb_regs[k].addr, d, w);
        note(conc_wait, apb_regs[k].addr, w);
        if ((d & apb_regs[k].mask) !== apb_regs[k].value)
          fail($sformatf(
               "APB read of %05h during JTAG traffic: %08h, written %08h",
               apb_regs[k].addr,
               d,
               apb_regs[k].value
               ));
      end
      n_apb++;
    end
  endtask

  task jtag_traffic(int unsigned n);
    dpacc_cap_t cap;
    logic [31:0] d;
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned k;
      jt.rti_cycles = jt.rand32() % 5;
      k = jt.rand32() % jtag_regs.size();
      case (jt.rand32() % 4)
        0: begin
          jtag_regs[k].value = jt.rand32() & jtag_regs[k].mask;
          jtag_in_op = 1;
          jwrite(jtag_regs[k].addr, jtag_regs[k].value);
          jtag_in_op = 0;
        end
        1: begin
          jtag_in_op = 1;
          jread(jtag_regs[k].addr, d);
          jtag_in_op = 0;
          if ((d & jtag_regs[k].mask) !== jtag_regs[k].value)
            fail($sformatf(
                 "JTAG read of %05h during APB traffic: %08h, expected %08h",
                 jtag_regs[k].addr,
                 d,
                 jtag_regs[k].value
                 ));
        end
        2: begin
          jtag_in_op = 1;
          jread_expect(A_ID, ID_VALUE, "ID during APB traffic");
          jread_expect(A_DAP_STATUS, 32'h2, "DAP_STATUS through JTAG during APB traffic");
          jtag_in_op = 0;
        end
        default: begin
          // An undefined op code aimed at a mirrored register, with random data: a NOP.
          jt.dpacc(undef_op(), jtag_regs[k].addr, ~jtag_regs[k].value, cap);
          if (cap.status != jtag_bfm::ST_OK)
            fail($sformatf("undefined op code captured %s with nothing pending", st_name(cap.status)
                 ));
        end
      endcase
    end
    jtag_done = 1;
  endtask

  virtual task run();
    int unsigned w;
    int unsigned solo_j;
    int unsigned n;
    logic [31:0] d;
    jt.nop_junk = 1;
    env.apb.idle_pct = 0;
    apb_regs.push_back(mk(A_IRQ_ENABLE, 32'h7, 0));
    apb_regs.push_back(mk(A_TS_LOAD_LO, 32'hFFFF_FFFF, 0));
    apb_regs.push_back(mk(env.ite_addr(0, O_ITE_IDLE_CLOSE), 32'hFFFF, 64));
    jtag_regs.push_back(mk(A_FUN_SYNC_PERIOD, 32'hFFFF, 1024));
    jtag_regs.push_back(mk(A_TS_LOAD_HI, 32'hFFFF, 0));
    jtag_regs.push_back(mk(env.ite_addr(env.num_cores - 1, O_ITE_SYNC_PERIOD), 32'hFFFF, 1024));
    jtag_regs.push_back(mk(A_DAP_ERR_ADDR, 32'h0, 0));
    // Solo latencies (JTAG idle).
    for (int i = 0; i < 4; i++) begin
      foreach (apb_regs[k]) begin
        apb_rd(apb_regs[k].addr, d, w);
        note(solo_wait, apb_regs[k].addr, w);
        apb_wr(apb_regs[k].addr, apb_regs[k].value, w);
        note(solo_wait, apb_regs[k].addr, w);
      end
      apb_rd(A_DAP_STATUS, d, w);
      note(solo_wait, A_DAP_STATUS, w);
      foreach (jtag_regs[k]) begin
        apb_rd(jtag_regs[k].addr, d, w);
        note(solo_wait, jtag_regs[k].addr, w);
      end
      apb_rd(A_ID, d, w);
      note(solo_wait, A_ID, w);
    end
    solo_j = 0;
    foreach (jtag_regs[k])
      if (solo_wait[jtag_regs[k].addr] > solo_j) solo_j = solo_wait[jtag_regs[k].addr];
    if (solo_wait[A_ID] > solo_j) solo_j = solo_wait[A_ID];
    // Both hosts at once.
    jtag_done = 0;
    n_apb = 0;
    n = arg_int("N", 30);
    fork
      apb_traffic();
      jtag_traffic(n);
    join
    foreach (conc_wait[a]) begin
      int unsigned bound;
      bound = solo_wait[a] + solo_j + 4;
      $display("jtag: APB %05h: most wait cycles %0d alone, %0d with JTAG (bound %0d)", a,
               solo_wait[a], conc_wait[a], bound);
      if (conc_wait[a] > bound)
        fail($sformatf(
             "APB access to %05h waited %0d cycles with JTAG traffic, bound %0d",
             a,
             conc_wait[a],
             bound
             ));
    end
    $display("FIGURE jtag_concurrent_apb_accesses %0d", n_apb);
    $display("FIGURE jtag_concurrent_jtag_ops %0d", jt.n_ops);
    $display("FIGURE jtag_concurrent_max_busy_run %0d", jt.max_busy_run);
    $display("FIGURE jtag_concurrent_apb_access_set %0d", n_access_seen);
    if (n_apb == 0) fail("no APB access completed during the JTAG traffic");
    if (jt.max_busy_run > 2)
      fail($sformatf(
           "a debug operation saw %0d BUSY captures in a row under APB traffic", jt.max_busy_run));
    foreach (jtag_regs[k]) env.rd_expect(jtag_regs[k].addr, jtag_regs[k].value, "JTAG register");
    foreach (apb_regs[k]) begin
      jread(apb_regs[k].addr, d);
      if ((d & apb_regs[k].mask) !== apb_regs[k].value)
        fail($sformatf(
             "JTAG read of %05h after the traffic: %08h, expected %08h",
             apb_regs[k].addr,
             d,
             apb_regs[k].value
             ));
    end
    env.wr(A_IRQ_ENABLE, 0);
    report();
  endtask
endclass
