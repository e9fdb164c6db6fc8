// test_tport_noclk: a SoC without a trace port (doc/integration.rst, Trace port: "A SoC
// without a trace port ties tp_clk_i low ... frame 10 then still answers, the port never
// runs, and nothing else waits for it"; Reset and clocks). The bench's tp_clk is held low from
// power-up (tpclk.hold set by make_test_tport_vt before the clock's first edge), every other
// clock runs, rst_ni and TRST* are the bench's power-on reset (rst_ni low for 64 system
// cycles with every other clock running, TRST* low from power-up and released after it), and
// the flops start at random values (the run's +verilator+rand+reset+2 and its
// +verilator+seed). Register accesses only, over a few microseconds after reset: +ROUNDS
// rounds (default 6), 100 to 300 system cycles apart, each of
// * frame 0: ID (0x49445453);
// * frame 2: FUN_SYNC_PERIOD and FUN_WEIGHT0 written with random values and read back (the
//   weights of absent inputs read 0);
// * frame 6: RC_CTRL_0 written and read back (fields [6:4] and [2:0]);
// * frame 16: ITE_IDLE_CLOSE of core 0 written and read back ([15:0]);
// * frame 10 with TP_CTRL.EN 0: TP_CONFIG against the bench's parameters; the three
//   REPL_FILTER registers (trace-domain registers, writable at any time) written and read
//   back; TP_CTRL written with EN 0 and random quasi-static fields, read: EN and STOP 0;
//   TP_SYNC_PERIOD, TP_POST_COUNT and TP_PAT_COUNT written and read, TP_STATUS and TP_BYTES
//   read, their values not checked (without tp_clk the port's snapshot is undefined and
//   quasi-static writes may be refused, doc/tport.rst, Registers).
// Checked: every access answered without PSLVERR (the APB agent fails a run whose access is
// not answered), the values above, and no assertion of the bound checkers.
class test_tport_noclk #(
  int RW = 2
) extends tport_vt_test #(RW);
  localparam logic [16:0] A_FUN_WEIGHT0 = 17'h02020;
  localparam logic [16:0] A_RC_CTRL0 = 17'h06100;
  localparam logic [11:0] O_ITE_IDLE_CLOSE = 12'h008;

  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w,
               virtual tport_clk_if ck);
    super.new(env, name, tpc, tp_max_w, ck);
  endfunction

  task wr_rd(logic [16:0] a, logic [31:0] v, logic [31:0] mask, string what);
    logic [31:0] d;
    env.wr(a, v);
    env.rd(a, d);
    if ((d & mask) != (v & mask))
      tp_fail($sformatf("%s (%05h): wrote %08h, read %08h (mask %08h)", what, a, v, d, mask));
  endtask

  task one_round(int unsigned r);
    logic [31:0] d;
    logic [31:0] wmask;
    env.rd_expect(env.A_ID, 32'h4944_5453, "ID");
    wr_rd(env.A_FUN_SYNC_PER, 32'($urandom_range(16'hFFFF, 64)), 32'h0000_FFFF, "FUN_SYNC_PERIOD");
    wmask = (env.nsrc >= 4) ? 32'hFFFF_FFFF : (1 << (8 * env.nsrc)) - 1;
    env.wr(A_FUN_WEIGHT0, $urandom());
    env.rd(A_FUN_WEIGHT0, d);
    begin
      logic [31:0] v;
      v = $urandom() & wmask;
      env.wr(A_FUN_WEIGHT0, v);
      env.rd(A_FUN_WEIGHT0, d);
      if (d != v) tp_fail($sformatf("FUN_WEIGHT0: wrote %08h, read %08h", v, d));
    end
    wr_rd(A_RC_CTRL0, $urandom() & 32'h77, 32'hFFFF_FFFF, "RC_CTRL_0");
    wr_rd(env.ite_addr(0, O_ITE_IDLE_CLOSE), $urandom_range(16'hFFFF, 1), 32'hFFFF_FFFF,
          "ITE_IDLE_CLOSE of core 0");
    check_config();
    wr_rd(A_REPL_FILTER_SRAM, $urandom() & 32'h1FF, 32'hFFFF_FFFF, "REPL_FILTER_SRAM");
    wr_rd(A_REPL_FILTER_MEM, $urandom() & 32'h1FF, 32'hFFFF_FFFF, "REPL_FILTER_MEM");
    wr_rd(A_REPL_FILTER_TPORT, $urandom() & 32'h1FF, 32'hFFFF_FFFF, "REPL_FILTER_TPORT");
    env.wr(A_TP_CTRL, $urandom() & 32'h0000_0EFC);
    env.rd(A_TP_CTRL, d);
    if (d[C_EN] || d[C_STOP]) tp_fail($sformatf("TP_CTRL %08h with EN 0 written", d));
    env.wr(A_TP_SYNC_PERIOD, $urandom_range(20'hFFFFF, 64));
    env.wr(A_TP_POST_COUNT, $urandom_range(4096, 0));
    env.wr(A_TP_PAT_COUNT, $urandom_range(4096, 0));
    env.rd(A_TP_SYNC_PERIOD, d);
    env.rd(A_TP_POST_COUNT, d);
    env.rd(A_TP_PAT_COUNT, d);
    env.rd(A_TP_STATUS, d);
    env.rd(A_TP_BYTES, d);
    // Every filter back to its reset value, so that nothing depends on the last round.
    env.wr(A_REPL_FILTER_SRAM, 32'h1FF);
    env.wr(A_REPL_FILTER_MEM, 32'h1FF);
    env.wr(A_REPL_FILTER_TPORT, 32'h1FF);
    $display("%s: round %0d answered at system cycle %0d", name, r, env.ctl.sys_cycles);
  endtask

  virtual task run();
    int unsigned n;
    n = arg_int("ROUNDS", 6);
    if (ck.hold !== 1'b1) tp_fail("tp_clk is not held from power-up (tpclk.hold)");
    for (int unsigned r = 0; r < n; r++) begin
      one_round(r);
      env.wait_sys($urandom_range(300, 100));
    end
    if (ck.rgclk !== 1'b0 || tpc.vif.clk !== 1'b0) tp_fail("tp_clk ran");
    $display("%s: %0d rounds of register accesses with tp_clk held low from power-up", name, n);
  endtask
endclass
