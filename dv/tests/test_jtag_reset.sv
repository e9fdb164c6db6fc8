// test_jtag_reset: resets under a debug access (doc/jtag.rst, Reset behaviour).
// System reset while an operation is in flight, asserted 0 to 16 system cycles after the
// issuing scan (before the response can be recorded, at least four TCK edges after Update-DR):
// the operation stays BUSY, is performed after the reset and completes OK; a WRITE then holds
// its value after the reset, a READ returns the reset value. System reset at a random later
// point (0 to 400 system cycles): no hang, the status ends OK, and the register holds either
// the written value or its reset value. System reset with no operation pending: the TCK side
// keeps its captured address and status, PWRUPACK falls during the reset and rises after it.
// Test-Logic-Reset and TRST* while an operation is in flight: the port's TCK side is reset
// (status OK, address 0), the next operation completes, and the register reads either value.
class test_jtag_reset #(
  int RW = 2
) extends test_jtag_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // System reset of len system cycles, delay cycles from now.
  task sys_reset_after(int unsigned delay, int unsigned len);
    env.wait_sys(delay);
    env.ctl.rst_n <= 1'b0;
    env.wait_sys(len);
    env.ctl.rst_n <= 1'b1;
  endtask

  // Operation op on addr issued, system reset delay cycles after the issuing scan.
  task op_across_reset(input logic [2:0] op, input logic [16:0] addr, input logic [31:0] wdata,
                       input int unsigned delay, output dpacc_cap_t cap);
    jt.rti_cycles = 0;
    jt.issue(op, addr, wdata, cap);
    jt.rti_cycles = 4;
    if (cap.status != jtag_bfm::ST_OK)
      fail($sformatf("issue to %05h captured %s", addr, st_name(cap.status)));
    fork
      sys_reset_after(delay, 40 + jt.rand32() % 40);
    join_none
    // The result is read only after the reset ends (tested: not before the reset).
    env.wait_sys(delay + 1);
    wait (env.ctl.rst_n === 1'b1);
    env.wait_sys(16);
    jt.result(cap);
    if (cap.status != jtag_bfm::ST_OK)
      fail($sformatf("operation at %05h across a system reset ended %s", addr, st_name(cap.status)
           ));
  endtask

  virtual task run();
    dpacc_cap_t cap;
    logic [31:0] v;
    logic [31:0] d;
    logic [7:0] csr;
    int unsigned n;
    int unsigned n_kept;
    int unsigned n_reset_value;
    int unsigned rounds;
    rounds = arg_int("N", 6);
    // Reset early in the access: performed after the reset.
    for (int unsigned i = 0; i < rounds; i++) begin
      logic [16:0] a;
      logic [31:0] m;
      logic [31:0] rv;
      int unsigned delay;
      delay = jt.rand32() % 17;
      case (i % 3)
        0: begin
          a = A_IRQ_ENABLE;
          m = 32'h7;
          rv = 0;
        end
        1: begin
          a = A_FUN_SYNC_PERIOD;
          m = 32'hFFFF;
          rv = 1024;
        end
        default: begin
          a = env.ite_addr(env.num_cores - 1, O_ITE_SYNC_PERIOD);
          m = 32'hFFFF;
          rv = 1024;
        end
      endcase
      v = (jt.rand32() & m) | 1;
      op_across_reset(jtag_bfm::OP_WRITE, a, v, delay, cap);
      env.rd_expect(a, v, $sformatf("register written through JTAG, reset %0d cycles after", delay
                    ));
      // A READ across the reset returns the value after the reset.
      env.wr(a, v ^ 32'h2);
      op_across_reset(jtag_bfm::OP_READ, a, 32'h0, jt.rand32() % 17, cap);
      if (cap.data !== rv)
        fail($sformatf(
             "READ of %05h across a system reset returned %08h, reset value %08h", a, cap.data, rv
             ));
    end
    // Reset at a random point: no hang, a defined outcome.
    n_kept = 0;
    n_reset_value = 0;
    for (int unsigned i = 0; i < 2 * rounds; i++) begin
      logic [16:0] a;
      a = (i % 2 == 0) ? A_IRQ_ENABLE : A_FUN_SYNC_PERIOD;
      v = (i % 2 == 0) ? 32'h6 : 32'h0000_0321;
      op_across_reset(jtag_bfm::OP_WRITE, a, v, jt.rand32() % 400, cap);
      env.rd(a, d);
      if (d === v) n_kept++;
      else if (d === ((i % 2 == 0) ? 32'h0 : 32'd1024)) n_reset_value++;
      else fail($sformatf("%05h after a JTAG write and a system reset: %08h", a, d));
    end
    $display("FIGURE jtag_reset_write_kept %0d", n_kept);
    $display("FIGURE jtag_reset_write_reset_value %0d", n_reset_value);
    // No operation pending: the TCK side keeps its state; PWRUPACK falls and rises again.
    jwrite(A_IRQ_ENABLE, 32'h3);
    jt.set_pwrup(1, csr);
    n = 0;
    do begin
      jt.read_status(csr);
      if (++n > 20) fail("PWRUPACK not set");
    end while (!csr[jtag_bfm::CSR_PWRUPACK]);
    env.ctl.rst_n <= 1'b0;
    env.wait_sys(4);
    n = 0;
    do begin
      jt.read_status(csr);
      if (++n > 20) fail("PWRUPACK stays set during the system reset");
    end while (csr[jtag_bfm::CSR_PWRUPACK]);
    if (!csr[jtag_bfm::CSR_PWRUPREQ]) fail("PWRUPREQ cleared by the system reset");
    env.ctl.rst_n <= 1'b1;
    env.wait_sys(16);
    n = 0;
    do begin
      jt.read_status(csr);
      if (++n > 20) fail("PWRUPACK not set again after the system reset");
    end while (!csr[jtag_bfm::CSR_PWRUPACK]);
    jt.nop(cap);  // the BFM checks the address kept across the reset
    if (cap.status != jtag_bfm::ST_OK) fail("status after a system reset with nothing pending");
    jt.set_pwrup(0, csr);
    env.rd_expect(A_IRQ_ENABLE, 0, "IRQ_ENABLE after the system reset");
    // Test-Logic-Reset and TRST* with an operation in flight.
    for (int i = 0; i < 4; i++) begin
      logic [16:0] a;
      a = (i % 2 == 0) ? A_FUN_SYNC_PERIOD : A_IRQ_ENABLE;
      v = (i % 2 == 0) ? 32'h0000_0444 : 32'h5;
      env.wr(a, (i % 2 == 0) ? 32'h0000_0555 : 32'h2);
      jt.rti_cycles = 0;
      jt.issue(jtag_bfm::OP_WRITE, a, v, cap);
      jt.rti_cycles = 4;
      if (i < 2) jt.tms_reset();
      else jt.trst_reset(2);
      jt.nop(cap);  // status OK, address 0 (checked by the BFM)
      if (cap.status != jtag_bfm::ST_OK)
        fail($sformatf("status after a TAP reset in flight: %s", st_name(cap.status)));
      jread(a, d);
      if (d !== v && d !== ((i % 2 == 0) ? 32'h0000_0555 : 32'h2))
        fail($sformatf("%05h after a JTAG write and a TAP reset: %08h", a, d));
      env.rd_expect(a, d, "APB view after a TAP reset in flight");
    end
    env.wr(A_IRQ_ENABLE, 0);
    report();
  endtask
endclass
