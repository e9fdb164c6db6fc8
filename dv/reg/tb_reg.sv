// tb_reg: unit test of the register path: idl_apb_slave -> idl_reg_arb -> idl_reg_fabric ->
// frame 0 (idl_id_regs), a bridged frame (idl_reg_bridge into a second clock domain with a
// dummy frame device), and direct dummy frames. Expected values come from doc/registers.rst
// and this testbench's own parameters and register models, never from the design.
// Frame use: 0 ID regs; 1 bridged dummy (clock dst_clk, random period, stopped and
// restarted); 2, 3 and 16 + i (i < NUM_CORES) direct dummies in the system domain (they stand
// in for the trace- and core-domain frames, whose bridges are the same cell as frame 1's);
// every other frame absent. A debug-access host model competes with APB at the arbiter
// during the random phases (frame 0 reads, its own registers of frame 3).
// Checks: frame-0 read-back, PSTRB partial writes, IRQ_STATUS W1C and IRQ_ENABLE with
// driven events, ERR_STATUS, unmapped frames and offsets -> PSLVERR, bridged accesses at
// random clock ratio and latency, a stopped destination clock (PSLVERR within
// BRIDGE_TIMEOUT + margin, ERR_STATUS[0], later accesses fail cleanly, recovery after the
// clock restarts), and that a write that fails changes nothing.
module tb_reg #(
  parameter int unsigned NUM_CORES       = 4,
  parameter int unsigned RETIRE_WIDTH    = 2,
  parameter int unsigned NUM_TAPS        = 4,
  parameter int unsigned MAX_OUTSTANDING = 16,
  parameter int unsigned DICT_ENTRIES    = 16,
  parameter int unsigned FUNNEL_W        = 64,
  parameter int unsigned SINK_BYTES      = 32768,
  parameter int unsigned HIST_BINS       = 16,
  parameter int unsigned TP_MAX_W        = 16,     // release 2 (unused here)
  parameter int unsigned DTRACE          = 1,      // release 2 (unused here)
  parameter int unsigned TS_LINK         = 1,      // release 2 (unused here)
  parameter int unsigned AUTH            = 1       // release 2 (unused here)
);
  import idl_pkg::*;
  import tb_apb_pkg::*;

  localparam int unsigned SYS_HALF = 1250;  // system clock half period, ps (400 MHz)
  localparam int unsigned NREGS = 16;  // registers per dummy frame
  localparam int unsigned N_RANDOM = 300;  // random accesses per phase
  localparam int unsigned MARGIN = 24;  // cycles allowed beyond BRIDGE_TIMEOUT
  localparam int unsigned WATCHDOG = 400000;  // system cycles for the whole test
  localparam int unsigned NUM_SOURCES = NUM_CORES + NUM_TAPS + 1;
  localparam int unsigned FRM_BRIDGED = 1;  // the bridged dummy frame
  localparam int unsigned DAP_FRAME = 3;  // dummy frame shared with the DAP host
  localparam int unsigned DAP_FIRST = 12;  // registers DAP_FIRST.. belong to the DAP host

  // Frame-0 offsets and expected constants (doc/registers.rst, "Frame 0").
  localparam logic [11:0] OFS_ID = 12'h000;
  localparam logic [11:0] OFS_VERSION = 12'h004;
  localparam logic [11:0] OFS_CFG0 = 12'h008;
  localparam logic [11:0] OFS_CFG1 = 12'h00C;
  localparam logic [11:0] OFS_CFG2 = 12'h010;
  localparam logic [11:0] OFS_SINKB = 12'h014;
  localparam logic [11:0] OFS_IRQ_ST = 12'h020;
  localparam logic [11:0] OFS_IRQ_EN = 12'h024;
  localparam logic [11:0] OFS_ERR_ST = 12'h028;
  localparam logic [11:0] OFS_BR_TO = 12'h02C;

  localparam logic [31:0] EXP_ID = 32'h4944_5453;
  localparam logic [31:0] EXP_VERSION = 32'h0001_0000;
  localparam logic [31:0] EXP_CFG0    = 32'(NUM_CORES) | (32'(RETIRE_WIDTH) << 4)
                                      | (32'(NUM_TAPS) << 8) | (32'(NUM_SOURCES) << 12)
                                      | (32'(MAX_OUTSTANDING) << 16)
                                      | (32'(DICT_ENTRIES) << 24);
  localparam logic [31:0] EXP_CFG1 = 32'(FUNNEL_W / 8) | (32'(HIST_BINS) << 8) | (32'($clog2(
    SINK_BYTES
  )) << 16);
  localparam logic [31:0] EXP_CFG2    = 32'd8 | (32'd4 << 4) | (32'd4 << 8) | (32'd4 << 12)
                                      | (32'd3 << 16);
  localparam logic [31:0] EXP_SINKB = 32'(SINK_BYTES);

  // Frames present in this testbench.
  function automatic logic [31:0] present_mask();
    logic [31:0] m = 32'h0000_000F;
    for (int i = 0; i < NUM_CORES; i++) m[16+i] = 1'b1;
    return m;
  endfunction
  localparam logic [31:0] FRAME_PRESENT = present_mask();

  // ---- clocks and resets ----------------------------------------------------------------
  logic        clk;
  logic        dst_clk;
  bit          dst_run;        // destination clock running
  int unsigned dst_half;       // destination half period, ps
  logic        rst_n;
  logic        sys_rst_n;
  logic        dst_rst_sync_n;
  bit          dst_hold_rst;   // testbench holds the destination domain in reset
  logic        dst_rst_n;

  initial begin
    clk = 1'b0;
    forever #(SYS_HALF) clk = ~clk;
  end
  initial begin
    dst_clk  = 1'b0;
    dst_half = 1700;
    forever begin
      #(dst_half);
      if (dst_run) dst_clk = ~dst_clk;
    end
  end

  idl_rst_sync u_rst_sys (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .test_mode_i(1'b0),
    .rst_no     (sys_rst_n)
  );
  idl_rst_sync u_rst_dst (
    .clk_i      (dst_clk),
    .rst_ni     (rst_n),
    .test_mode_i(1'b0),
    .rst_no     (dst_rst_sync_n)
  );
  assign dst_rst_n = dst_rst_sync_n & ~dst_hold_rst;

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, "%s", why);
  endtask

  int unsigned sys_cycles;
  always @(posedge clk) begin
    sys_cycles <= sys_cycles + 1;
    if (sys_cycles > WATCHDOG) fail("watchdog: test did not finish");
  end

  // ---- design under test ----------------------------------------------------------------
  tb_apb_if apb (.clk(clk));

  idl_reg_if #(.AW(APB_ADDR_W)) apb_bus ();
  idl_reg_if #(.AW(APB_ADDR_W)) dap_bus ();
  idl_reg_if #(.AW(APB_ADDR_W)) fab_bus ();
  idl_reg_if #(.AW(FRAME_OFS_W)) f0_bus ();
  idl_reg_if #(.AW(FRAME_OFS_W)) br_up ();
  idl_reg_if #(.AW(FRAME_OFS_W)) br_down ();

  logic [31:0]            frm_req;
  logic                   frm_we;
  logic [11:0]            frm_addr;
  logic [31:0]            frm_wdata;
  logic [3:0]             frm_wstrb;
  logic [31:0]            frm_ack;
  logic [31:0][31:0]      frm_rdata;
  logic [31:0]            frm_err;

  logic        evt_trigger;
  logic        evt_sink;
  logic        err_bridge_tb;
  logic        err_msink;
  logic        err_tap;
  logic        irq_trigger;
  logic        irq_sink;
  logic        irq_error;
  logic [15:0] bridge_timeout;
  logic        bridge_timeout_pulse;
  int unsigned timeout_pulses;

  idl_apb_slave u_apb (
    .clk_i    (clk),
    .rst_ni   (sys_rst_n),
    .psel_i   (apb.psel),
    .penable_i(apb.penable),
    .pwrite_i (apb.pwrite),
    .paddr_i  (apb.paddr),
    .pwdata_i (apb.pwdata),
    .pstrb_i  (apb.pstrb),
    .pprot_i  (apb.pprot),
    .prdata_o (apb.prdata),
    .pready_o (apb.pready),
    .pslverr_o(apb.pslverr),
    .bus      (apb_bus)
  );

  // Debug-access host: competes with APB during the random phases.
  bit dap_run;

  tb_reg_dap_host #(
    .NREGS    (NREGS),
    .DAP_FRAME(DAP_FRAME),
    .DAP_FIRST(DAP_FIRST),
    .EXP_ID   (EXP_ID),
    .EXP_CFG0 (EXP_CFG0),
    .TAG      (16'hA000 + 16'(DAP_FRAME))
  ) u_dap (
    .clk_i(clk),
    .run_i(dap_run),
    .bus  (dap_bus)
  );

  idl_reg_arb u_arb (
    .clk_i (clk),
    .rst_ni(sys_rst_n),
    .apb   (apb_bus),
    .dap   (dap_bus),
    .bus   (fab_bus)
  );

  idl_reg_fabric #(
    .FRAME_PRESENT(FRAME_PRESENT)
  ) u_fabric (
    .clk_i      (clk),
    .rst_ni     (sys_rst_n),
    .bus        (fab_bus),
    .frm_req_o  (frm_req),
    .frm_we_o   (frm_we),
    .frm_addr_o (frm_addr),
    .frm_wdata_o(frm_wdata),
    .frm_wstrb_o(frm_wstrb),
    .frm_ack_i  (frm_ack),
    .frm_rdata_i(frm_rdata),
    .frm_err_i  (frm_err)
  );

  // Frame 0: ID registers.
  assign f0_bus.req   = frm_req[0];
  assign f0_bus.we    = frm_we;
  assign f0_bus.addr  = frm_addr;
  assign f0_bus.wdata = frm_wdata;
  assign f0_bus.wstrb = frm_wstrb;
  assign frm_ack[0]   = f0_bus.ack;
  assign frm_rdata[0] = f0_bus.rdata;
  assign frm_err[0]   = f0_bus.err;

  idl_id_regs #(
    .NUM_CORES      (NUM_CORES),
    .RETIRE_WIDTH   (RETIRE_WIDTH),
    .NUM_TAPS       (NUM_TAPS),
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (DICT_ENTRIES),
    .FUNNEL_W       (FUNNEL_W),
    .SINK_BYTES     (SINK_BYTES),
    .HIST_BINS      (HIST_BINS)
  ) u_id (
    .clk_i           (clk),
    .rst_ni          (sys_rst_n),
    .regs            (f0_bus),
    .evt_trigger_i   (evt_trigger),
    .evt_sink_i      (evt_sink),
    .err_bridge_i    (bridge_timeout_pulse | err_bridge_tb),
    .err_msink_i     (err_msink),
    .err_tap_i       (err_tap),
    .err_dap_i       (1'b0),  // ERR_STATUS[5:3] are not exercised by this bench
    .err_msink_prot_i(1'b0),
    .err_tslock_i    (1'b0),
    .irq_trigger_o   (irq_trigger),
    .irq_sink_o      (irq_sink),
    .irq_error_o     (irq_error),
    .bridge_timeout_o(bridge_timeout)
  );

  // Frame 1: bridge into the destination domain, dummy device there.
  assign br_up.req                = frm_req[FRM_BRIDGED];
  assign br_up.we                 = frm_we;
  assign br_up.addr               = frm_addr;
  assign br_up.wdata              = frm_wdata;
  assign br_up.wstrb              = frm_wstrb;
  assign frm_ack[FRM_BRIDGED]     = br_up.ack;
  assign frm_rdata[FRM_BRIDGED]   = br_up.rdata;
  assign frm_err[FRM_BRIDGED]     = br_up.err;

  idl_reg_bridge u_bridge (
    .clk_i     (clk),
    .rst_ni    (sys_rst_n),
    .up        (br_up),
    .timeout_i (bridge_timeout),
    .timeout_o (bridge_timeout_pulse),
    .dst_clk_i (dst_clk),
    .dst_rst_ni(dst_rst_n),
    .down      (br_down)
  );

  tb_reg_frame_dev #(
    .NREGS  (NREGS),
    .MAX_LAT(8),
    .TAG    (16'hB000 + 16'(FRM_BRIDGED))
  ) u_dev_bridged (
    .clk_i  (dst_clk),
    .rst_ni (dst_rst_n),
    .req_i  (br_down.req),
    .we_i   (br_down.we),
    .addr_i (br_down.addr),
    .wdata_i(br_down.wdata),
    .wstrb_i(br_down.wstrb),
    .ack_o  (br_down.ack),
    .rdata_o(br_down.rdata),
    .err_o  (br_down.err)
  );

  always @(posedge clk) begin
    if (!sys_rst_n) timeout_pulses <= 0;
    else if (bridge_timeout_pulse) timeout_pulses <= timeout_pulses + 1;
  end

  // Direct dummy frames and absent frames.
  for (genvar f = 2; f < 32; f++) begin : g_frame
    if (f == 2 || f == 3 || (f >= 16 && f < 16 + NUM_CORES)) begin : g_dev
      tb_reg_frame_dev #(
        .NREGS  (NREGS),
        .MAX_LAT(3),
        .TAG    (16'hA000 + 16'(f))
      ) u_dev (
        .clk_i  (clk),
        .rst_ni (sys_rst_n),
        .req_i  (frm_req[f]),
        .we_i   (frm_we),
        .addr_i (frm_addr),
        .wdata_i(frm_wdata),
        .wstrb_i(frm_wstrb),
        .ack_o  (frm_ack[f]),
        .rdata_o(frm_rdata[f]),
        .err_o  (frm_err[f])
      );
    end else begin : g_absent
      assign frm_ack[f]   = 1'b0;
      assign frm_rdata[f] = '0;
      assign frm_err[f]   = 1'b0;
    end
  end

  // An absent frame must never be requested.
  always @(posedge clk) begin
    if (sys_rst_n && ((frm_req & ~FRAME_PRESENT) != '0)) begin
      fail($sformatf("fabric requested an absent frame: %h", frm_req));
    end
    if (sys_rst_n && !$onehot0(frm_req)) fail("frm_req_o not one-hot");
  end

  // ---- testbench models -----------------------------------------------------------------
  logic [31:0] model_dev [32][NREGS];  // expected dummy-frame registers
  logic [2:0]  model_irq_en;
  logic [15:0] model_br_to;
  tb_apb_master m;
  int unsigned n_checks;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] wdata,
                                        input logic [3:0] strb);
    logic [31:0] res = old;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) res[8*b+:8] = wdata[8*b+:8];
    end
    return res;
  endfunction

  function automatic logic [16:0] addr_of(input int unsigned frame, input logic [11:0] ofs);
    return {5'(frame), ofs};
  endfunction

  function automatic bit dev_frame(input int unsigned f);
    return f == FRM_BRIDGED || f == 2 || f == 3 || (f >= 16 && f < 16 + NUM_CORES);
  endfunction

  task automatic expect_read(input int unsigned frame, input logic [11:0] ofs,
                             input logic [31:0] exp, input string what);
    logic [31:0] rd;
    bit          err;
    m.read(addr_of(frame, ofs), rd, err);
    n_checks++;
    if (err) fail($sformatf("%s: read of %0d:%h gave PSLVERR", what, frame, ofs));
    if (rd !== exp) fail($sformatf("%s: read %h, expected %h", what, rd, exp));
  endtask

  task automatic expect_write_ok(input int unsigned frame, input logic [11:0] ofs,
                                 input logic [31:0] data, input logic [3:0] strb,
                                 input string what);
    bit err;
    m.write(addr_of(frame, ofs), data, strb, err);
    n_checks++;
    if (err) fail($sformatf("%s: write of %0d:%h gave PSLVERR", what, frame, ofs));
  endtask

  task automatic expect_error(input bit write, input int unsigned frame, input logic [11:0] ofs,
                              input string what);
    logic [31:0] rd;
    bit          err;
    int unsigned cyc;
    m.access(write, addr_of(frame, ofs), $urandom(), 4'($urandom_range(1, 15)), rd, err, cyc);
    n_checks++;
    if (!err)
      fail($sformatf(
           "%s: %s of %0d:%h did not give PSLVERR", what, write ? "write" : "read", frame, ofs));
    if (!write && rd !== '0) begin
      // Not required by the specification; PRDATA is don't-care with PSLVERR. Reported only.
      $display("note: %s: PRDATA %h with PSLVERR", what, rd);
    end
  endtask

  // Read a frame-0 register and compare.
  task automatic f0_expect(input logic [11:0] ofs, input logic [31:0] exp, input string what);
    expect_read(0, ofs, exp, what);
  endtask

  // One random access to a dummy frame, checked against the model.
  task automatic random_dev_access(input int unsigned frame);
    int unsigned idx = $urandom_range(0, frame == DAP_FRAME ? DAP_FIRST - 1 : NREGS - 1);
    logic [11:0] ofs = 12'(idx * 4);
    if ($urandom_range(0, 1) == 1) begin
      logic [31:0] d = $urandom();
      logic [3:0]  s = 4'($urandom_range(0, 15));
      expect_write_ok(frame, ofs, d, s, $sformatf("frame %0d write", frame));
      model_dev[frame][idx] = merge(model_dev[frame][idx], d, s);
    end else begin
      expect_read(frame, ofs, model_dev[frame][idx], $sformatf("frame %0d read", frame));
    end
  endtask

  // Drive one event input high for n system cycles (falling-edge aligned).
  task automatic pulse_event(ref logic sig, input int unsigned n);
    @(negedge clk);
    sig = 1'b1;
    repeat (n) @(negedge clk);
    sig = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // Bridged access with the destination clock stopped: must fail within the bound.
  task automatic expect_timeout_error(input bit write, input int unsigned idx, input string what);
    logic [31:0] rd;
    bit          err;
    int unsigned cyc;
    m.access(write, addr_of(FRM_BRIDGED, 12'(idx * 4)), 32'hDEAD_0000 + 32'(idx), 4'hF, rd, err,
             cyc);
    n_checks++;
    if (!err) fail($sformatf("%s: no PSLVERR with the destination clock stopped", what));
    if (cyc > 32'(model_br_to) + MARGIN) begin
      fail($sformatf(
           "%s: PSLVERR after %0d cycles, BRIDGE_TIMEOUT %0d + margin %0d",
           what,
           cyc,
           model_br_to,
           MARGIN
           ));
    end
    $display("%s: PSLVERR after %0d cycles (BRIDGE_TIMEOUT %0d)", what, cyc, model_br_to);
  endtask

  // Program BRIDGE_TIMEOUT and read it back.
  task automatic set_bridge_timeout(input logic [15:0] cycles);
    model_br_to = cycles;
    expect_write_ok(0, OFS_BR_TO, 32'(cycles), 4'hF, "BRIDGE_TIMEOUT write");
    f0_expect(OFS_BR_TO, 32'(cycles), "BRIDGE_TIMEOUT read-back");
  endtask

  // ---- test sequence --------------------------------------------------------------------
  initial begin
    logic [31:0] rd;
    bit          err;
    int unsigned cyc;

    // The run's seed (+verilator+seed+N) also seeds this process's $urandom stream.
    begin : seed_rng
      automatic int unsigned seed = 1;
      if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
    end
    n_checks      = 0;
    dap_run       = 1'b0;
    sys_cycles    = 0;
    dst_run       = 1'b1;
    dst_half      = 1700;
    dst_hold_rst  = 1'b0;
    evt_trigger   = 1'b0;
    evt_sink      = 1'b0;
    err_bridge_tb = 1'b0;
    err_msink     = 1'b0;
    err_tap       = 1'b0;
    m = new(apb, 5000);
    m.idle();
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (8) @(negedge dst_clk);
    repeat (8) @(negedge clk);
    #333;
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    for (int f = 0; f < 32; f++) begin
      for (int i = 0; i < NREGS; i++) begin
        model_dev[f][i] = f == FRM_BRIDGED ? {16'hB000 + 16'(f), 16'(i)}
                                           : {16'hA000 + 16'(f), 16'(i)};
      end
    end
    model_irq_en = 3'b000;
    model_br_to  = 16'd1024;

    // 1. Frame 0 identification and discovery.
    f0_expect(OFS_ID, EXP_ID, "ID");
    f0_expect(OFS_VERSION, EXP_VERSION, "VERSION");
    f0_expect(OFS_CFG0, EXP_CFG0, "CFG0");
    f0_expect(OFS_CFG1, EXP_CFG1, "CFG1");
    f0_expect(OFS_CFG2, EXP_CFG2, "CFG2");
    f0_expect(OFS_SINKB, EXP_SINKB, "SINK_BYTES");
    f0_expect(OFS_IRQ_ST, 32'h0, "IRQ_STATUS after reset");
    f0_expect(OFS_ERR_ST, 32'h0, "ERR_STATUS after reset");
    f0_expect(OFS_BR_TO, 32'd1024, "BRIDGE_TIMEOUT after reset");
    // Writes to read-only registers are not errors and change nothing.
    expect_write_ok(0, OFS_ID, 32'h0, 4'hF, "write to ID");
    expect_write_ok(0, OFS_CFG0, 32'hFFFF_FFFF, 4'hF, "write to CFG0");
    f0_expect(OFS_ID, EXP_ID, "ID after write");
    f0_expect(OFS_CFG0, EXP_CFG0, "CFG0 after write");
    $display("frame 0 read-back done (%0d checks)", n_checks);

    // 2. PSTRB partial writes.
    expect_write_ok(0, OFS_BR_TO, 32'hFFFF_FF55, 4'b0001, "BRIDGE_TIMEOUT byte 0");
    model_br_to = 16'h0455;
    f0_expect(OFS_BR_TO, 32'(model_br_to), "BRIDGE_TIMEOUT after byte-0 write");
    expect_write_ok(0, OFS_BR_TO, 32'hFFFF_12FF, 4'b0010, "BRIDGE_TIMEOUT byte 1");
    model_br_to = 16'h1255;
    f0_expect(OFS_BR_TO, 32'(model_br_to), "BRIDGE_TIMEOUT after byte-1 write");
    expect_write_ok(0, OFS_BR_TO, 32'h0000_0000, 4'b0000, "BRIDGE_TIMEOUT no strobes");
    f0_expect(OFS_BR_TO, 32'(model_br_to), "BRIDGE_TIMEOUT after a write without strobes");
    expect_write_ok(0, OFS_BR_TO, 32'h0000_0000, 4'b1100, "BRIDGE_TIMEOUT upper bytes");
    f0_expect(OFS_BR_TO, 32'(model_br_to), "BRIDGE_TIMEOUT after an upper-byte write");
    expect_write_ok(0, OFS_IRQ_EN, 32'hFFFF_FF05, 4'b0001, "IRQ_ENABLE byte 0");
    model_irq_en = 3'b101;
    f0_expect(OFS_IRQ_EN, 32'(model_irq_en), "IRQ_ENABLE after byte-0 write");
    expect_write_ok(0, OFS_IRQ_EN, 32'h0000_0000, 4'b1110, "IRQ_ENABLE bytes 1-3");
    f0_expect(OFS_IRQ_EN, 32'(model_irq_en), "IRQ_ENABLE after a write to bytes 1-3");
    expect_write_ok(0, OFS_IRQ_EN, 32'h0000_0007, 4'b1111, "IRQ_ENABLE all");
    model_irq_en = 3'b111;
    f0_expect(OFS_IRQ_EN, 32'(model_irq_en), "IRQ_ENABLE after a full write");
    $display("PSTRB partial writes done (%0d checks)", n_checks);

    // 3. Interrupts: status set by events, W1C, enable gating of the lines.
    if (irq_trigger || irq_sink || irq_error) fail("an interrupt line is high before events");
    pulse_event(evt_trigger, 1);
    f0_expect(OFS_IRQ_ST, 32'h1, "IRQ_STATUS after a trigger event");
    if (!irq_trigger) fail("irq_trigger_o low with status and enable set");
    if (irq_sink || irq_error) fail("wrong interrupt line high after a trigger event");
    expect_write_ok(0, OFS_IRQ_EN, 32'h6, 4'hF, "IRQ_ENABLE trigger off");
    repeat (3) @(negedge clk);
    if (irq_trigger) fail("irq_trigger_o high with its enable clear");
    f0_expect(OFS_IRQ_ST, 32'h1, "IRQ_STATUS kept while disabled");
    expect_write_ok(0, OFS_IRQ_EN, 32'h7, 4'hF, "IRQ_ENABLE trigger on");
    repeat (3) @(negedge clk);
    if (!irq_trigger) fail("irq_trigger_o low after enabling a set status");
    expect_write_ok(0, OFS_IRQ_ST, 32'h0, 4'hF, "IRQ_STATUS write 0");
    f0_expect(OFS_IRQ_ST, 32'h1, "IRQ_STATUS after writing 0");
    expect_write_ok(0, OFS_IRQ_ST, 32'h1, 4'hF, "IRQ_STATUS W1C trigger");
    f0_expect(OFS_IRQ_ST, 32'h0, "IRQ_STATUS after W1C");
    repeat (3) @(negedge clk);
    if (irq_trigger) fail("irq_trigger_o high after W1C");
    // Sink event as a level held across a W1C: the status stays set while the event is high.
    @(negedge clk);
    evt_sink = 1'b1;
    repeat (3) @(negedge clk);
    expect_write_ok(0, OFS_IRQ_ST, 32'h2, 4'hF, "IRQ_STATUS W1C sink while event high");
    f0_expect(OFS_IRQ_ST, 32'h2, "IRQ_STATUS with the sink event high");
    if (!irq_sink) fail("irq_sink_o low with status and enable set");
    @(negedge clk);
    evt_sink = 1'b0;
    repeat (3) @(negedge clk);
    expect_write_ok(0, OFS_IRQ_ST, 32'h2, 4'b0001, "IRQ_STATUS W1C sink");
    f0_expect(OFS_IRQ_ST, 32'h0, "IRQ_STATUS after sink W1C");
    // W1C needs its strobe: a write of 1s to byte 0 with only strobe 1 clears nothing.
    pulse_event(evt_trigger, 2);
    expect_write_ok(0, OFS_IRQ_ST, 32'h0000_00FF, 4'b0010, "IRQ_STATUS W1C without strobe");
    f0_expect(OFS_IRQ_ST, 32'h1, "IRQ_STATUS after W1C without its strobe");
    expect_write_ok(0, OFS_IRQ_ST, 32'h1, 4'b0001, "IRQ_STATUS W1C trigger");
    // Error sources: each sets its ERR_STATUS bit and IRQ_STATUS[2].
    begin
      automatic logic [2:0] bits = 3'b000;
      pulse_event(err_msink, 1);
      bits[1] = 1'b1;
      f0_expect(OFS_ERR_ST, 32'(bits), "ERR_STATUS after a memory-sink error");
      f0_expect(OFS_IRQ_ST, 32'h4, "IRQ_STATUS after a memory-sink error");
      if (!irq_error) fail("irq_error_o low after an error");
      pulse_event(err_tap, 1);
      bits[2] = 1'b1;
      f0_expect(OFS_ERR_ST, 32'(bits), "ERR_STATUS after a tap error");
      pulse_event(err_bridge_tb, 1);
      bits[0] = 1'b1;
      f0_expect(OFS_ERR_ST, 32'(bits), "ERR_STATUS after a bridge error input");
      // IRQ_STATUS[2] follows any set ERR_STATUS bit.
      expect_write_ok(0, OFS_IRQ_ST, 32'h4, 4'hF, "IRQ_STATUS W1C error, ERR bits set");
      f0_expect(OFS_IRQ_ST, 32'h4, "IRQ_STATUS[2] with ERR_STATUS bits set");
      expect_write_ok(0, OFS_ERR_ST, 32'h2, 4'hF, "ERR_STATUS W1C bit 1");
      bits[1] = 1'b0;
      f0_expect(OFS_ERR_ST, 32'(bits), "ERR_STATUS after W1C of bit 1");
      expect_write_ok(0, OFS_ERR_ST, 32'h5, 4'hF, "ERR_STATUS W1C bits 0 and 2");
      f0_expect(OFS_ERR_ST, 32'h0, "ERR_STATUS after W1C");
      expect_write_ok(0, OFS_IRQ_ST, 32'h4, 4'hF, "IRQ_STATUS W1C error");
      f0_expect(OFS_IRQ_ST, 32'h0, "IRQ_STATUS after error W1C");
      repeat (3) @(negedge clk);
      if (irq_error) fail("irq_error_o high after W1C");
      // Error line gated by its enable.
      expect_write_ok(0, OFS_IRQ_EN, 32'h3, 4'hF, "IRQ_ENABLE error off");
      pulse_event(err_tap, 1);
      if (irq_error) fail("irq_error_o high with its enable clear");
      expect_write_ok(0, OFS_ERR_ST, 32'h7, 4'hF, "ERR_STATUS W1C all");
      expect_write_ok(0, OFS_IRQ_ST, 32'h7, 4'hF, "IRQ_STATUS W1C all");
      f0_expect(OFS_IRQ_ST, 32'h0, "IRQ_STATUS clear");
      expect_write_ok(0, OFS_IRQ_EN, 32'h7, 4'hF, "IRQ_ENABLE all");
    end
    $display("interrupt checks done (%0d checks)", n_checks);

    // 4. Unmapped offsets of frame 0 and of a dummy frame; absent frames.
    begin
      automatic logic [11:0] bad_ofs[6] = '{12'h018, 12'h01C, 12'h030, 12'h034, 12'h100, 12'hFFC};
      foreach (bad_ofs[k]) begin
        expect_error(1'b0, 0, bad_ofs[k], "frame 0 unmapped offset");
        expect_error(1'b1, 0, bad_ofs[k], "frame 0 unmapped offset");
      end
      f0_expect(OFS_IRQ_EN, 32'(model_irq_en), "IRQ_ENABLE after failed writes");
      f0_expect(OFS_BR_TO, 32'(model_br_to), "BRIDGE_TIMEOUT after failed writes");
      expect_error(1'b0, 2, 12'(NREGS * 4), "dummy frame unmapped offset");
    end
    for (int f = 0; f < 32; f++) begin
      if (!FRAME_PRESENT[f]) begin
        expect_error(1'b0, f, 12'($urandom_range(0, 1023) * 4), "absent frame");
        expect_error(1'b1, f, 12'($urandom_range(0, 1023) * 4), "absent frame");
      end
    end
    $display("unmapped frame and offset checks done (%0d checks)", n_checks);

    // 5. Direct dummy frames and the bridged frame, random accesses, three clock ratios,
    //    with the debug-access host competing at the arbiter.
    dap_run = 1'b1;
    for (int ph = 0; ph < 3; ph++) begin
      // Destination half period 0.6 to 6 ns: the ratio to the 2.5 ns system clock spans
      // about 0.5 to 5 in both directions.
      @(negedge dst_clk);
      dst_run  = 1'b0;
      dst_half = $urandom_range(600, 6000);
      dst_run  = 1'b1;
      $display("phase %0d: destination period %0d ps", ph, 2 * dst_half);
      for (int k = 0; k < N_RANDOM; k++) begin
        automatic int unsigned pick = $urandom_range(0, 3);
        automatic int unsigned f;
        if (pick == 0) f = FRM_BRIDGED;
        else if (pick == 1) f = 2 + $urandom_range(0, 1);
        else if (pick == 2) f = 16 + $urandom_range(0, NUM_CORES - 1);
        else f = FRM_BRIDGED;
        random_dev_access(f);
      end
      // A bridged access's length at this ratio, for the report.
      m.access(1'b0, addr_of(FRM_BRIDGED, 12'h0), '0, '0, rd, err, cyc);
      if (err || rd !== model_dev[FRM_BRIDGED][0]) fail("bridged read-back");
      $display("phase %0d: a bridged read took %0d system cycles", ph, cyc);
    end
    dap_run = 1'b0;
    repeat (20) @(negedge clk);
    if (u_dap.n_done < 50) fail($sformatf("debug-access host did only %0d accesses", u_dap.n_done));
    $display("debug-access host: %0d accesses", u_dap.n_done);
    if (timeout_pulses != 0) fail("bridge timed out with the destination clock running");
    f0_expect(OFS_ERR_ST, 32'h0, "ERR_STATUS after bridged traffic");
    $display("random frame accesses done (%0d checks)", n_checks);

    // 6. Destination clock stopped: PSLVERR within BRIDGE_TIMEOUT + margin, ERR_STATUS[0],
    //    later accesses fail cleanly, recovery after the clock restarts.
    set_bridge_timeout(16'($urandom_range(16, 200)));
    @(negedge dst_clk);
    dst_run = 1'b0;
    expect_timeout_error(1'b0, 3, "read, clock stopped");
    f0_expect(OFS_ERR_ST, 32'h1, "ERR_STATUS[0] after a bridge time-out");
    f0_expect(OFS_IRQ_ST, 32'h4, "IRQ_STATUS[2] after a bridge time-out");
    if (!irq_error) fail("irq_error_o low after a bridge time-out");
    expect_timeout_error(1'b0, 4, "second read, clock stopped");
    expect_timeout_error(1'b0, 5, "third read, clock stopped");
    // The register path stays usable for other frames.
    f0_expect(OFS_ID, EXP_ID, "ID with the bridged domain stopped");
    random_dev_access(2);
    repeat (500) @(negedge clk);
    expect_timeout_error(1'b0, 6, "read after a long stop");
    // Restart at a new ratio; the stale access completes inside the crossing and is dropped.
    // BRIDGE_TIMEOUT goes back to its reset value first: at the slowest destination clock a
    // bridged access takes about 80 system cycles, more than the short bound above.
    set_bridge_timeout(16'd1024);
    dst_half = $urandom_range(600, 6000);
    dst_run  = 1'b1;
    repeat (40) @(negedge dst_clk);
    repeat (10) @(negedge clk);
    for (int k = 0; k < 40; k++) random_dev_access(FRM_BRIDGED);
    for (int i = 0; i < NREGS; i++) begin
      expect_read(FRM_BRIDGED, 12'(i * 4), model_dev[FRM_BRIDGED][i], "bridged after restart");
    end
    expect_write_ok(0, OFS_ERR_ST, 32'h1, 4'hF, "ERR_STATUS W1C bridge");
    expect_write_ok(0, OFS_IRQ_ST, 32'h4, 4'hF, "IRQ_STATUS W1C error");
    f0_expect(OFS_ERR_ST, 32'h0, "ERR_STATUS cleared");
    $display("stopped-clock checks done (%0d checks, %0d time-out pulses)", n_checks,
             timeout_pulses);

    // 7. Destination held in reset: accesses fail within the bound, then work again.
    set_bridge_timeout(16'($urandom_range(16, 200)));
    @(negedge dst_clk);
    dst_hold_rst = 1'b1;
    repeat (4) @(negedge dst_clk);
    expect_timeout_error(1'b0, 7, "read, destination in reset");
    set_bridge_timeout(16'd1024);
    dst_hold_rst = 1'b0;
    for (int i = 0; i < NREGS; i++) model_dev[FRM_BRIDGED][i] = {16'hB001, 16'(i)};
    repeat (40) @(negedge dst_clk);
    repeat (10) @(negedge clk);
    for (int k = 0; k < 40; k++) random_dev_access(FRM_BRIDGED);
    expect_write_ok(0, OFS_ERR_ST, 32'h1, 4'hF, "ERR_STATUS W1C bridge");
    expect_write_ok(0, OFS_IRQ_ST, 32'h4, 4'hF, "IRQ_STATUS W1C error");
    $display("destination-reset checks done (%0d checks)", n_checks);

    // 8. A write that fails changes nothing (doc/registers.rst, "Errors"), also a bridged
    //    write that timed out with the destination clock stopped.
    begin
      int unsigned writes_before;
      logic [31:0] dev_before [NREGS];
      for (int i = 0; i < NREGS; i++) dev_before[i] = model_dev[FRM_BRIDGED][i];
      writes_before = u_dev_bridged.writes_done;
      set_bridge_timeout(16'($urandom_range(16, 200)));
      @(negedge dst_clk);
      dst_run = 1'b0;
      expect_timeout_error(1'b1, 9, "write, clock stopped");
      expect_timeout_error(1'b1, 10, "second write, clock stopped");
      set_bridge_timeout(16'd1024);
      dst_run = 1'b1;
      repeat (40) @(negedge dst_clk);
      repeat (10) @(negedge clk);
      for (int i = 0; i < NREGS; i++) begin
        m.read(addr_of(FRM_BRIDGED, 12'(i * 4)), rd, err);
        if (err) fail("bridged read after the failed writes");
        if (rd !== dev_before[i]) begin
          fail($sformatf(
               {
                 "bridged register %0d is %h after a write that failed with ",
                 "PSLVERR (expected %h unchanged; %0d writes carried out)"
               },
               i,
               rd,
               dev_before[i],
               u_dev_bridged.writes_done - writes_before
               ));
        end
      end
    end

    // 9. Destination clock stopped at a random point of a bridged access. The access ends
    //    within BRIDGE_TIMEOUT + margin, OK or PSLVERR; after the restart every register
    //    reads either its old value or, for a write, the new one. A write reported PSLVERR
    //    whose value is found afterwards is counted and reported (the bridge documents that
    //    a request already seen by the frame cannot be cancelled).
    set_bridge_timeout(16'($urandom_range(150, 300)));
    begin
      automatic int unsigned late_writes = 0;
      automatic int unsigned failed = 0;
      for (int k = 0; k < 40; k++) begin
        automatic int unsigned idx = $urandom_range(0, NREGS - 1);
        automatic bit          we = 1'($urandom_range(0, 1));
        automatic logic [31:0] d = $urandom();
        automatic logic [3:0]  st = 4'($urandom_range(1, 15));
        automatic logic [31:0] newv = merge(model_dev[FRM_BRIDGED][idx], d, st);
        fork
          begin
            m.access(we, addr_of(FRM_BRIDGED, 12'(idx * 4)), d, st, rd, err, cyc);
          end
          begin
            repeat ($urandom_range(0, 40)) @(negedge clk);
            dst_run = 1'b0;
          end
        join
        n_checks++;
        if (cyc > 32'(model_br_to) + MARGIN) begin
          fail($sformatf(
               "mid-access stop: access took %0d cycles, BRIDGE_TIMEOUT %0d", cyc, model_br_to));
        end
        if (!err && !we && rd !== model_dev[FRM_BRIDGED][idx]) begin
          fail($sformatf("mid-access stop: read %h, expected %h", rd, model_dev[FRM_BRIDGED][idx]));
        end
        if (err) failed++;
        repeat ($urandom_range(0, 50)) @(negedge clk);
        dst_half = $urandom_range(600, 6000);
        dst_run  = 1'b1;
        repeat (30) @(negedge dst_clk);
        repeat (10) @(negedge clk);
        if (we && !err) model_dev[FRM_BRIDGED][idx] = newv;
        m.read(addr_of(FRM_BRIDGED, 12'(idx * 4)), rd, err);
        if (err) fail("mid-access stop: read after the restart failed");
        if (rd !== model_dev[FRM_BRIDGED][idx]) begin
          if (we && rd === newv) begin
            late_writes++;
            model_dev[FRM_BRIDGED][idx] = newv;
          end else begin
            fail($sformatf(
                 "mid-access stop: register %0d is %h, expected %h",
                 idx,
                 rd,
                 model_dev[FRM_BRIDGED][idx]
                 ));
          end
        end
      end
      $display("mid-access stops: %0d of 40 accesses failed, %0d failed writes took effect",
               failed, late_writes);
    end
    set_bridge_timeout(16'd1024);
    expect_write_ok(0, OFS_ERR_ST, 32'h1, 4'hF, "ERR_STATUS W1C bridge");
    expect_write_ok(0, OFS_IRQ_ST, 32'h4, 4'hF, "IRQ_STATUS W1C error");
    for (int i = 0; i < NREGS; i++) begin
      expect_read(FRM_BRIDGED, 12'(i * 4), model_dev[FRM_BRIDGED][i], "bridged at the end");
    end

    $display("%0d checks, %0d APB accesses, %0d bridge time-out pulses", n_checks, m.n_access,
             timeout_pulses);
    $display("TEST PASSED");
    $finish;
  end

endmodule
