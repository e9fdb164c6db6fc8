// tb_dts: top-level testbench of idl_dts (instruction-trace path end to end).
// Clocks: core i at 450 MHz, each with its own phase and a slightly different period
// (asynchronous to each other), system and trace at 400 MHz (trace 2506 ps by default;
// +CLK_EQUAL=1 gives trace the system period with a phase that drifts by 1 ps every eight
// cycles), the trace port clock at 200 MHz (the release-2 ports held at their release-1
// values). One idl_retire_if per core onto the flat rt_* ports, apb_if onto apb_*, AXI
// taps idle unless a test drives them, the memory-sink master answered by axi_mem_agent (a
// memory with programmable stalls, latency and errors; a read request fails the test) and
// checked by idl_m_axi_chk on its ports, jtag_if onto jtag_* driven by jtag_bfm (TRST* low at
// power-up until the first reset ends, then TCK free-running at 50 MHz in Test-Logic-Reset
// unless a test drives it; +TCK_PERIOD_PS=<n> sets its period). An
// itrace_tap_if per core shows the environment the encoder's timestamp input and message link
// inside the DUT (timing for the reference model).
// +CORE_HALF_PS=<n> sets core 0's half period (the others keep their offsets from it) and
// +SYS_HALF_PS=<n> the system clock's (default 1111 and 1250). One rc_if per core carries the
// run-control pins to a core model (rc_core_model, env.rc[i]), which holds the core's
// retire_bfm while the core is halted.
// Q-Channels: an SoC power-controller model (qch_ctrl_model, env.qcore[i], env.qsys) per core
// domain and for the subsystem, on the free-running clock of its domain, with the Q-Channel
// rules (qch_rules_chk) on its pins; a model may stop its domain's input clocks after an
// accept (core_clk[i]; sys_clk and trace_clk), through a clock gate here. A clock monitor
// (clk_mon, env.cmon) counts the edges of the root clocks and of the block's gated clocks.
// The SoC's authentication ports (debug enables, strap, key, random-number port) are on
// auth_soc (auth_soc_if), at the first-release values unless a test drives them.
// +TEST=<name> selects the test (dv/tests), +SEED=<n> its stimulus seed, +WATCHDOG=<n> the
// system-cycle limit. Prints TEST PASSED as the last line before $finish.

module tb_dts #(
  parameter int unsigned NUM_CORES       = 4,      // cores traced
  parameter int unsigned RETIRE_WIDTH    = 2,      // retirement slots per core
  parameter int unsigned NUM_TAPS        = 4,      // AXI taps
  parameter int unsigned MAX_OUTSTANDING = 16,     // tracked transactions per tap
  parameter int unsigned DICT_ENTRIES    = 16,     // dictionary entries
  parameter int unsigned FUNNEL_W        = 64,     // funnel word width
  parameter int unsigned SINK_BYTES      = 32768,  // on-chip sink size
  parameter int unsigned HIST_BINS       = 16,     // latency histogram bins
  parameter int unsigned TP_MAX_W        = 16,     // trace port data pins
  parameter int unsigned DTRACE          = 1,      // data-address trace
  parameter int unsigned TS_LINK         = 1,      // cross-die timestamp link
  parameter int unsigned AUTH            = 1       // authenticated debug unlock
);
  import idl_pkg::*;

  localparam int unsigned NC = NUM_CORES;
  localparam int unsigned RW = RETIRE_WIDTH;
  localparam int unsigned NT = NUM_TAPS;
  // Core clock half periods (ps) and start phases: 450 MHz within +-0.4 %.
  localparam int unsigned CORE_HALF[4] = '{1111, 1109, 1113, 1115};
  localparam int unsigned CORE_PHASE[4] = '{0, 317, 731, 1039};
  localparam int unsigned SYS_HALF = 1250;
  localparam int unsigned TRACE_HALF = 1253;
  localparam int unsigned TCK_HALF = 10000;
  localparam int unsigned TP_HALF = 2500;  // trace port clock, 200 MHz
  // Device key of the debug unlock: a fixed test value with four distinct nonzero words.
  localparam logic [AUTH_KEY_W-1:0] AUTH_KEY = 128'h0F1E_2D3C_4B5A_6978_8796_A5B4_C3D2_E1F0;
  localparam logic [31:0] JTAG_IDCODE = 32'h11D7_5001;  // default of doc/jtag.rst, IDCODE

  // ---------------------------------------------------------------------------------------
  // Clocks and reset
  // ---------------------------------------------------------------------------------------
  logic [NC-1:0] core_clk;       // core clocks into the DUT (after the SoC's clock gate)
  logic          sys_clk;        // system clock into the DUT (after the SoC's clock gate)
  logic          trace_clk;      // trace clock into the DUT (after the SoC's clock gate)
  logic [NC-1:0] core_clk_src;   // free-running sources of the clocks above
  logic          sys_clk_src;
  logic          trace_clk_src;

  for (genvar i = 0; i < NC; i++) begin : g_core_clk
    initial begin
      int unsigned half;
      if (!$value$plusargs("CORE_HALF_PS=%d", half)) half = CORE_HALF[0];
      half = half + CORE_HALF[i] - CORE_HALF[0];
      core_clk_src[i] = 1'b0;
      #(CORE_PHASE[i]);
      forever #(half) core_clk_src[i] = ~core_clk_src[i];
    end
  end

  initial begin
    int unsigned half;
    if (!$value$plusargs("SYS_HALF_PS=%d", half)) half = SYS_HALF;
    sys_clk_src = 1'b0;
    #(100);
    forever #(half) sys_clk_src = ~sys_clk_src;
  end

  initial begin
    int unsigned equal;
    int unsigned n;
    if (!$value$plusargs("CLK_EQUAL=%d", equal)) equal = 0;
    trace_clk_src = 1'b0;
    #(613);
    n = 0;
    forever begin
      if (equal != 0) begin
        // Same period as sys_clk; one extra ps every eighth cycle makes the phase drift.
        #(SYS_HALF) trace_clk_src = 1'b1;
        #(SYS_HALF + ((n % 8 == 0) ? 1 : 0)) trace_clk_src = 1'b0;
      end else begin
        #(TRACE_HALF) trace_clk_src = 1'b1;
        #(TRACE_HALF) trace_clk_src = 1'b0;
      end
      n++;
    end
  end

  // Trace port clock: free running, asynchronous to every other clock. A tport test may
  // stop it (tpclk.hold 1, dv/tb/tport_clk_if.sv): it then stays low from the end of its
  // current high phase until hold falls, and runs on again on the same phase grid.
  logic tp_clk;
  tport_clk_if tpclk ();

  initial begin
    tpclk.hold = 1'b0;
    tp_clk = 1'b0;
    #(421);
    forever begin
      #(TP_HALF);
      if (tp_clk || tpclk.hold !== 1'b1) tp_clk = ~tp_clk;
    end
  end
`ifndef IDL_NETLIST
  assign tpclk.rgclk = dut.u_sys_dom.u_ctrl_dom.u_pwr.u_tp.u_cg_tp.clk_o;
  assign tpclk.gclk  = dut.u_sys_dom.u_ctrl_dom.u_pwr.u_cg_tport.u_cg.clk_o;
`else
  assign tpclk.rgclk = 1'b0;
  assign tpclk.gclk  = 1'b0;
`endif

  // The port's pins into the capture agent (tport_capture, dv/agents), 16 pins wide with the
  // pins at and above TP_MAX_W at 0. has_words: the replicator's port output offered a word
  // at every trace edge since the previous port cycle (sampled by the agent at the falling
  // edge of tp_clk; the tport tests' "the funnel has words for the port"), a bench hook on
  // the replicator's port output inside the DUT.
  logic [TP_MAX_W-1:0] tp_data_rise;
  logic [TP_MAX_W-1:0] tp_data_fall;
  logic                tp_ctl_rise;
  logic                tp_ctl_fall;
  logic                tp_clk_en;
  int unsigned         tp_gaps;       // trace edges without a word offered to the port
  int unsigned         tp_gaps_seen;  // tp_gaps at the previous port sample
  tport_if tpif (.clk(tp_clk));
  tport_capture tport_cap;
  assign tpif.data_rise = 16'(tp_data_rise);
  assign tpif.data_fall = 16'(tp_data_fall);
  assign tpif.ctl_rise  = tp_ctl_rise;
  assign tpif.ctl_fall  = tp_ctl_fall;
  assign tpif.clk_en    = tp_clk_en;
  initial begin
    tp_gaps = 0;
    tp_gaps_seen = 0;
  end
`ifndef IDL_NETLIST
  always @(posedge trace_clk) begin
    if (dut.u_trace_dom.tport_tx.valid[0] !== 1'b1) tp_gaps <= tp_gaps + 1;
  end
`endif
  // The netlist has no RTL name for the port's word input: tp_gaps stays 0 and has_words
  // high (no netlist run checks the trace port).
  always @(negedge tp_clk) begin
    tpif.has_words <= (tp_gaps == tp_gaps_seen);
    tp_gaps_seen <= tp_gaps;
  end
  initial begin
    tport_cap = new(tpif);
    tport_cap.run();
  end

  tb_ctrl_if ctl (
    .sys_clk  (sys_clk),
    .trace_clk(trace_clk)
  );

  // Reset is asserted with an edge just after time 0, so asynchronous resets act before
  // any clock edge whatever the random initial state.
  initial begin
    ctl.rst_n = 1'b1;
    ctl.sys_cycles = 0;
    ctl.trace_cycles = 0;
    ctl.trace_gcycles = 0;
    #1;
    ctl.rst_n = 1'b0;
  end

  always @(posedge sys_clk_src) ctl.sys_cycles <= ctl.sys_cycles + 1;
  always @(posedge trace_clk) ctl.trace_cycles <= ctl.rst_n ? ctl.trace_cycles + 1 : 0;
  // The time base's clock (doc/pwr.rst, Subsystem quiesce, Timestamp: the generator counts
  // the trace clock after the subsystem's root gate, which stops it while the subsystem is
  // stopped), counted like trace_cycles: the reference of the PKT_RUNCTL windows.
`ifndef IDL_NETLIST
  always @(posedge dut.trace_gclk) ctl.trace_gcycles <= ctl.rst_n ? ctl.trace_gcycles + 1 : 0;
`else
  // The netlist's gated trace clock has no RTL name: the ungated clock is counted, the same
  // count while the subsystem is not stopped (no netlist run stops it).
  always @(posedge trace_clk) ctl.trace_gcycles <= ctl.rst_n ? ctl.trace_gcycles + 1 : 0;
`endif

  // Watchdog: a hung test fails.
  longint watchdog_limit;
  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 2_000_000;
  end
  always @(posedge sys_clk_src) begin
    if (ctl.sys_cycles > watchdog_limit) begin
      $display("TEST FAILED: watchdog: %0d system cycles", ctl.sys_cycles);
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------------------
  apb_if apb (
    .pclk   (sys_clk),
    .presetn(ctl.rst_n)
  );

  jtag_if jif ();

  logic [NC-1:0][RW-1:0]              rt_valid;
  logic [NC-1:0][RW-1:0][PC_W-1:0]    rt_pc;
  logic [NC-1:0][RW-1:0][2:0]         rt_itype;
  logic [NC-1:0][RW-1:0][PRIV_W-1:0]  rt_priv;
  logic [NC-1:0][RW-1:0][CAUSE_W-1:0] rt_cause;
  logic [NC-1:0]                      rc_halt_req;    // run-control pins of core i
  logic [NC-1:0]                      rc_resume_req;
  logic [NC-1:0]                      rc_step;
  logic [NC-1:0]                      rc_halted;
  logic [NC-1:0]                      rc_running;

  for (genvar i = 0; i < NC; i++) begin : g_core
    idl_retire_if #(.RETIRE_WIDTH(RW)) rif ();
    clk_if cif (.clk(core_clk[i]));
    itrace_tap_if tap ();
    rc_if rcif (
      .clk  (core_clk[i]),
      .rst_n(ctl.rst_n)
    );
    assign rcif.halt_req   = rc_halt_req[i];
    assign rcif.resume_req = rc_resume_req[i];
    assign rcif.step       = rc_step[i];
    assign rc_halted[i]    = rcif.halted;
    assign rc_running[i]   = rcif.running;
    for (genvar k = 0; k < RW; k++) begin : g_slot
      assign rt_valid[i][k] = rif.valid[k];
      assign rt_pc[i][k]    = rif.pc[k];
      assign rt_itype[i][k] = rif.itype[k];
      assign rt_priv[i][k]  = rif.priv[k];
      assign rt_cause[i][k] = rif.cause[k];
    end
  end

  // The netlist (IDL_NETLIST, make netlist-sim) has no unit interfaces to tap: its runs
  // give +NO_TAP, and the environment checks the captures without the tapped messages.
`ifndef IDL_NETLIST
  // Taps on the unit interfaces inside each core's trace path (idl_core_trace): the encoder's
  // timestamp input and its message link to the packetizer (see itrace_tap_if).
  for (genvar i = 0; i < NC; i++) begin : g_tap
    assign g_core[i].tap.ts          = dut.g_core[i].u_core_dom.u_core_trace.ts;
    assign g_core[i].tap.msg_valid   = dut.g_core[i].u_core_dom.u_core_trace.msg.valid;
    assign g_core[i].tap.msg_ready   = dut.g_core[i].u_core_dom.u_core_trace.msg.ready;
    assign g_core[i].tap.msg_mtype   = dut.g_core[i].u_core_dom.u_core_trace.msg.mtype;
    assign g_core[i].tap.msg_nbytes  = dut.g_core[i].u_core_dom.u_core_trace.msg.nbytes;
    assign g_core[i].tap.msg_payload = dut.g_core[i].u_core_dom.u_core_trace.msg.payload;
    assign g_core[i].tap.msg_ts      = dut.g_core[i].u_core_dom.u_core_trace.msg.ts;
    assign g_core[i].tap.msg_flush   = dut.g_core[i].u_core_dom.u_core_trace.msg.flush;
  end
`endif

  // ---------------------------------------------------------------------------------------
  // AXI taps: one idl_axi_if per tap, flattened onto the tap_* ports. Held idle here from
  // time 0; a test drives them through the environment's tap agents.
  // ---------------------------------------------------------------------------------------
  idl_axi_if tap_bus[NT] ();
  logic [NT-1:0] tap_awvalid;
  logic [NT-1:0] tap_awready;
  logic [NT-1:0][AXI_ID_W-1:0] tap_awid;
  logic [NT-1:0][AXI_ADDR_W-1:0] tap_awaddr;
  logic [NT-1:0][7:0] tap_awlen;
  logic [NT-1:0][2:0] tap_awsize;
  logic [NT-1:0][1:0] tap_awburst;
  logic [NT-1:0] tap_awlock;
  logic [NT-1:0][3:0] tap_awcache;
  logic [NT-1:0][2:0] tap_awprot;
  logic [NT-1:0][3:0] tap_awqos;
  logic [NT-1:0] tap_wvalid;
  logic [NT-1:0] tap_wready;
  logic [NT-1:0][AXI_DATA_W-1:0] tap_wdata;
  logic [NT-1:0][AXI_STRB_W-1:0] tap_wstrb;
  logic [NT-1:0] tap_wlast;
  logic [NT-1:0] tap_bvalid;
  logic [NT-1:0] tap_bready;
  logic [NT-1:0][AXI_ID_W-1:0] tap_bid;
  logic [NT-1:0][1:0] tap_bresp;
  logic [NT-1:0] tap_arvalid;
  logic [NT-1:0] tap_arready;
  logic [NT-1:0][AXI_ID_W-1:0] tap_arid;
  logic [NT-1:0][AXI_ADDR_W-1:0] tap_araddr;
  logic [NT-1:0][7:0] tap_arlen;
  logic [NT-1:0][2:0] tap_arsize;
  logic [NT-1:0][1:0] tap_arburst;
  logic [NT-1:0] tap_arlock;
  logic [NT-1:0][3:0] tap_arcache;
  logic [NT-1:0][2:0] tap_arprot;
  logic [NT-1:0][3:0] tap_arqos;
  logic [NT-1:0] tap_rvalid;
  logic [NT-1:0] tap_rready;
  logic [NT-1:0][AXI_ID_W-1:0] tap_rid;
  logic [NT-1:0][AXI_DATA_W-1:0] tap_rdata;
  logic [NT-1:0][1:0] tap_rresp;
  logic [NT-1:0] tap_rlast;

  for (genvar j = 0; j < NT; j++) begin : g_tap_bus
    assign tap_awvalid[j] = tap_bus[j].awvalid;
    assign tap_awready[j] = tap_bus[j].awready;
    assign tap_awid[j] = tap_bus[j].awid;
    assign tap_awaddr[j] = tap_bus[j].awaddr;
    assign tap_awlen[j] = tap_bus[j].awlen;
    assign tap_awsize[j] = tap_bus[j].awsize;
    assign tap_awburst[j] = tap_bus[j].awburst;
    assign tap_awlock[j] = tap_bus[j].awlock;
    assign tap_awcache[j] = tap_bus[j].awcache;
    assign tap_awprot[j] = tap_bus[j].awprot;
    assign tap_awqos[j] = tap_bus[j].awqos;
    assign tap_wvalid[j] = tap_bus[j].wvalid;
    assign tap_wready[j] = tap_bus[j].wready;
    assign tap_wdata[j] = tap_bus[j].wdata;
    assign tap_wstrb[j] = tap_bus[j].wstrb;
    assign tap_wlast[j] = tap_bus[j].wlast;
    assign tap_bvalid[j] = tap_bus[j].bvalid;
    assign tap_bready[j] = tap_bus[j].bready;
    assign tap_bid[j] = tap_bus[j].bid;
    assign tap_bresp[j] = tap_bus[j].bresp;
    assign tap_arvalid[j] = tap_bus[j].arvalid;
    assign tap_arready[j] = tap_bus[j].arready;
    assign tap_arid[j] = tap_bus[j].arid;
    assign tap_araddr[j] = tap_bus[j].araddr;
    assign tap_arlen[j] = tap_bus[j].arlen;
    assign tap_arsize[j] = tap_bus[j].arsize;
    assign tap_arburst[j] = tap_bus[j].arburst;
    assign tap_arlock[j] = tap_bus[j].arlock;
    assign tap_arcache[j] = tap_bus[j].arcache;
    assign tap_arprot[j] = tap_bus[j].arprot;
    assign tap_arqos[j] = tap_bus[j].arqos;
    assign tap_rvalid[j] = tap_bus[j].rvalid;
    assign tap_rready[j] = tap_bus[j].rready;
    assign tap_rid[j] = tap_bus[j].rid;
    assign tap_rdata[j] = tap_bus[j].rdata;
    assign tap_rresp[j] = tap_bus[j].rresp;
    assign tap_rlast[j] = tap_bus[j].rlast;
    initial begin
      tap_bus[j].awvalid = 1'b0;
      tap_bus[j].awready = 1'b0;
      tap_bus[j].wvalid  = 1'b0;
      tap_bus[j].wready  = 1'b0;
      tap_bus[j].bvalid  = 1'b0;
      tap_bus[j].bready  = 1'b0;
      tap_bus[j].arvalid = 1'b0;
      tap_bus[j].arready = 1'b0;
      tap_bus[j].rvalid  = 1'b0;
      tap_bus[j].rready  = 1'b0;
      {tap_bus[j].awid, tap_bus[j].awaddr, tap_bus[j].awlen, tap_bus[j].awsize} = '0;
      {tap_bus[j].awburst, tap_bus[j].awlock, tap_bus[j].awcache, tap_bus[j].awprot} = '0;
      tap_bus[j].awqos = '0;
      {tap_bus[j].wdata, tap_bus[j].wstrb, tap_bus[j].wlast} = '0;
      {tap_bus[j].bid, tap_bus[j].bresp} = '0;
      {tap_bus[j].arid, tap_bus[j].araddr, tap_bus[j].arlen, tap_bus[j].arsize} = '0;
      {tap_bus[j].arburst, tap_bus[j].arlock, tap_bus[j].arcache, tap_bus[j].arprot} = '0;
      tap_bus[j].arqos = '0;
      {tap_bus[j].rid, tap_bus[j].rdata, tap_bus[j].rresp, tap_bus[j].rlast} = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Memory-sink AXI slave: axi_mem_agent (dv/agents) on m_axi, the slave side of the DUT's
  // write master, with the master checker idl_m_axi_chk on the DUT's ports
  // ---------------------------------------------------------------------------------------
  idl_axi_if m_axi ();
  clk_rst_if m_axi_cr (
    .clk  (sys_clk),
    .rst_n(ctl.rst_n)
  );
  axi_mem_agent mem_agent;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    mem_agent = new(m_axi, m_axi_cr, seed * 7 + 3);
    mem_agent.name = "memory-sink slave";
    mem_agent.init();
    wait (env != null);
    env.attach_mem(mem_agent);
    mem_agent.run();
  end

  // Not in the netlist run: the checker's parameters are read in the scope of idl_dts, which
  // the netlist has no parameters for.
`ifndef IDL_NETLIST
  // The memory sink's rules (doc/sink_mem.rst, Ring and Buffer and AXI master): bursts in one
  // 128-byte block, a 0x0F strobe only on the last beat of a final burst with FUNNEL_W 32, one
  // AWID (0), every BID that AWID and no response without a burst outstanding unless a test
  // lets the slave inject faulty responses (env.msink_fault_ok). On the DUT's m_axi_* ports.
  logic m_axi_fault_ok;
  always @(posedge sys_clk) m_axi_fault_ok <= (env != null) && env.msink_fault_ok;

  idl_m_axi_chk #(
    .MAX_OUT  (4),
    .MAX_BEATS(16),
    .SIZE     (3),
    .BLOCK    (128),
    .PART_STRB((FUNNEL_W == 32) ? 8'h0F : 8'hFF),
    .CHECK_ID (1'b1),
    .AXI_ID   ('0)
  ) u_m_axi_chk (
    .clk_i     (sys_clk),
    .rst_ni    (ctl.rst_n),
    .fault_ok_i(m_axi_fault_ok),
    .awvalid   (m_axi.awvalid),
    .awready   (m_axi.awready),
    .awid      (m_axi.awid),
    .awaddr    (m_axi.awaddr),
    .awlen     (m_axi.awlen),
    .awsize    (m_axi.awsize),
    .awburst   (m_axi.awburst),
    .awlock    (m_axi.awlock),
    .awcache   (m_axi.awcache),
    .awprot    (m_axi.awprot),
    .awqos     (m_axi.awqos),
    .wvalid    (m_axi.wvalid),
    .wready    (m_axi.wready),
    .wdata     (m_axi.wdata),
    .wstrb     (m_axi.wstrb),
    .wlast     (m_axi.wlast),
    .bvalid    (m_axi.bvalid),
    .bready    (m_axi.bready),
    .bid       (m_axi.bid),
    .bresp     (m_axi.bresp),
    .arvalid   (m_axi.arvalid)
  );
`endif

  // ---------------------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------------------
  logic [NC-1:0] core_qreq_n;
  logic [NC-1:0] core_qaccept_n;
  logic [NC-1:0] core_qdeny;
  logic [NC-1:0] core_qactive;
  logic          sys_qreq_n;
  logic          sys_qaccept_n;
  logic          sys_qdeny;
  logic          sys_qactive;
  logic          irq_trigger;
  logic          irq_sink;
  logic          irq_error;

  // SoC authentication ports (doc/auth.rst): first-release values from time 0 (both enables
  // high, not required, no random value offered) until an authentication test drives them.
  auth_soc_if auth_soc (.clk(sys_clk));
  initial begin
    auth_soc.dbgen     = 1'b1;
    auth_soc.niden     = 1'b1;
    auth_soc.required  = 1'b0;
    auth_soc.key       = AUTH_KEY;
    auth_soc.rng_valid = 1'b0;
    auth_soc.rng_data  = '0;
  end

  // The netlist build (IDL_NETLIST) takes a module without parameters: its Verilator run
  // waives the parameter pins that it does not find (syn/netlist_sim.mk).
  idl_dts #(
    .NUM_CORES      (NUM_CORES),
    .RETIRE_WIDTH   (RETIRE_WIDTH),
    .NUM_TAPS       (NUM_TAPS),
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (DICT_ENTRIES),
    .FUNNEL_W       (FUNNEL_W),
    .SINK_BYTES     (SINK_BYTES),
    .HIST_BINS      (HIST_BINS),
    .TP_MAX_W       (TP_MAX_W),
    .DTRACE         (DTRACE),
    .TS_LINK        (TS_LINK),
    .AUTH           (AUTH)
  ) dut (
    // clocks, reset, DFT
    .core_clk_i      (core_clk),
    .sys_clk_i       (sys_clk),
    .trace_clk_i     (trace_clk),
    .rst_ni          (ctl.rst_n),
    .dft_scan_en_i   (1'b0),
    .dft_test_mode_i (1'b0),
    // APB4 slave
    .apb_psel_i      (apb.psel),
    .apb_penable_i   (apb.penable),
    .apb_pwrite_i    (apb.pwrite),
    .apb_paddr_i     (apb.paddr),
    .apb_pwdata_i    (apb.pwdata),
    .apb_pstrb_i     (apb.pstrb),
    .apb_pprot_i     (apb.pprot),
    .apb_prdata_o    (apb.prdata),
    .apb_pready_o    (apb.pready),
    .apb_pslverr_o   (apb.pslverr),
    // JTAG
    .jtag_tck_i      (jif.tck),
    .jtag_tms_i      (jif.tms),
    .jtag_tdi_i      (jif.tdi),
    .jtag_trst_ni    (jif.trst_n),
    .jtag_tdo_o      (jif.tdo),
    .jtag_tdo_oe_o   (jif.tdo_oe),
    // retirement ingress
    .rt_valid_i      (rt_valid),
    .rt_pc_i         (rt_pc),
    .rt_itype_i      (rt_itype),
    .rt_priv_i       (rt_priv),
    .rt_cause_i      (rt_cause),
    // run control
    .rc_halt_req_o   (rc_halt_req),
    .rc_halted_i     (rc_halted),
    .rc_resume_req_o (rc_resume_req),
    .rc_running_i    (rc_running),
    .rc_step_o       (rc_step),
    // Q-Channels
    .core_qreq_ni    (core_qreq_n),
    .core_qaccept_no (core_qaccept_n),
    .core_qdeny_o    (core_qdeny),
    .core_qactive_o  (core_qactive),
    .sys_qreq_ni     (sys_qreq_n),
    .sys_qaccept_no  (sys_qaccept_n),
    .sys_qdeny_o     (sys_qdeny),
    .sys_qactive_o   (sys_qactive),
    // AXI taps (tap_bus[j], flattened)
    .tap_awvalid_i   (tap_awvalid),
    .tap_awready_i   (tap_awready),
    .tap_awid_i      (tap_awid),
    .tap_awaddr_i    (tap_awaddr),
    .tap_awlen_i     (tap_awlen),
    .tap_awsize_i    (tap_awsize),
    .tap_awburst_i   (tap_awburst),
    .tap_awlock_i    (tap_awlock),
    .tap_awcache_i   (tap_awcache),
    .tap_awprot_i    (tap_awprot),
    .tap_awqos_i     (tap_awqos),
    .tap_wvalid_i    (tap_wvalid),
    .tap_wready_i    (tap_wready),
    .tap_wdata_i     (tap_wdata),
    .tap_wstrb_i     (tap_wstrb),
    .tap_wlast_i     (tap_wlast),
    .tap_bvalid_i    (tap_bvalid),
    .tap_bready_i    (tap_bready),
    .tap_bid_i       (tap_bid),
    .tap_bresp_i     (tap_bresp),
    .tap_arvalid_i   (tap_arvalid),
    .tap_arready_i   (tap_arready),
    .tap_arid_i      (tap_arid),
    .tap_araddr_i    (tap_araddr),
    .tap_arlen_i     (tap_arlen),
    .tap_arsize_i    (tap_arsize),
    .tap_arburst_i   (tap_arburst),
    .tap_arlock_i    (tap_arlock),
    .tap_arcache_i   (tap_arcache),
    .tap_arprot_i    (tap_arprot),
    .tap_arqos_i     (tap_arqos),
    .tap_rvalid_i    (tap_rvalid),
    .tap_rready_i    (tap_rready),
    .tap_rid_i       (tap_rid),
    .tap_rdata_i     (tap_rdata),
    .tap_rresp_i     (tap_rresp),
    .tap_rlast_i     (tap_rlast),
    // memory-sink AXI4 master
    .m_axi_awvalid_o (m_axi.awvalid),
    .m_axi_awready_i (m_axi.awready),
    .m_axi_awid_o    (m_axi.awid),
    .m_axi_awaddr_o  (m_axi.awaddr),
    .m_axi_awlen_o   (m_axi.awlen),
    .m_axi_awsize_o  (m_axi.awsize),
    .m_axi_awburst_o (m_axi.awburst),
    .m_axi_awlock_o  (m_axi.awlock),
    .m_axi_awcache_o (m_axi.awcache),
    .m_axi_awprot_o  (m_axi.awprot),
    .m_axi_awqos_o   (m_axi.awqos),
    .m_axi_wvalid_o  (m_axi.wvalid),
    .m_axi_wready_i  (m_axi.wready),
    .m_axi_wdata_o   (m_axi.wdata),
    .m_axi_wstrb_o   (m_axi.wstrb),
    .m_axi_wlast_o   (m_axi.wlast),
    .m_axi_bvalid_i  (m_axi.bvalid),
    .m_axi_bready_o  (m_axi.bready),
    .m_axi_bid_i     (m_axi.bid),
    .m_axi_bresp_i   (m_axi.bresp),
    .m_axi_arvalid_o (m_axi.arvalid),
    .m_axi_arready_i (m_axi.arready),
    .m_axi_arid_o    (m_axi.arid),
    .m_axi_araddr_o  (m_axi.araddr),
    .m_axi_arlen_o   (m_axi.arlen),
    .m_axi_arsize_o  (m_axi.arsize),
    .m_axi_arburst_o (m_axi.arburst),
    .m_axi_arlock_o  (m_axi.arlock),
    .m_axi_arcache_o (m_axi.arcache),
    .m_axi_arprot_o  (m_axi.arprot),
    .m_axi_arqos_o   (m_axi.arqos),
    .m_axi_rvalid_i  (m_axi.rvalid),
    .m_axi_rready_o  (m_axi.rready),
    .m_axi_rid_i     (m_axi.rid),
    .m_axi_rdata_i   (m_axi.rdata),
    .m_axi_rresp_i   (m_axi.rresp),
    .m_axi_rlast_i   (m_axi.rlast),
    // interrupts
    .irq_trigger_o   (irq_trigger),
    .irq_sink_o      (irq_sink),
    .irq_error_o     (irq_error),
    // release-2 ports, driven to the release-1 behaviour: trace port clock running and its
    // outputs unused, no data-address slots, no timestamp link; the authentication ports
    // from auth_soc (release-1 values unless an authentication test drives them)
    .tp_clk_i        (tp_clk),
    .tp_data_rise_o  (tp_data_rise),
    .tp_data_fall_o  (tp_data_fall),
    .tp_ctl_rise_o   (tp_ctl_rise),
    .tp_ctl_fall_o   (tp_ctl_fall),
    .tp_clk_en_o     (tp_clk_en),
    .rt_mem_valid_i  ('0),
    .rt_mem_store_i  ('0),
    .rt_mem_size_i   ('0),
    .rt_mem_addr_i   ('0),
    .ts_link_strobe_o(),
    .ts_link_data_o  (),
    .ts_link_strobe_i(1'b0),
    .ts_link_data_i  (1'b0),
    .auth_dbgen_i    (auth_soc.dbgen),
    .auth_niden_i    (auth_soc.niden),
    .auth_required_i (auth_soc.required),
    .auth_key_i      (auth_soc.key),
    .rng_valid_i     (auth_soc.rng_valid),
    .rng_ready_o     (auth_soc.rng_ready),
    .rng_data_i      (auth_soc.rng_data)
  );

  // ---------------------------------------------------------------------------------------
  // Q-Channels and the SoC's clock gates. Core i's controller runs on core_clk_src[i], the
  // subsystem's on sys_clk_src; each gates its domain's input clocks with a latch that takes
  // the model's clk_en while the source clock is low (no glitch), open until a model stops it.
  // The rules checker samples each channel on the controller's free-running clock.
  // ---------------------------------------------------------------------------------------
  for (genvar i = 0; i < NC; i++) begin : g_qch
    qch_if qif (
      .clk  (core_clk_src[i]),
      .rst_n(ctl.rst_n)
    );
    logic clk_run;  // the SoC gate's latch

    always_latch begin
      if (!core_clk_src[i]) clk_run = (qif.clk_en !== 1'b0);
    end
    assign core_clk[i]    = core_clk_src[i] & clk_run;
    assign core_qreq_n[i] = qif.qreq_n;
    assign qif.qaccept_n  = core_qaccept_n[i];
    assign qif.qdeny      = core_qdeny[i];
    assign qif.qactive    = core_qactive[i];

    qch_rules_chk #(
      .NAME("core")
    ) u_qch_chk (
      .clk_i    (core_clk_src[i]),
      .rst_ni   (ctl.rst_n),
      .qreq_n   (qif.qreq_n),
      .qaccept_n(qif.qaccept_n),
      .qdeny    (qif.qdeny),
      .qactive  (qif.qactive)
    );

    initial begin
      qch_ctrl_model m;
      int unsigned   seed;
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      m = new(qif, $sformatf("core%0d", i), seed * 8 + i + 5);
      m.init();
      wait (env != null);
      env.qcore[i] = m;
    end
  end

  qch_if sys_qif (
    .clk  (sys_clk_src),
    .rst_n(ctl.rst_n)
  );
  logic sys_clk_run;    // the SoC gates' latches of the subsystem's clocks
  logic trace_clk_run;

  always_latch begin
    if (!sys_clk_src) sys_clk_run = (sys_qif.clk_en !== 1'b0);
  end
  always_latch begin
    if (!trace_clk_src) trace_clk_run = (sys_qif.clk_en !== 1'b0);
  end
  assign sys_clk           = sys_clk_src & sys_clk_run;
  assign trace_clk         = trace_clk_src & trace_clk_run;
  assign sys_qreq_n        = sys_qif.qreq_n;
  assign sys_qif.qaccept_n = sys_qaccept_n;
  assign sys_qif.qdeny     = sys_qdeny;
  assign sys_qif.qactive   = sys_qactive;

  qch_rules_chk #(
    .NAME("subsystem")
  ) u_sys_qch_chk (
    .clk_i    (sys_clk_src),
    .rst_ni   (ctl.rst_n),
    .qreq_n   (sys_qif.qreq_n),
    .qaccept_n(sys_qif.qaccept_n),
    .qdeny    (sys_qif.qdeny),
    .qactive  (sys_qif.qactive)
  );

  initial begin
    qch_ctrl_model m;
    int unsigned   seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    m = new(sys_qif, "subsystem", seed * 8 + 4);
    m.init();
    wait (env != null);
    env.qsys = m;
  end

  // ---------------------------------------------------------------------------------------
  // Clock monitor: the root clocks at the DUT's pins and TCK, the root gates' outputs
  // (core_gclk, sys_gclk, trace_gclk) and the gated clocks inside the units. Each clock has a
  // fixed index; a gated clock's high pulse must be a whole high phase of its root (at most
  // 20 ps shorter than the root's nominal half period, +CORE_HALF_PS and +SYS_HALF_PS).
  // ---------------------------------------------------------------------------------------
  localparam int unsigned MON_CORE = 0;  // core_clk_i[i]: 0 + i
  localparam int unsigned MON_SYS = 4;  // sys_clk_i
  localparam int unsigned MON_TRACE = 5;  // trace_clk_i
  localparam int unsigned MON_TCK = 6;  // jtag_tck_i
  localparam int unsigned MON_CGCLK = 8;  // core_gclk[i]: 8 + i
  localparam int unsigned MON_SGCLK = 12;  // sys_gclk
  localparam int unsigned MON_TGCLK = 13;  // trace_gclk
  localparam int unsigned MON_SINK = 14;  // on-chip sink's idle gate
  localparam int unsigned MON_MSINK = 15;  // memory sink's idle gate
  localparam int unsigned MON_ITE = 16;  // encoder i's gate: 16 + i
  localparam int unsigned MON_BTE = 20;  // bus encoder j's gate: 20 + j
  localparam int unsigned MON_TRIGC = 32;  // comparator k of core i: 32 + 8 i + k
  localparam int unsigned MON_TRIGS = 64;  // comparator k of the system domain: 64 + k
  localparam int unsigned MON_TRIGI = 72;  // trigger input register of core i: 72 + i
  localparam int unsigned MON_TRIGT = 76;  // system trigger input registers: 76 + 4 j + ch
                                           // (tap j, channel ch) or 76 + k (slice k)
  // The trigger unit registers each tap's fields with one or two taps, else one field per
  // system slice (doc/trig.rst, Input registers).
  localparam bit TRIG_TAP_REG = (NT <= 2);
  wire [127:0] mon_clks;
  clk_mon u_clk_mon (.clks(mon_clks));

  for (genvar i = 0; i < NC; i++) begin : g_mon_core
    assign mon_clks[MON_CORE+i] = core_clk[i];
`ifndef IDL_NETLIST
    assign mon_clks[MON_CGCLK+i] = dut.core_gclk[i];
    assign mon_clks[MON_ITE+i]   = dut.g_core[i].u_core_dom.u_core_trace.u_ite.u_clk_gate.clk_o;
    assign mon_clks[MON_TRIGI+i] =
        dut.u_sys_dom.u_ctrl_dom.u_trig.g_core[i].u_in_reg.u_clk_gate.clk_o;
    initial u_clk_mon.set_name(MON_TRIGI + i, $sformatf("trig_core%0d_in", i));
`else
    // The netlist's gated clocks have no RTL names: not monitored (held low).
    assign mon_clks[MON_CGCLK+i] = 1'b0;
    assign mon_clks[MON_ITE+i]   = 1'b0;
    assign mon_clks[MON_TRIGI+i] = 1'b0;
`endif
    for (genvar k = 0; k < NUM_CMP; k++) begin : g_cmp
`ifndef IDL_NETLIST
      assign mon_clks[MON_TRIGC+8*i+k] =
          dut.u_sys_dom.u_ctrl_dom.u_trig.g_core[i].g_cmp[k].u_cmp.u_clk_gate.clk_o;
`else
      assign mon_clks[MON_TRIGC+8*i+k] = 1'b0;
`endif
      initial u_clk_mon.set_name(MON_TRIGC + 8 * i + k, $sformatf("trig_core%0d_cmp%0d", i, k));
    end
    initial begin
      int unsigned half;
      u_clk_mon.set_name(MON_ITE + i, $sformatf("ite[%0d]", i));
      u_clk_mon.set_name(MON_CORE + i, $sformatf("core_clk_i[%0d]", i));
      u_clk_mon.set_root(MON_CORE + i);
      u_clk_mon.set_name(MON_CGCLK + i, $sformatf("core_gclk[%0d]", i));
      if (!$value$plusargs("CORE_HALF_PS=%d", half)) half = CORE_HALF[0];
      u_clk_mon.set_min_high(MON_CGCLK + i, half - 20);
    end
  end
  for (genvar j = 0; j < NT; j++) begin : g_mon_tap
`ifndef IDL_NETLIST
    assign mon_clks[MON_BTE+j] =
        dut.u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace.u_bte.u_clk_gate.clk_o;
`else
    assign mon_clks[MON_BTE+j] = 1'b0;
`endif
    initial u_clk_mon.set_name(MON_BTE + j, $sformatf("bte[%0d]", j));
  end
  for (genvar k = 0; k < NUM_CMP; k++) begin : g_mon_cmp
`ifndef IDL_NETLIST
    assign mon_clks[MON_TRIGS+k] = dut.u_sys_dom.u_ctrl_dom.u_trig.g_sys[k].u_cmp.u_clk_gate.clk_o;
`else
    assign mon_clks[MON_TRIGS+k] = 1'b0;
`endif
    initial u_clk_mon.set_name(MON_TRIGS + k, $sformatf("trig_sys_cmp%0d", k));
  end
  if (TRIG_TAP_REG) begin : g_mon_trig_tap
    for (genvar j = 0; j < NT; j++) begin : g_tap
      for (genvar ch = 0; ch < 4; ch++) begin : g_ch
`ifndef IDL_NETLIST
        assign mon_clks[MON_TRIGT+4*j+ch] =
            dut.u_sys_dom.u_ctrl_dom.u_trig.g_tap_reg.g_tap[j].g_ch[ch].u_in_reg.u_clk_gate.clk_o;
`else
        assign mon_clks[MON_TRIGT+4*j+ch] = 1'b0;
`endif
        initial u_clk_mon.set_name(MON_TRIGT + 4 * j + ch, $sformatf("trig_sys_in%0d_%0d", j, ch));
      end
    end
  end else begin : g_mon_trig_own
    for (genvar k = 0; k < NUM_CMP; k++) begin : g_cmp
`ifndef IDL_NETLIST
      assign mon_clks[MON_TRIGT+k] =
          dut.u_sys_dom.u_ctrl_dom.u_trig.g_sys[k].g_in_own.u_in_reg.u_clk_gate.clk_o;
`else
      assign mon_clks[MON_TRIGT+k] = 1'b0;
`endif
      initial u_clk_mon.set_name(MON_TRIGT + k, $sformatf("trig_sys_in%0d", k));
    end
  end
  assign mon_clks[MON_SYS]   = sys_clk;
  assign mon_clks[MON_TRACE] = trace_clk;
  assign mon_clks[MON_TCK]   = jif.tck;
`ifndef IDL_NETLIST
  assign mon_clks[MON_SGCLK] = dut.sys_gclk;
  assign mon_clks[MON_TGCLK] = dut.trace_gclk;
  assign mon_clks[MON_SINK]  = dut.u_sys_dom.u_ctrl_dom.u_pwr.u_cg_sink.u_cg.clk_o;
  assign mon_clks[MON_MSINK] =
      dut.u_sys_dom.u_ctrl_dom.u_pwr.u_cg_msink.u_cg.clk_o;
`else
  assign mon_clks[MON_SGCLK] = 1'b0;
  assign mon_clks[MON_TGCLK] = 1'b0;
  assign mon_clks[MON_SINK]  = 1'b0;
  assign mon_clks[MON_MSINK] = 1'b0;
`endif
  initial begin
    int unsigned half;
    u_clk_mon.set_name(MON_SYS, "sys_clk_i");
    u_clk_mon.set_name(MON_TRACE, "trace_clk_i");
    u_clk_mon.set_name(MON_TCK, "jtag_tck_i");
    u_clk_mon.set_root(MON_SYS);
    u_clk_mon.set_root(MON_TRACE);
    u_clk_mon.set_root(MON_TCK);
    u_clk_mon.set_name(MON_SGCLK, "sys_gclk");
    u_clk_mon.set_name(MON_TGCLK, "trace_gclk");
    u_clk_mon.set_name(MON_SINK, "sink_gclk");
    u_clk_mon.set_name(MON_MSINK, "msink_gclk");
    if (!$value$plusargs("SYS_HALF_PS=%d", half)) half = SYS_HALF;
    u_clk_mon.set_min_high(MON_SGCLK, half - 20);
    u_clk_mon.set_min_high(MON_TGCLK, ((half < TRACE_HALF) ? half : TRACE_HALF) - 20);
    wait (env != null);
    env.cmon = u_clk_mon;
  end

`ifndef IDL_NETLIST
  // Funnel output handshakes (the words the sinks take), timed for the power tests while
  // env.fun_rec is set: a quiesce is accepted only after its core's last word was taken.
  always @(posedge dut.trace_gclk) begin
    if (env != null && env.fun_rec && dut.u_trace_dom.fun_out.valid[0] === 1'b1 &&
        dut.u_trace_dom.fun_out.ready[0] === 1'b1)
      env.fun_word_t.push_back($time);
  end
`endif

  // ---------------------------------------------------------------------------------------
  // Test selection and run
  // ---------------------------------------------------------------------------------------
  dts_env #(RW)  env;
  dts_test #(RW) test;
  apb_bfm        apbm;
  jtag_bfm       jtagm;

  function automatic dts_test#(RW) make_test(string name);
    test_kernel #(RW)      t_kernel;
    test_multi #(RW)       t_multi;
    test_random #(RW)      t_random;
    test_wrap #(RW)        t_wrap;
    test_trigger #(RW)     t_trigger;
    test_overflow #(RW)    t_overflow;
    test_flush #(RW)       t_flush;
    test_readout #(RW)     t_readout;
    test_reset #(RW)       t_reset;
    test_discovery #(RW)   t_discovery;
    test_slices #(RW)      t_slices;
    case (name)
      "kernel": begin
        t_kernel = new(env, name);
        return t_kernel;
      end
      "multi": begin
        t_multi = new(env, name);
        return t_multi;
      end
      "random": begin
        t_random = new(env, name);
        return t_random;
      end
      "wrap": begin
        t_wrap = new(env, name);
        return t_wrap;
      end
      "trigger": begin
        t_trigger = new(env, name);
        return t_trigger;
      end
      "overflow": begin
        t_overflow = new(env, name);
        return t_overflow;
      end
      "flush": begin
        t_flush = new(env, name);
        return t_flush;
      end
      "readout": begin
        t_readout = new(env, name);
        return t_readout;
      end
      "reset": begin
        t_reset = new(env, name);
        return t_reset;
      end
      "discovery": begin
        t_discovery = new(env, name, MAX_OUTSTANDING, HIST_BINS);
        return t_discovery;
      end
      "slices": begin
        t_slices = new(env, name);
        return t_slices;
      end
      default: begin
        // Tests of the other units, one hook per area (dv/tests/*_tests.svh).
        dts_test #(RW) t;
        t = make_test_bus(name);
        if (t == null) t = make_test_msink(name);
        if (t == null) t = make_test_trig(name);
        if (t == null) t = make_test_ctm(name);
        if (t == null) t = make_test_pwr(name);
        if (t == null) t = make_test_jtag(name);
        if (t == null) t = make_test_pmu(name);
        if (t == null) t = make_test_auth(name);
        if (t == null) t = make_test_tport(name);
        if (t == null) t = make_test_tport_vt(name);
        if (t == null) t = make_test_filter(name);
        return t;
      end
    endcase
  endfunction

  // Hooks of the trigger tests (trig_tests.svh): the taps' virtual interfaces, for the
  // directed tap driver, and the trigger interrupt pin carried by a clk_if.
  virtual idl_axi_if trig_tap_vif[4];
  clk_if trig_irq_if (.clk(irq_trigger));
  for (genvar j = 0; j < NT; j++) begin : g_trig_tap
    initial trig_tap_vif[j] = tap_bus[j];
  end

  `include "bus_tests.svh"
  `include "msink_tests.svh"
  `include "trig_tests.svh"
  `include "ctm_tests.svh"
  `include "pwr_tests.svh"
  `include "jtag_tests.svh"
  `include "pmu_tests.svh"
  `include "auth_tests.svh"
  `include "tport_tests.svh"
  `include "tport_vt_tests.svh"
  `include "filter_tests.svh"

  // Hooks of the performance-monitor tests (test_pmu_hooks): overflow pulses, counter preload.
  tb_pmu_hooks #(
    .NUM_TAPS(NT)
  ) u_pmu_hooks (
    .clk_i       (sys_clk),
    .sys_cycles_i(ctl.sys_cycles),
`ifndef IDL_NETLIST
    .cnt_ovf_i   (dut.u_sys_dom.mon_cnt_ovf)
`else
    .cnt_ovf_i   ('0)
`endif
  );

  // Hooks of the cross-trigger tests (test_ctm_hooks): the trigger unit's cross-trigger
  // inputs, the matrix's channel pulses into it.
  tb_ctm_hooks u_ctm_hooks (
    .clk_i     (sys_clk),
`ifndef IDL_NETLIST
    .ext_trig_i(dut.u_sys_dom.u_ctrl_dom.u_trig.ext_trig_i)
`else
    .ext_trig_i('0)
`endif
  );

  // Hooks of the authentication tests (test_auth_hooks): a cycle probe on the APB pins and
  // the preload of the unit's failure and refusal counts.
  tb_auth_hooks u_auth_hooks (
    .clk_i    (sys_clk),
    .psel_i   (apb.psel),
    .penable_i(apb.penable),
    .pready_i (apb.pready),
    .pwrite_i (apb.pwrite),
    .paddr_i  (apb.paddr)
  );

  bit mon_on;  // the environment's core monitors run (set before the first reset)

  for (genvar i = 0; i < NC; i++) begin : g_connect
    initial begin
      wait (env != null);
      env.connect_core(i, g_core[i].rif, g_core[i].cif, g_core[i].tap);
      env.rt[i].idle();
    end
    always @(negedge core_clk[i]) if (mon_on && env != null) env.sample_core(i);
    // The core's run-control model, on the core's retire_bfm, running from time 0.
    initial begin
      g_core[i].rcif.halted  = 1'b0;
      g_core[i].rcif.running = 1'b1;
      wait (env != null && env.rt[i] != null);
      env.connect_rc(i, g_core[i].rcif);
      env.rc[i].run();
    end
  end

  // One axi_tap_agent per tap (created by the environment), on the system clock.
  clk_if sys_cif (.clk(sys_clk));
  for (genvar j = 0; j < NT; j++) begin : g_connect_tap
    initial begin
      wait (env != null);
      env.connect_tap(j, tap_bus[j], sys_cif);
    end
  end

  // AXI4 rules on every tap's pins. The bus is never reset by the tests (a reset of the
  // subsystem under traffic leaves the bus running), so the checker's reset is released once
  // after the first cycles. Orphan responses and early write responses are allowed while a
  // test injects them.
  logic          bus_rst_n;
  logic [NT-1:0] tap_orphan_ok;
  logic [NT-1:0] tap_early_ok;
  initial begin
    bus_rst_n = 1'b0;
    repeat (8) @(posedge sys_clk);
    bus_rst_n <= 1'b1;
  end
  for (genvar j = 0; j < NT; j++) begin : g_tap_chk
    always @(posedge sys_clk) tap_orphan_ok[j] <= (env != null) && env.bus_orphan_ok[j];
    always @(posedge sys_clk) tap_early_ok[j] <= (env != null) && env.bus_early_ok[j];
    idl_axi_tap_chk u_chk (
      .clk_i      (sys_clk),
      .rst_ni     (bus_rst_n),
      .orphan_ok_i(tap_orphan_ok[j]),
      .early_ok_i (tap_early_ok[j]),
      .awvalid    (tap_awvalid[j]),
      .awready    (tap_awready[j]),
      .awid       (tap_awid[j]),
      .awaddr     (tap_awaddr[j]),
      .awlen      (tap_awlen[j]),
      .awsize     (tap_awsize[j]),
      .awburst    (tap_awburst[j]),
      .awlock     (tap_awlock[j]),
      .awcache    (tap_awcache[j]),
      .awprot     (tap_awprot[j]),
      .awqos      (tap_awqos[j]),
      .wvalid     (tap_wvalid[j]),
      .wready     (tap_wready[j]),
      .wdata      (tap_wdata[j]),
      .wstrb      (tap_wstrb[j]),
      .wlast      (tap_wlast[j]),
      .bvalid     (tap_bvalid[j]),
      .bready     (tap_bready[j]),
      .bid        (tap_bid[j]),
      .bresp      (tap_bresp[j]),
      .arvalid    (tap_arvalid[j]),
      .arready    (tap_arready[j]),
      .arid       (tap_arid[j]),
      .araddr     (tap_araddr[j]),
      .arlen      (tap_arlen[j]),
      .arsize     (tap_arsize[j]),
      .arburst    (tap_arburst[j]),
      .arlock     (tap_arlock[j]),
      .arcache    (tap_arcache[j]),
      .arprot     (tap_arprot[j]),
      .arqos      (tap_arqos[j]),
      .rvalid     (tap_rvalid[j]),
      .rready     (tap_rready[j]),
      .rid        (tap_rid[j]),
      .rdata      (tap_rdata[j]),
      .rresp      (tap_rresp[j]),
      .rlast      (tap_rlast[j])
    );
  end

  initial begin
    string       name;
    int unsigned seed;
    int unsigned tck_period;
    mon_on = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $urandom(seed);
    apbm = new(apb, seed);
    apbm.init();
    jtagm = new(jif, JTAG_IDCODE, seed);
    if ($value$plusargs("TCK_PERIOD_PS=%d", tck_period)) jtagm.half_ps = tck_period / 2;
    else jtagm.half_ps = TCK_HALF;
    jtagm.init();
    env = new(NUM_CORES, NUM_TAPS, FUNNEL_W, SINK_BYTES, DICT_ENTRIES, ctl, apbm, seed);
    env.jtag = jtagm;
    // Let the connect blocks run, then reset with every clock running.
    #2;
    test = make_test(name);
    if (test == null) begin
      $display("TEST FAILED: unknown test '%s' (+TEST=<name>)", name);
      $fatal(1);
    end
    mon_on = 1;
    ctl.rst_n <= 1'b0;
    repeat (64) @(posedge sys_clk);
    ctl.rst_n <= 1'b1;
    // TRST* is the power-on reset here (doc/integration.rst): it ends with the first reset.
    jtagm.release_trst();
    repeat (16) @(posedge sys_clk);
    $display("tb_dts: test %s, seed %0d, %0d cores x %0d slots, FUNNEL_W %0d, SINK_BYTES %0d",
             name, seed, NC, RW, FUNNEL_W, SINK_BYTES);
    test.run();
    $display("apb: %0d writes, %0d reads, %0d PSLVERR, %0d wait cycles", apbm.n_writes,
             apbm.n_reads, apbm.n_errors, apbm.n_wait_cycles);
    $display("TEST PASSED");
    $finish;
  end
endmodule
