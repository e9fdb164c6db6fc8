// test_jtag_busy: the BUSY status and retry (doc/jtag.rst, Debug-access register, Timing).
// With no cycle in Run-Test/Idle the scan right after an issue captures BUSY (the stated
// latency is at least four TCK edges from Update-DR to the recorded response), and the
// operation it shifted is discarded: a WRITE so refused never reaches its register. With the
// system domain held in reset an operation stays BUSY (DPCSR.BUSY set), every operation
// shifted meanwhile is discarded, and it completes after the reset. The least number of
// cycles in Run-Test/Idle after which the next capture is OK is measured for frame 0 and for a
// trace-domain frame, over 12 reads at each count from 2 to 8 (at 50 MHz at most 3 and 5,
// doc/jtag.rst Timing; checked for TCK periods of 20 to 20.1 ns). A DPACC Update-DR with no
// bit shifted starts nothing (the BFM checks the captured address). Random accesses with no
// idle cycle, each retried until taken, end with the value the APB view reads.
class test_jtag_busy #(
  int RW = 2
) extends test_jtag_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // Cycles in Run-Test/Idle needed so that the NOP scan after a READ of addr captures OK in
  // every trial: one more than the most cycles after which some trial still captured BUSY
  // (trials reads at each count from 2 to MAX_RTI, one at 0 and 1). The trace clock drifts
  // against TCK, so the worst phase is found only with enough trials.
  task min_rti(input logic [16:0] addr, input int unsigned trials, output int unsigned rti);
    localparam int unsigned MAX_RTI = 8;
    dpacc_cap_t cap;
    int unsigned saved;
    saved = jt.rti_cycles;
    rti = 0;
    for (int unsigned r = 0; r <= MAX_RTI; r++) begin
      for (int unsigned t = 0; t < ((r < 2) ? 1 : trials); t++) begin
        jt.rti_cycles = r;
        jt.issue(jtag_bfm::OP_READ, addr, 32'h0, cap);
        jt.rti_cycles = saved;
        jt.nop(cap);
        if (cap.status == jtag_bfm::ST_BUSY) begin
          rti = r + 1;
          jt.result(cap);
        end
        if (cap.status != jtag_bfm::ST_OK)
          fail($sformatf("read of %05h ended %s", addr, st_name(cap.status)));
      end
    end
    jt.rti_cycles = saved;
    if (rti > MAX_RTI) fail($sformatf("read of %05h BUSY after %0d cycles", addr, MAX_RTI));
  endtask

  virtual task run();
    dpacc_cap_t cap;
    logic [31:0] d;
    logic [31:0] v;
    logic [7:0] csr;
    int unsigned rti0;
    int unsigned rti_bridged;
    int unsigned busy0;
    int unsigned n_discard;
    bit near_50mhz;  // TCK period 20 to 20.1 ns: the page's Run-Test/Idle counts apply
    // The scan right after an issue captures BUSY and discards its WRITE.
    env.wr(A_TS_LOAD_LO, 32'h1234_5678);
    n_discard = 0;
    for (int i = 0; i < 8; i++) begin
      logic [16:0] first;
      first = (i % 2 == 0) ? A_IRQ_ENABLE : A_FUN_SYNC_PERIOD;
      jt.rti_cycles = 0;
      jt.issue(jtag_bfm::OP_WRITE, first, 32'(i + 1), cap);
      v = jt.rand32();
      jt.dpacc(jtag_bfm::OP_WRITE, A_TS_LOAD_LO, v, cap);
      if (cap.status != jtag_bfm::ST_BUSY)
        fail($sformatf(
             "capture right after an issue to %05h: %s, expected BUSY", first, st_name(cap.status)
             ));
      jt.rti_cycles = 4;
      jt.result(cap);
      if (cap.status != jtag_bfm::ST_OK)
        fail($sformatf("write to %05h ended %s", first, st_name(cap.status)));
      env.rd_expect(first, 32'(i + 1), "register written before the discarded scan");
      env.rd_expect(A_TS_LOAD_LO, 32'h1234_5678, "TS_LOAD_LO after a WRITE shifted during BUSY");
      n_discard++;
    end
    // System domain in reset: the operation stays BUSY, what is shifted meanwhile is dropped.
    env.wr(A_IRQ_ENABLE, 0);
    env.ctl.rst_n <= 1'b0;
    env.wait_sys(8);
    jt.issue(jtag_bfm::OP_WRITE, A_IRQ_ENABLE, 32'h5, cap);
    csr_expect("with the system domain in reset", 0, CAUSE_NONE, 1);
    for (int i = 0; i < 4; i++) begin
      jt.dpacc(jtag_bfm::OP_WRITE, A_BRIDGE_TIMEOUT, 32'd77, cap);
      if (cap.status != jtag_bfm::ST_BUSY)
        fail(
          $sformatf(
          "capture %0d with the system domain in reset: %s, expected BUSY", i, st_name(cap.status)
          ));
      jt.dpacc(jtag_bfm::OP_READ, A_ID, 32'h0, cap);
      if (cap.status != jtag_bfm::ST_BUSY)
        fail($sformatf(
             "capture with the system domain in reset: %s, expected BUSY", st_name(cap.status)));
    end
    env.ctl.rst_n <= 1'b1;
    env.wait_sys(16);
    jt.result(cap);
    if (cap.status != jtag_bfm::ST_OK)
      fail($sformatf("write across the system reset ended %s", st_name(cap.status)));
    csr_expect("after the system reset", 0, CAUSE_NONE, 0);
    env.rd_expect(A_IRQ_ENABLE, 32'h5, "IRQ_ENABLE written through JTAG across the reset");
    env.rd_expect(A_BRIDGE_TIMEOUT, 32'd1024, "BRIDGE_TIMEOUT after writes shifted during BUSY");
    env.wr(A_IRQ_ENABLE, 0);
    // A DPACC Update-DR with no bit shifted leaves the captured status in [2:0]: no operation.
    for (int i = 0; i < 4; i++) begin
      jt.begin_op();
      jt.goto(jtag_tap_model::CAP_DR);
      jt.goto(jtag_tap_model::EXIT1_DR);
      jt.goto(jtag_tap_model::UPD_DR);
      jt.goto(jtag_tap_model::RTI);
      jt.idle(4);
      jt.end_op();
      jt.nop(cap);
      if (cap.status != jtag_bfm::ST_OK)
        fail($sformatf("capture after an unshifted DPACC update: %s", st_name(cap.status)));
    end
    // Least cycles in Run-Test/Idle.
    near_50mhz = 2 * jt.half_ps >= 20000 && 2 * jt.half_ps <= 20100;
    min_rti(A_ID, 12, rti0);
    min_rti(A_FUN_SYNC_PERIOD, 12, rti_bridged);
    $display("FIGURE jtag_min_rti_frame0 %0d", rti0);
    $display("FIGURE jtag_min_rti_trace_frame %0d", rti_bridged);
    if (near_50mhz && rti0 > 3)
      fail($sformatf("frame-0 read needs %0d cycles in Run-Test/Idle, the spec states 3", rti0));
    if (near_50mhz && rti_bridged > 5)
      fail($sformatf(
           "trace-frame read needs %0d cycles in Run-Test/Idle, the spec states 5", rti_bridged));
    // Random accesses with no idle cycle, retried on BUSY.
    busy0 = jt.n_busy;
    jt.rti_cycles = 0;
    for (int i = 0; i < arg_int("N", 24); i++) begin
      logic [16:0] a;
      logic [31:0] m;
      case (jt.rand32() % 4)
        0: begin
          a = A_IRQ_ENABLE;
          m = 32'h7;
        end
        1: begin
          a = A_TS_LOAD_LO;
          m = 32'hFFFF_FFFF;
        end
        2: begin
          a = A_FUN_SYNC_PERIOD;
          m = 32'hFFFF;
        end
        default: begin
          a = env.ite_addr(jt.rand32() % env.num_cores, O_ITE_SYNC_PERIOD);
          m = 32'hFFFF;
        end
      endcase
      v = jt.rand32() & m;
      jwrite(a, v);
      jread(a, d);
      if (d !== v) fail($sformatf("%05h: JTAG read %08h after JTAG write %08h", a, d, v));
      env.rd_expect(a, v, "APB read after a JTAG write with retries");
    end
    $display("FIGURE jtag_busy_captures_rti0 %0d", jt.n_busy - busy0);
    $display("FIGURE jtag_max_busy_run %0d", jt.max_busy_run);
    if (jt.n_busy == busy0) fail("no BUSY capture with 0 cycles in Run-Test/Idle");
    env.wr(A_IRQ_ENABLE, 0);
    report();
  endtask
endclass
