// test_jtag_base: base of the debug-access tests of tb_dts (doc/jtag.rst). It holds the
// register addresses the tests use, the expected IDCODE, and checked helpers around the JTAG
// agent (env.jtag): an IDCODE scan, register reads and writes that must end OK, a JTAG read
// compared with the APB read of the same register, and the DPCSR fields. Plusargs common to
// the tests: +RTI=<n> cycles in Run-Test/Idle after each DPACC update (default 4),
// +TCK_GATED=1 stops TCK between operations, +NOP_JUNK=1 gives NOP scans random fields,
// +JTAG_VERBOSE=1 prints every DPACC scan, +JTAG_CHECK_CAPTURE=0 (debug only) stops the agent's
// checks of captured address and data.
class test_jtag_base #(
  int RW = 2
) extends dts_test #(RW);
  typedef jtag_bfm::dpacc_cap_t dpacc_cap_t;

  // Register addresses (doc/registers.rst, doc/jtag.rst)
  localparam logic [16:0] A_ID = 17'h00000;
  localparam logic [16:0] A_VERSION = 17'h00004;
  localparam logic [16:0] A_CFG0 = 17'h00008;
  localparam logic [16:0] A_CFG1 = 17'h0000C;
  localparam logic [16:0] A_IRQ_STATUS = 17'h00020;
  localparam logic [16:0] A_IRQ_ENABLE = 17'h00024;
  localparam logic [16:0] A_BRIDGE_TIMEOUT = 17'h0002C;
  localparam logic [16:0] A_TS_LOAD_LO = 17'h0100C;
  localparam logic [16:0] A_TS_LOAD_HI = 17'h01010;
  localparam logic [16:0] A_FUN_SYNC_PERIOD = 17'h02008;
  localparam logic [16:0] A_FUN_WEIGHT0 = 17'h02020;
  localparam logic [16:0] A_SINK_POST_COUNT = 17'h03010;
  localparam logic [16:0] A_SINK_THRESHOLD = 17'h0301C;
  localparam logic [16:0] A_DAP_CTRL = 17'h09000;
  localparam logic [16:0] A_DAP_STATUS = 17'h09004;
  localparam logic [16:0] A_DAP_ERR = 17'h09008;
  localparam logic [16:0] A_DAP_ERR_ADDR = 17'h0900C;
  localparam logic [11:0] O_ITE_SYNC_PERIOD = 12'h004;
  localparam logic [11:0] O_ITE_IDLE_CLOSE = 12'h008;
  localparam logic [31:0] ID_VALUE = 32'h4944_5453;
  localparam logic [31:0] IDCODE = 32'h11D7_5001;  // doc/jtag.rst, IDCODE (default)
  // DAP_CTRL fields
  localparam logic [31:0] DAP_EN = 32'h1;
  localparam logic [31:0] DAP_LOCK = 32'h2;
  // DPCSR ERRCAUSE values
  localparam logic [1:0] CAUSE_NONE = 2'd0;
  localparam logic [1:0] CAUSE_BUS = 2'd1;
  localparam logic [1:0] CAUSE_REFUSED = 2'd2;

  jtag_bfm jt;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    jt = env.jtag;
    jt.rti_cycles = arg_int("RTI", 4);
    jt.nop_junk = arg_int("NOP_JUNK", 0) != 0;
    if (arg_int("TCK_GATED", 0) != 0) jt.set_free_run(0);
    jt.verbose = arg_int("JTAG_VERBOSE", 0) != 0;
    jt.check_capture = arg_int("JTAG_CHECK_CAPTURE", 1) != 0;

  endfunction

  function void fail(string why);
    env.fail(why);
  endfunction

  function string st_name(logic [2:0] st);
    case (st)
      jtag_bfm::ST_OK:    return "OK";
      jtag_bfm::ST_BUSY:  return "BUSY";
      jtag_bfm::ST_ERROR: return "ERROR";
      default:            return $sformatf("%03b", st);
    endcase
  endfunction

  // DR scan of the IDCODE register (the instruction register must hold IDCODE), 64 bits: the
  // first 32 are the IDCODE, the next 32 the bits shifted in.
  task expect_idcode(string where);
    jtag_bfm::scan_t din;
    jtag_bfm::scan_t dout;
    din = '0;
    din[31:0] = jt.rand32();
    jt.scan_dr(din, 64, dout);
    if (dout[31:0] !== IDCODE)
      fail($sformatf("IDCODE %s: read %08h, expected %08h", where, dout[31:0], IDCODE));
    if (dout[63:32] !== din[31:0])
      fail($sformatf("IDCODE %s: bits 32..63 %08h, shifted in %08h", where, dout[63:32], din[31:0]
           ));
  endtask

  // IR scan that checks the captured value (01 in the two low bits, 00001 here).
  task set_ir(logic [4:0] code);
    jtag_bfm::scan_t dout;
    jt.scan_ir(jtag_bfm::scan_t'(code), 5, dout);
    if (dout[4:0] !== jtag_tap_model::IR_CAPTURE)
      fail($sformatf("Capture-IR gave %05b, expected %05b", dout[4:0], jtag_tap_model::IR_CAPTURE));
  endtask

  task jwrite(logic [16:0] addr, logic [31:0] data);
    logic [2:0] st;
    jt.write(addr, data, st);
    if (st != jtag_bfm::ST_OK)
      fail($sformatf("JTAG write of %08h to %05h ended %s", data, addr, st_name(st)));
  endtask

  task jread(input logic [16:0] addr, output logic [31:0] data);
    logic [2:0] st;
    jt.read(addr, data, st);
    if (st != jtag_bfm::ST_OK) fail($sformatf("JTAG read of %05h ended %s", addr, st_name(st)));
  endtask

  task jread_expect(logic [16:0] addr, logic [31:0] exp_v, string what);
    logic [31:0] d;
    jread(addr, d);
    if (d !== exp_v)
      fail($sformatf("JTAG read of %s (%05h): %08h, expected %08h", what, addr, d, exp_v));
  endtask

  // JTAG read of addr equal to the APB read of it (a register that does not change by itself).
  task jread_vs_apb(logic [16:0] addr, string what);
    logic [31:0] a;
    logic [31:0] j;
    env.rd(addr, a);
    jread(addr, j);
    if (j !== a) fail($sformatf("%s (%05h): JTAG read %08h, APB read %08h", what, addr, j, a));
  endtask

  task csr_expect(string where, bit sticky, logic [1:0] cause, bit busy);
    logic [7:0] csr;
    jt.read_status(csr);
    if (csr[jtag_bfm::CSR_STICKYERR] !== sticky || csr[5:4] !== cause ||
        csr[jtag_bfm::CSR_BUSY] !== busy)
      fail($sformatf(
           "DPCSR %s: %08b, expected STICKYERR %0d ERRCAUSE %0d BUSY %0d",
           where,
           csr,
           sticky,
           cause,
           busy
           ));
  endtask

  function void report();
    $display("jtag: %0d TCK edges, %0d IR and %0d DR scans, %0d operations, %0d BUSY, %0d ERROR",
             jt.n_edges, jt.n_ir_scans, jt.n_dr_scans, jt.n_ops, jt.n_busy, jt.n_error);
    $display("jtag: TAP pins checked on %0d edges (TDO value on %0d)", jt.tap.n_checked,
             jt.tap.n_tdo_checked);
  endfunction
endclass
