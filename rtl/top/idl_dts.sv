// idl_dts: top level of the Idyll-DTS debug and trace subsystem (flat ports, doc/integration.rst).
// Function: per core an idl_core_trace (timestamp receiver, instruction encoder, packetizer,
//   dual-clock FIFO); per tap an idl_tap_trace (capture, tracker, bus encoder, packetizer,
//   dual-clock FIFO) in the system domain; in the trace domain the timestamp generator, the
//   funnel, the replicator and the on-chip sink; in the system domain idl_reg_top (APB4
//   slave, register arbiter and fabric, frame 0, one register bridge per frame of another
//   domain: frames 1 to 3 trace, 16 + i core i), the memory sink (frame 4, AXI4 write master,
//   fed by a dual-clock FIFO), the trigger unit idl_trig (its comparator slices also in every
//   core domain) and idl_sys_trace (system message source, packetizer, FIFO into the funnel's
//   last input), and the debug-access port idl_dap (JTAG TAP in TCK, host of the register
//   arbiter) with its frame 9 (idl_dap_regs).
// Reset: one idl_rst_sync per domain (test-mode bypass), 2 cycles of its clock to leave.
// Run control: the cross-trigger hub idl_ctm (frame 6, system) and one idl_runctl per core.
// Power: idl_pwr (frame 7) gates every domain's clock and the sinks' clocks and serves the
//   Q-Channels; its always-on parts run on the input clocks (doc/pwr.rst).
// Latency: as in the units; an APB access to frame 0 takes 6 system cycles from the setup
//   phase to PREADY, a bridged frame 6 plus the crossing (doc/regs_uarch.rst).
// Handshakes: APB4 with PREADY and PSLVERR; everything else as in the units.
module idl_dts
  import idl_pkg::*;
#(
  parameter int unsigned NUM_CORES       = 4,     // cores traced, 1 to 4
  parameter int unsigned RETIRE_WIDTH    = 2,     // retirement slots per core, 1 or 2
  parameter int unsigned NUM_TAPS        = 4,     // AXI taps, 1 to 4
  parameter int unsigned MAX_OUTSTANDING = 16,    // tracked transactions per direction
  parameter int unsigned DICT_ENTRIES    = 16,    // dictionary entries, power of two
  parameter int unsigned FUNNEL_W        = 64,    // funnel width in bits, 32 or 64
  parameter int unsigned SINK_BYTES      = 32768, // on-chip sink bytes, power of two
  parameter int unsigned HIST_BINS       = 16,    // latency histogram bins
  // JTAG IDCODE: manufacturer [11:1] is a placeholder for the integrator's JEDEC code
  parameter logic [31:0] JTAG_IDCODE     = idl_jtag_pkg::IDCODE_DEFAULT,
  localparam int unsigned NC             = NUM_CORES,
  localparam int unsigned RW             = RETIRE_WIDTH,
  localparam int unsigned NT             = NUM_TAPS,
  // protocol field widths of the flat ports (AXI widths: idl_pkg)
  localparam int unsigned APB_PROT_W     = 3,               // PPROT (APB4)
  localparam int unsigned ITYPE_W        = $bits(itype_e)   // retirement instruction type
) (
  // clocks, reset, DFT
  input  logic [NC-1:0]                      core_clk_i,       // core clock per core
  input  logic                               sys_clk_i,        // system bus clock
  input  logic                               trace_clk_i,      // trace clock
  input  logic                               rst_ni,           // asynchronous reset
  input  logic                               dft_scan_en_i,    // clock gates open
  input  logic                               dft_test_mode_i,  // reset synchronizer bypass
  // APB4 slave (system domain)
  input  logic                               apb_psel_i,       // select
  input  logic                               apb_penable_i,    // access phase
  input  logic                               apb_pwrite_i,     // write
  input  logic [APB_ADDR_W-1:0]              apb_paddr_i,      // byte address
  input  logic [REG_DATA_W-1:0]              apb_pwdata_i,     // write data
  input  logic [REG_STRB_W-1:0]              apb_pstrb_i,      // write strobes
  input  logic [APB_PROT_W-1:0]              apb_pprot_i,      // protection, not checked
  output logic [REG_DATA_W-1:0]              apb_prdata_o,     // read data
  output logic                               apb_pready_o,     // ready
  output logic                               apb_pslverr_o,    // error response
  // JTAG (TCK domain)
  input  logic                               jtag_tck_i,       // test clock
  input  logic                               jtag_tms_i,       // test mode select
  input  logic                               jtag_tdi_i,       // test data in
  input  logic                               jtag_trst_ni,     // test reset
  output logic                               jtag_tdo_o,       // test data out
  output logic                               jtag_tdo_oe_o,    // test data out enable
  // retirement ingress (core i domain)
  input  logic [NC-1:0][RW-1:0]              rt_valid_i,       // slot valid
  input  logic [NC-1:0][RW-1:0][PC_W-1:0]    rt_pc_i,          // pc or epc
  input  logic [NC-1:0][RW-1:0][ITYPE_W-1:0] rt_itype_i,       // instruction type
  input  logic [NC-1:0][RW-1:0][PRIV_W-1:0]  rt_priv_i,        // privilege level
  input  logic [NC-1:0][RW-1:0][CAUSE_W-1:0] rt_cause_i,       // trap cause
  // run control (core i domain)
  output logic [NC-1:0]                      rc_halt_req_o,    // halt request
  input  logic [NC-1:0]                      rc_halted_i,      // core halted
  output logic [NC-1:0]                      rc_resume_req_o,  // resume request
  input  logic [NC-1:0]                      rc_running_i,     // core running
  output logic [NC-1:0]                      rc_step_o,        // single step
  // Q-Channel per core domain and for the subsystem (requests asynchronous)
  input  logic [NC-1:0]                      core_qreq_ni,     // quiesce request, low
  output logic [NC-1:0]                      core_qaccept_no,  // accept, low
  output logic [NC-1:0]                      core_qdeny_o,     // deny
  output logic [NC-1:0]                      core_qactive_o,   // active
  input  logic                               sys_qreq_ni,      // quiesce request, low
  output logic                               sys_qaccept_no,   // accept, low
  output logic                               sys_qdeny_o,      // deny
  output logic                               sys_qactive_o,    // active
  // passive AXI4 taps (system domain): write address channel
  input  logic [NT-1:0]                      tap_awvalid_i,    // valid
  input  logic [NT-1:0]                      tap_awready_i,    // ready
  input  logic [NT-1:0][AXI_ID_W-1:0]        tap_awid_i,       // ID
  input  logic [NT-1:0][AXI_ADDR_W-1:0]      tap_awaddr_i,     // address
  input  logic [NT-1:0][AXI_LEN_W-1:0]       tap_awlen_i,      // burst length
  input  logic [NT-1:0][AXI_SIZE_W-1:0]      tap_awsize_i,     // beat size
  input  logic [NT-1:0][AXI_BURST_W-1:0]     tap_awburst_i,    // burst type
  input  logic [NT-1:0]                      tap_awlock_i,     // exclusive
  input  logic [NT-1:0][AXI_CACHE_W-1:0]     tap_awcache_i,    // cache attributes
  input  logic [NT-1:0][AXI_PROT_W-1:0]      tap_awprot_i,     // protection
  input  logic [NT-1:0][AXI_QOS_W-1:0]       tap_awqos_i,      // quality of service
  // taps: write data channel
  input  logic [NT-1:0]                      tap_wvalid_i,     // valid
  input  logic [NT-1:0]                      tap_wready_i,     // ready
  input  logic [NT-1:0][AXI_DATA_W-1:0]      tap_wdata_i,      // data
  input  logic [NT-1:0][AXI_STRB_W-1:0]      tap_wstrb_i,      // strobes
  input  logic [NT-1:0]                      tap_wlast_i,      // last beat
  // taps: write response channel
  input  logic [NT-1:0]                      tap_bvalid_i,     // valid
  input  logic [NT-1:0]                      tap_bready_i,     // ready
  input  logic [NT-1:0][AXI_ID_W-1:0]        tap_bid_i,        // ID
  input  logic [NT-1:0][AXI_RESP_W-1:0]      tap_bresp_i,      // response
  // taps: read address channel
  input  logic [NT-1:0]                      tap_arvalid_i,    // valid
  input  logic [NT-1:0]                      tap_arready_i,    // ready
  input  logic [NT-1:0][AXI_ID_W-1:0]        tap_arid_i,       // ID
  input  logic [NT-1:0][AXI_ADDR_W-1:0]      tap_araddr_i,     // address
  input  logic [NT-1:0][AXI_LEN_W-1:0]       tap_arlen_i,      // burst length
  input  logic [NT-1:0][AXI_SIZE_W-1:0]      tap_arsize_i,     // beat size
  input  logic [NT-1:0][AXI_BURST_W-1:0]     tap_arburst_i,    // burst type
  input  logic [NT-1:0]                      tap_arlock_i,     // exclusive
  input  logic [NT-1:0][AXI_CACHE_W-1:0]     tap_arcache_i,    // cache attributes
  input  logic [NT-1:0][AXI_PROT_W-1:0]      tap_arprot_i,     // protection
  input  logic [NT-1:0][AXI_QOS_W-1:0]       tap_arqos_i,      // quality of service
  // taps: read data channel
  input  logic [NT-1:0]                      tap_rvalid_i,     // valid
  input  logic [NT-1:0]                      tap_rready_i,     // ready
  input  logic [NT-1:0][AXI_ID_W-1:0]        tap_rid_i,        // ID
  input  logic [NT-1:0][AXI_DATA_W-1:0]      tap_rdata_i,      // data
  input  logic [NT-1:0][AXI_RESP_W-1:0]      tap_rresp_i,      // response
  input  logic [NT-1:0]                      tap_rlast_i,      // last beat
  // AXI4 master of the memory sink (system domain): write address channel
  output logic                               m_axi_awvalid_o,  // valid
  input  logic                               m_axi_awready_i,  // ready
  output logic [AXI_ID_W-1:0]                m_axi_awid_o,     // ID
  output logic [AXI_ADDR_W-1:0]              m_axi_awaddr_o,   // address
  output logic [AXI_LEN_W-1:0]               m_axi_awlen_o,    // burst length
  output logic [AXI_SIZE_W-1:0]              m_axi_awsize_o,   // beat size
  output logic [AXI_BURST_W-1:0]             m_axi_awburst_o,  // burst type
  output logic                               m_axi_awlock_o,   // exclusive
  output logic [AXI_CACHE_W-1:0]             m_axi_awcache_o,  // cache attributes
  output logic [AXI_PROT_W-1:0]              m_axi_awprot_o,   // protection
  output logic [AXI_QOS_W-1:0]               m_axi_awqos_o,    // quality of service
  // master: write data channel
  output logic                               m_axi_wvalid_o,   // valid
  input  logic                               m_axi_wready_i,   // ready
  output logic [AXI_DATA_W-1:0]              m_axi_wdata_o,    // data
  output logic [AXI_STRB_W-1:0]              m_axi_wstrb_o,    // strobes
  output logic                               m_axi_wlast_o,    // last beat
  // master: write response channel
  input  logic                               m_axi_bvalid_i,   // valid
  output logic                               m_axi_bready_o,   // ready
  input  logic [AXI_ID_W-1:0]                m_axi_bid_i,      // ID
  input  logic [AXI_RESP_W-1:0]              m_axi_bresp_i,    // response
  // master: read address channel (reads are never issued)
  output logic                               m_axi_arvalid_o,  // valid
  input  logic                               m_axi_arready_i,  // ready
  output logic [AXI_ID_W-1:0]                m_axi_arid_o,     // ID
  output logic [AXI_ADDR_W-1:0]              m_axi_araddr_o,   // address
  output logic [AXI_LEN_W-1:0]               m_axi_arlen_o,    // burst length
  output logic [AXI_SIZE_W-1:0]              m_axi_arsize_o,   // beat size
  output logic [AXI_BURST_W-1:0]             m_axi_arburst_o,  // burst type
  output logic                               m_axi_arlock_o,   // exclusive
  output logic [AXI_CACHE_W-1:0]             m_axi_arcache_o,  // cache attributes
  output logic [AXI_PROT_W-1:0]              m_axi_arprot_o,   // protection
  output logic [AXI_QOS_W-1:0]               m_axi_arqos_o,    // quality of service
  // master: read data channel
  input  logic                               m_axi_rvalid_i,   // valid
  output logic                               m_axi_rready_o,   // ready
  input  logic [AXI_ID_W-1:0]                m_axi_rid_i,      // ID
  input  logic [AXI_DATA_W-1:0]              m_axi_rdata_i,    // data
  input  logic [AXI_RESP_W-1:0]              m_axi_rresp_i,    // response
  input  logic                               m_axi_rlast_i,    // last beat
  // interrupts (system domain, levels)
  output logic                               irq_trigger_o,    // trigger
  output logic                               irq_sink_o,       // sink threshold
  output logic                               irq_error_o       // error
);

  localparam int unsigned NS = NUM_CORES + NUM_TAPS + 1;  // funnel inputs
  localparam int unsigned W = FUNNEL_W;
  localparam int unsigned NB_W = $clog2(W / 8) + 1;
  localparam int unsigned NUM_TRACE_FRAMES = 3;  // frames 1, 2, 3

  // ---- parameter checks ----------------------------------------------------------------
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : g_check_cores
    $error("idl_dts: NUM_CORES must be 1 to 4");
  end
  if (RETIRE_WIDTH < 1 || RETIRE_WIDTH > 2) begin : g_check_retire
    $error("idl_dts: RETIRE_WIDTH must be 1 or 2");
  end
  if (NUM_TAPS < 1 || NUM_TAPS > MAX_TAPS) begin : g_check_taps
    $error("idl_dts: NUM_TAPS must be 1 to 4");
  end
  if (DICT_ENTRIES < 2 || DICT_ENTRIES > 64 || (DICT_ENTRIES & (DICT_ENTRIES - 1)) != 0)
  begin : g_check_dict
    $error("idl_dts: DICT_ENTRIES must be a power of two from 2 to 64");
  end
  if (FUNNEL_W != 32 && FUNNEL_W != 64) begin : g_check_funnel
    $error("idl_dts: FUNNEL_W must be 32 or 64");
  end
  if (SINK_BYTES < 1024 || (SINK_BYTES & (SINK_BYTES - 1)) != 0) begin : g_check_sink
    $error("idl_dts: SINK_BYTES must be a power of two of at least 1024");
  end
  if (MAX_OUTSTANDING < 1 || MAX_OUTSTANDING > 16) begin : g_check_outstanding
    $error("idl_dts: MAX_OUTSTANDING must be 1 to 16");
  end
  if (HIST_BINS < 2 || HIST_BINS > 16) begin : g_check_hist
    $error("idl_dts: HIST_BINS must be 2 to 16");
  end

  // ---- reset synchronizers -------------------------------------------------------------
  logic          sys_rst_n;
  logic          trace_rst_n;
  logic [NC-1:0] core_rst_n;

  idl_rst_sync u_rst_sync_sys (
    .clk_i      (sys_clk_i),
    .rst_ni     (rst_ni),
    .test_mode_i(dft_test_mode_i),
    .rst_no     (sys_rst_n)
  );

  idl_rst_sync u_rst_sync_trace (
    .clk_i      (trace_clk_i),
    .rst_ni     (rst_ni),
    .test_mode_i(dft_test_mode_i),
    .rst_no     (trace_rst_n)
  );

  // TCK domain: TRST* resets the TAP and the port's TCK side; rst_ni resets the TCK side of
  // the debug-access crossing (both sides of the cell reset together).
  logic tck_rst_n;
  logic tck_sys_rst_n;

  idl_rst_sync u_rst_sync_tck (
    .clk_i      (jtag_tck_i),
    .rst_ni     (jtag_trst_ni),
    .test_mode_i(dft_test_mode_i),
    .rst_no     (tck_rst_n)
  );

  idl_rst_sync u_rst_sync_tck_sys (
    .clk_i      (jtag_tck_i),
    .rst_ni     (rst_ni),
    .test_mode_i(dft_test_mode_i),
    .rst_no     (tck_sys_rst_n)
  );

  for (genvar i = 0; i < NC; i++) begin : g_rst_sync_core
    idl_rst_sync u_rst_sync (
      .clk_i      (core_clk_i[i]),
      .rst_ni     (rst_ni),
      .test_mode_i(dft_test_mode_i),
      .rst_no     (core_rst_n[i])
    );
  end

  // ---- clocks of the units (region "power and clock controller" drives them) ----------
  // Every unit runs on these; the reset synchronizers, the TAP and the always-on part of the
  // power controller run on the input clocks.
  logic [NC-1:0] core_gclk;   // core clock per core, after the subsystem root gate
  logic          sys_gclk;    // system clock, after the subsystem root gate
  logic          trace_gclk;  // trace clock, after the subsystem root gate
  logic          sink_gclk;   // on-chip sink clock, after its idle gate (from trace_gclk)
  logic          msink_gclk;  // memory sink clock, after its idle gate (from sys_gclk)
  // Power-controller outputs used by the units above its region.
  logic [NC-1:0][RW-1:0] rt_valid_iso;    // retirement valid, isolated while quiesced
  logic [NS-1:0]         pwr_flush_req;   // flush of funnel input k with SYNC (trace pulse)
  logic                  ts_stop;         // timestamp holds while the subsystem is stopped
  logic                  apb_penable_pwr; // PENABLE to the APB slave (setup after a wake)
  logic [NC-1:0]         core_cg_force;   // keep instruction encoder i's gate open (core i)
  logic                  sys_cg_force;    // keep the bus encoders' gates open (system)

  // ---- register path (system domain) ---------------------------------------------------
  // System-domain frames of built units, per SYSF_* index (idl_pkg). A unit sets its bits
  // here in the change that builds it; the other entries are tied off below.
  localparam logic [NUM_SYS_FRAMES-1:0] SYS_PRESENT =
      NUM_SYS_FRAMES'((1 << SYSF_MSINK) | (1 << SYSF_TRIG) | (1 << SYSF_SYSSRC) | (1 << SYSF_DAP)
                      | (1 << SYSF_PWR)
                      | (1 << SYSF_CTM)
                      | (((1 << NT) - 1) << SYSF_BTE0)    // bus encoders of the taps
  | (((1 << NT) - 1) << SYSF_PMU0));  // monitors of the taps

  idl_reg_if #(.AW(FRAME_OFS_W)) trace_regs[NUM_TRACE_FRAMES] ();  // frames 1, 2, 3
  idl_reg_if #(.AW(FRAME_OFS_W)) core_regs[NC] ();  // frames 16 + i
  idl_reg_if #(.AW(FRAME_OFS_W)) sys_regs[NUM_SYS_FRAMES] ();  // system frames (SYSF_*)
  idl_reg_if #(.AW(APB_ADDR_W)) dap_bus ();  // debug-access host into the arbiter
  logic sink_thresh;  // trace domain level
  // frame-0 events of system-domain units
  logic evt_trigger;
  logic evt_ctm;  // cross-trigger channel routed to the interrupt (pulse)
  logic trig;  // system-domain trigger pulse of idl_trig, to the memory sink and frame 0
  logic evt_msink;
  logic err_msink;
  logic err_msink_prot;  // memory sink protocol error (pulse)
  logic err_tap;
  logic err_dap;  // debug-access operation failed or refused (pulse)

  idl_reg_top #(
    .NUM_CORES      (NUM_CORES),
    .RETIRE_WIDTH   (RETIRE_WIDTH),
    .NUM_TAPS       (NUM_TAPS),
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (DICT_ENTRIES),
    .FUNNEL_W       (FUNNEL_W),
    .SINK_BYTES     (SINK_BYTES),
    .HIST_BINS      (HIST_BINS),
    .SYS_PRESENT    (SYS_PRESENT)
  ) u_reg_top (
    .clk_i        (sys_gclk),
    .rst_ni       (sys_rst_n),
    .apb_psel_i   (apb_psel_i),
    .apb_penable_i(apb_penable_pwr),
    .apb_pwrite_i (apb_pwrite_i),
    .apb_paddr_i  (apb_paddr_i),
    .apb_pwdata_i (apb_pwdata_i),
    .apb_pstrb_i  (apb_pstrb_i),
    .apb_pprot_i  (apb_pprot_i),
    .apb_prdata_o (apb_prdata_o),
    .apb_pready_o (apb_pready_o),
    .apb_pslverr_o(apb_pslverr_o),
    .irq_trigger_o(irq_trigger_o),
    .irq_sink_o   (irq_sink_o),
    .irq_error_o  (irq_error_o),
    .evt_trigger_i(evt_trigger),
    .evt_ctm_i    (evt_ctm),
    .evt_msink_i  (evt_msink),
    .err_msink_i  (err_msink),
    .err_tap_i    (err_tap),
    .err_dap_i    (err_dap),
    .err_msink_prot_i(err_msink_prot),
    .dap          (dap_bus),
    .sys_regs     (sys_regs),
    .trace_clk_i  (trace_gclk),
    .trace_rst_ni (trace_rst_n),
    .trace_regs   (trace_regs),
    .sink_thresh_i(sink_thresh),
    .core_clk_i   (core_gclk),
    .core_rst_ni  (core_rst_n),
    .core_regs    (core_regs)
  );

  // ---- trace domain: timestamp, funnel, on-chip sink -----------------------------------
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(NS)
  ) fun_in ();
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) fun_out ();

  logic [TS_W-1:0] ts;               // trace-domain count (no consumer yet)
  logic [TS_W-1:0] ts_gray;          // Gray register, crosses to every source domain
  logic [NS-1:0]   src_flush_req;    // flush pulse per funnel input
  logic [NS-1:0]   src_flush_sync;   // flush SYNC flag per funnel input
  logic [NS-1:0]   src_flush_busy;   // flush with SYNC not yet in the source domain
  logic [NS-1:0]   pwr_flush_done;
  logic            sink_flush_req;
  logic            sink_flush_done;
  logic            funnel_empty;
  logic            sink_idle;
  logic            core_fifo_valid[NC];
  logic [W-1:0]    core_fifo_data[NC];
  logic [NB_W-1:0] core_fifo_nbytes[NC];
  logic            core_fifo_eop[NC];
  logic            core_fifo_marker[NC];
  logic            core_idle[NC];
  logic            tap_fifo_valid[NT];
  logic [W-1:0]    tap_fifo_data[NT];
  logic [NB_W-1:0] tap_fifo_nbytes[NT];
  logic            tap_fifo_eop[NT];
  logic            tap_fifo_marker[NT];
  logic            sys_fifo_valid;   // system source into funnel input NS-1
  logic [W-1:0]    sys_fifo_data;
  logic [NB_W-1:0] sys_fifo_nbytes;
  logic            sys_fifo_eop;
  logic            sys_fifo_marker;
  logic            sink_trig;        // trigger, trace domain

  idl_ts_gen u_ts_gen (
    .clk_i    (trace_gclk),
    .rst_ni   (trace_rst_n),
    .regs     (trace_regs[FRAME_TS-1]),
    .stop_i   (ts_stop),
    .ts_o     (ts),
    .ts_gray_o(ts_gray)
  );

  // Funnel input k: core k, then the taps, then the system source (no word until built).
  always_comb begin
    for (int unsigned k = 0; k < NS; k++) begin
      fun_in.valid[k]  = 1'b0;
      fun_in.data[k]   = '0;
      fun_in.nbytes[k] = '0;
      fun_in.eop[k]    = 1'b0;
      fun_in.marker[k] = 1'b0;
    end
    for (int unsigned i = 0; i < NC; i++) begin
      fun_in.valid[i]  = core_fifo_valid[i];
      fun_in.data[i]   = core_fifo_data[i];
      fun_in.nbytes[i] = core_fifo_nbytes[i];
      fun_in.eop[i]    = core_fifo_eop[i];
      fun_in.marker[i] = core_fifo_marker[i];
    end
    for (int unsigned j = 0; j < NT; j++) begin
      fun_in.valid[NC+j]  = tap_fifo_valid[j];
      fun_in.data[NC+j]   = tap_fifo_data[j];
      fun_in.nbytes[NC+j] = tap_fifo_nbytes[j];
      fun_in.eop[NC+j]    = tap_fifo_eop[j];
      fun_in.marker[NC+j] = tap_fifo_marker[j];
    end
    fun_in.valid[NS-1]  = sys_fifo_valid;
    fun_in.data[NS-1]   = sys_fifo_data;
    fun_in.nbytes[NS-1] = sys_fifo_nbytes;
    fun_in.eop[NS-1]    = sys_fifo_eop;
    fun_in.marker[NS-1] = sys_fifo_marker;
  end

  // Every source is built.
  localparam logic [NS-1:0] FUNNEL_SRC_PRESENT = {1'b1, {NT{1'b1}}, {NC{1'b1}}};

  idl_funnel #(
    .NUM_CORES  (NUM_CORES),
    .NUM_TAPS   (NUM_TAPS),
    .W          (W),
    .SRC_PRESENT(FUNNEL_SRC_PRESENT)
  ) u_funnel (
    .clk_i            (trace_gclk),
    .rst_ni           (trace_rst_n),
    .in               (fun_in),
    .out              (fun_out),
    .regs             (trace_regs[FRAME_FUNNEL-1]),
    .src_flush_req_o  (src_flush_req),
    .src_flush_sync_o (src_flush_sync),
    .sink_flush_req_i (sink_flush_req),
    .sink_flush_done_o(sink_flush_done),
    .pwr_flush_req_i  (pwr_flush_req),
    .pwr_flush_done_o (pwr_flush_done),
    .empty_o          (funnel_empty)
  );

  // The replicator (region "memory sink and replicator" below) sits between the funnel and
  // both sinks; the on-chip sink takes its words from sram_in.
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) sram_in ();
  logic sram_flush_req;   // on-chip sink stop, to the replicator
  logic sram_flush_done;

  idl_sink_sram #(
    .W         (W),
    .SINK_BYTES(SINK_BYTES)
  ) u_sink_sram (
    .clk_i       (sink_gclk),
    .rst_ni      (trace_rst_n),
    .in          (sram_in),
    .trig_i      (sink_trig),
    .regs        (trace_regs[FRAME_SINK-1]),
    .flush_req_o (sram_flush_req),
    .flush_done_i(sram_flush_done),
    .thresh_o    (sink_thresh),
    .idle_o      (sink_idle)
  );

  // ---- core domains --------------------------------------------------------------------
  for (genvar i = 0; i < NC; i++) begin : g_core
    idl_core_trace #(
      .RETIRE_WIDTH(RETIRE_WIDTH),
      .DICT_ENTRIES(DICT_ENTRIES),
      .W           (W)
    ) u_core_trace (
      .clk_i        (core_gclk[i]),
      .rst_ni       (core_rst_n[i]),
      .scan_en_i    (dft_scan_en_i),
      .cg_force_i   (core_cg_force[i]),
      .rt_valid_i   (rt_valid_iso[i]),
      .rt_pc_i      (rt_pc_i[i]),
      .rt_itype_i   (rt_itype_i[i]),
      .rt_priv_i    (rt_priv_i[i]),
      .rt_cause_i   (rt_cause_i[i]),
      .regs         (core_regs[i]),
      .idle_o       (core_idle[i]),
      .trace_clk_i  (trace_gclk),
      .trace_rst_ni (trace_rst_n),
      .ts_gray_i    (ts_gray),
      .flush_req_i  (src_flush_req[i]),
      .flush_sync_i (src_flush_sync[i]),
      .flush_sync_busy_o(src_flush_busy[i]),
      .fifo_valid_o (core_fifo_valid[i]),
      .fifo_ready_i (fun_in.ready[i]),
      .fifo_data_o  (core_fifo_data[i]),
      .fifo_nbytes_o(core_fifo_nbytes[i]),
      .fifo_eop_o   (core_fifo_eop[i]),
      .fifo_marker_o(core_fifo_marker[i])
    );
  end

  // ---- system-domain frames of units not built: never requested, tied off ---------------
  for (genvar k = 0; k < NUM_SYS_FRAMES; k++) begin : g_sys_frame_tie
    if (!SYS_PRESENT[k]) begin : g_tie
      assign sys_regs[k].ack   = 1'b0;
      assign sys_regs[k].rdata = '0;
      assign sys_regs[k].err   = 1'b0;
      logic unused_req;
      assign unused_req = ^{sys_regs[k].req, sys_regs[k].we, sys_regs[k].addr,
                            sys_regs[k].wdata, sys_regs[k].wstrb};
    end
  end

  // ---- system-domain timestamp, shared by every system-domain source -------------------
  logic [TS_W-1:0] sys_ts;  // timestamp in the system domain

  idl_ts_sync u_ts_sync_sys (
    .clk_i    (sys_gclk),
    .rst_ni   (sys_rst_n),
    .ts_gray_i(ts_gray),
    .ts_o     (sys_ts)
  );

  // ---- bus trace: one tracker, encoder, packetizer and FIFO per tap --------------------
  logic [NT-1:0] tap_err;   // orphan-response pulse per tap (system domain)
  logic [NT-1:0] tap_idle;  // encoder, packetizer and monitor idle per tap
  // Monitor events per tap, in the trigger unit's order (doc/trig.rst): bit 4j + w window w
  // hit, bit 4j + 3 latency above its threshold.
  logic [4*NT-1:0] mon_evt;
  logic [NT-1:0]   mon_cnt_ovf;  // counter overflow pulse per tap (no consumer yet)

  for (genvar j = 0; j < NT; j++) begin : g_tap
    idl_axi_if tap_if ();
    idl_axi_evt_if tap_evt ();

    assign tap_if.awvalid = tap_awvalid_i[j];
    assign tap_if.awready = tap_awready_i[j];
    assign tap_if.awid    = tap_awid_i[j];
    assign tap_if.awaddr  = tap_awaddr_i[j];
    assign tap_if.awlen   = tap_awlen_i[j];
    assign tap_if.awsize  = tap_awsize_i[j];
    assign tap_if.awburst = tap_awburst_i[j];
    assign tap_if.awlock  = tap_awlock_i[j];
    assign tap_if.awcache = tap_awcache_i[j];
    assign tap_if.awprot  = tap_awprot_i[j];
    assign tap_if.awqos   = tap_awqos_i[j];
    assign tap_if.wvalid  = tap_wvalid_i[j];
    assign tap_if.wready  = tap_wready_i[j];
    assign tap_if.wdata   = tap_wdata_i[j];
    assign tap_if.wstrb   = tap_wstrb_i[j];
    assign tap_if.wlast   = tap_wlast_i[j];
    assign tap_if.bvalid  = tap_bvalid_i[j];
    assign tap_if.bready  = tap_bready_i[j];
    assign tap_if.bid     = tap_bid_i[j];
    assign tap_if.bresp   = tap_bresp_i[j];
    assign tap_if.arvalid = tap_arvalid_i[j];
    assign tap_if.arready = tap_arready_i[j];
    assign tap_if.arid    = tap_arid_i[j];
    assign tap_if.araddr  = tap_araddr_i[j];
    assign tap_if.arlen   = tap_arlen_i[j];
    assign tap_if.arsize  = tap_arsize_i[j];
    assign tap_if.arburst = tap_arburst_i[j];
    assign tap_if.arlock  = tap_arlock_i[j];
    assign tap_if.arcache = tap_arcache_i[j];
    assign tap_if.arprot  = tap_arprot_i[j];
    assign tap_if.arqos   = tap_arqos_i[j];
    assign tap_if.rvalid  = tap_rvalid_i[j];
    assign tap_if.rready  = tap_rready_i[j];
    assign tap_if.rid     = tap_rid_i[j];
    assign tap_if.rdata   = tap_rdata_i[j];
    assign tap_if.rresp   = tap_rresp_i[j];
    assign tap_if.rlast   = tap_rlast_i[j];

    idl_tap_trace #(
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .DICT_ENTRIES   (DICT_ENTRIES),
      .W              (W),
      .HIST_BINS      (HIST_BINS)
    ) u_tap_trace (
      .clk_i        (sys_gclk),
      .rst_ni       (sys_rst_n),
      .scan_en_i    (dft_scan_en_i),
      .cg_force_i   (sys_cg_force),
      .tap          (tap_if),
      .regs          (sys_regs[SYSF_BTE0+j]),
      .pmu_regs      (sys_regs[SYSF_PMU0+j]),
      .ts_i          (sys_ts),
      .evt_o         (tap_evt),
      .err_tap_o     (tap_err[j]),
      .mon_win_hit_o (mon_evt[4*j+:NUM_WIN]),
      .mon_lat_over_o(mon_evt[4*j+3]),
      .mon_cnt_ovf_o (mon_cnt_ovf[j]),
      .idle_o       (tap_idle[j]),
      .trace_clk_i  (trace_gclk),
      .trace_rst_ni (trace_rst_n),
      .flush_req_i  (src_flush_req[NC+j]),
      .flush_sync_i (src_flush_sync[NC+j]),
      .flush_sync_busy_o(src_flush_busy[NC+j]),
      .fifo_valid_o (tap_fifo_valid[j]),
      .fifo_ready_i (fun_in.ready[NC+j]),
      .fifo_data_o  (tap_fifo_data[j]),
      .fifo_nbytes_o(tap_fifo_nbytes[j]),
      .fifo_eop_o   (tap_fifo_eop[j]),
      .fifo_marker_o(tap_fifo_marker[j])
    );

    // The monitor inside idl_tap_trace takes the events; this copy has no other user.
    logic unused_evt;
    assign unused_evt = ^{tap_evt.rd_start_valid, tap_evt.rd_start_txn,
                          tap_evt.rd_start_tracked, tap_evt.rd_done_valid, tap_evt.rd_done_txn,
                          tap_evt.rd_done_bytes, tap_evt.rd_done_resp, tap_evt.rd_done_lat,
                          tap_evt.rd_orphan, tap_evt.rd_preen, tap_evt.rd_occ,
                          tap_evt.rd_burst_open, tap_evt.wr_done_early, tap_evt.wr_preen,
                          tap_evt.wr_start_valid, tap_evt.wr_start_txn,
                          tap_evt.wr_start_tracked, tap_evt.wr_done_valid, tap_evt.wr_done_txn,
                          tap_evt.wr_done_bytes, tap_evt.wr_done_resp, tap_evt.wr_done_lat,
                          tap_evt.wr_orphan, tap_evt.wr_occ, tap_evt.wr_burst_open};
  end

  assign err_tap = |tap_err;

  // ---- memory sink and replicator -----------------------------------------------------
  // Trace domain: idl_repl forks the funnel words to the on-chip sink and to the FIFO of the
  // memory sink and merges the two stop flushes. The FIFO carries {marker, word}; the memory
  // sink's capture level and stop pulse cross back through idl_sync_2ff and idl_sync_pulse.
  localparam int unsigned MSINK_FIFO_DEPTH = 16;
  localparam int unsigned MSINK_FIFO_W = W + 1;  // {marker, data}
  localparam logic [AXI_ID_W-1:0] MSINK_AXI_ID = '0;  // AWID of the memory sink

  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) msink_tx ();  // replicator to the FIFO (trace domain)
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) msink_rx ();  // FIFO to the memory sink (system domain)
  idl_axi_if m_axi ();

  logic                      msink_capture;       // system domain level
  logic                      msink_capture_trace; // synchronized into the trace domain
  logic                      msink_flush_req;     // system domain pulse
  logic                      msink_flush_busy;
  logic                      msink_flush_trace;   // trace domain pulse
  logic                      msink_idle;
  logic [MSINK_FIFO_W-1:0]   msink_fifo_rdata;
  logic [$clog2(MSINK_FIFO_DEPTH):0] msink_fifo_wr_count;
  logic [$clog2(MSINK_FIFO_DEPTH):0] msink_fifo_rd_count;

  idl_repl #(
    .W(W)
  ) u_repl (
    .clk_i            (trace_gclk),
    .rst_ni           (trace_rst_n),
    .in               (fun_out),
    .sram_out         (sram_in),
    .mem_out          (msink_tx),
    .mem_en_i         (msink_capture_trace),
    .sram_flush_req_i (sram_flush_req),
    .sram_flush_done_o(sram_flush_done),
    .mem_flush_req_i  (msink_flush_trace),
    .fun_flush_req_o  (sink_flush_req),
    .fun_flush_done_i (sink_flush_done)
  );

  idl_fifo_async #(
    .W    (MSINK_FIFO_W),
    .DEPTH(MSINK_FIFO_DEPTH)
  ) u_msink_fifo (
    .wr_clk_i  (trace_gclk),
    .wr_rst_ni (trace_rst_n),
    .wr_valid_i(msink_tx.valid[0]),
    .wr_ready_o(msink_tx.ready[0]),
    .wr_data_i ({msink_tx.marker[0], msink_tx.data[0]}),
    .wr_count_o(msink_fifo_wr_count),
    .rd_clk_i  (sys_gclk),
    .rd_rst_ni (sys_rst_n),
    .rd_valid_o(msink_rx.valid[0]),
    .rd_ready_i(msink_rx.ready[0]),
    .rd_data_o (msink_fifo_rdata),
    .rd_count_o(msink_fifo_rd_count)
  );

  // The memory sink reads data and marker only; the funnel's words are full.
  assign msink_rx.data[0]   = msink_fifo_rdata[W-1:0];
  assign msink_rx.marker[0] = msink_fifo_rdata[W];
  assign msink_rx.eop[0]    = msink_fifo_rdata[W];
  assign msink_rx.nbytes[0] = msink_fifo_rdata[W] ? '0 : NB_W'(W / 8);

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b0)
  ) u_sync_msink_capture (
    .clk_i (trace_gclk),
    .rst_ni(trace_rst_n),
    .d_i   (msink_capture),
    .q_o   (msink_capture_trace)
  );

  // One stop is pending at a time and the next needs a new capture, so the pulse
  // synchronizer is never busy at a request (its busy output is checked by its binder).
  idl_sync_pulse u_sync_msink_flush (
    .src_clk_i  (sys_gclk),
    .src_rst_ni (sys_rst_n),
    .src_pulse_i(msink_flush_req),
    .src_busy_o (msink_flush_busy),
    .dst_clk_i  (trace_gclk),
    .dst_rst_ni (trace_rst_n),
    .dst_pulse_o(msink_flush_trace)
  );

  idl_sink_mem #(
    .W     (W),
    .AXI_ID(MSINK_AXI_ID)
  ) u_sink_mem (
    .clk_i      (msink_gclk),
    .rst_ni     (sys_rst_n),
    .in         (msink_rx),
    .trig_i     (trig),
    .regs       (sys_regs[SYSF_MSINK]),
    .m_axi      (m_axi),
    .flush_req_o(msink_flush_req),
    .capture_o  (msink_capture),
    .thresh_o   (evt_msink),
    .err_o      (err_msink),
    .prot_err_o (err_msink_prot),
    .idle_o     (msink_idle)
  );

  // AXI4 master ports
  assign m_axi_awvalid_o = m_axi.awvalid;
  assign m_axi.awready   = m_axi_awready_i;
  assign m_axi_awid_o    = m_axi.awid;
  assign m_axi_awaddr_o  = m_axi.awaddr;
  assign m_axi_awlen_o   = m_axi.awlen;
  assign m_axi_awsize_o  = m_axi.awsize;
  assign m_axi_awburst_o = m_axi.awburst;
  assign m_axi_awlock_o  = m_axi.awlock;
  assign m_axi_awcache_o = m_axi.awcache;
  assign m_axi_awprot_o  = m_axi.awprot;
  assign m_axi_awqos_o   = m_axi.awqos;
  assign m_axi_wvalid_o  = m_axi.wvalid;
  assign m_axi.wready    = m_axi_wready_i;
  assign m_axi_wdata_o   = m_axi.wdata;
  assign m_axi_wstrb_o   = m_axi.wstrb;
  assign m_axi_wlast_o   = m_axi.wlast;
  assign m_axi.bvalid    = m_axi_bvalid_i;
  assign m_axi_bready_o  = m_axi.bready;
  assign m_axi.bid       = m_axi_bid_i;
  assign m_axi.bresp     = m_axi_bresp_i;
  assign m_axi_arvalid_o = m_axi.arvalid;
  assign m_axi.arready   = m_axi_arready_i;
  assign m_axi_arid_o    = m_axi.arid;
  assign m_axi_araddr_o  = m_axi.araddr;
  assign m_axi_arlen_o   = m_axi.arlen;
  assign m_axi_arsize_o  = m_axi.arsize;
  assign m_axi_arburst_o = m_axi.arburst;
  assign m_axi_arlock_o  = m_axi.arlock;
  assign m_axi_arcache_o = m_axi.arcache;
  assign m_axi_arprot_o  = m_axi.arprot;
  assign m_axi_arqos_o   = m_axi.arqos;
  assign m_axi.rvalid    = m_axi_rvalid_i;
  assign m_axi_rready_o  = m_axi.rready;
  assign m_axi.rid       = m_axi_rid_i;
  assign m_axi.rdata     = m_axi_rdata_i;
  assign m_axi.rresp     = m_axi_rresp_i;
  assign m_axi.rlast     = m_axi_rlast_i;

  logic unused_msink;
  assign unused_msink = ^{msink_flush_busy, msink_idle, msink_fifo_wr_count, msink_fifo_rd_count};

  // ---- trigger unit and system message source -----------------------------------------
  // The comparator hit pulses and the trigger feed the cross-trigger matrix (region below),
  // whose channels come back as ext_trig_i; its run-control events go to the system source.
  logic [NUM_CTI_CH-1:0]              ctm_ext_trig;       // channel pulses to the trigger
  logic [NC-1:0]                      ctm_halted_evt;     // core i halted, to the source
  logic [NC-1:0]                      ctm_resumed_evt;    // core i resumed, to the source
  logic [NC-1:0][NUM_CMP-1:0]         trig_cmp_hit_core;  // core i domain, for the matrix
  logic [NUM_CMP-1:0]                 trig_cmp_hit_sys;   // system domain, for the matrix
  logic [7:0]                         trig_cause;
  logic                               trig_seq_chg;
  logic [7:0]                         trig_seq_byte;
  logic [idl_trig_pkg::TSTATE_W-1:0]  trig_state;
  logic                               sys_src_idle;

  idl_trig #(
    .NUM_CORES   (NUM_CORES),
    .RETIRE_WIDTH(RETIRE_WIDTH),
    .NUM_TAPS    (NUM_TAPS)
  ) u_trig (
    .sys_clk_i     (sys_gclk),
    .sys_rst_ni    (sys_rst_n),
    .scan_en_i     (dft_scan_en_i),
    .regs          (sys_regs[SYSF_TRIG]),
    .core_clk_i    (core_gclk),
    .core_rst_ni   (core_rst_n),
    .rt_valid_i    (rt_valid_iso),
    .rt_pc_i       (rt_pc_i),
    .rt_itype_i    (rt_itype_i),
    .tap_arvalid_i (tap_arvalid_i),
    .tap_arready_i (tap_arready_i),
    .tap_araddr_i  (tap_araddr_i),
    .tap_awvalid_i (tap_awvalid_i),
    .tap_awready_i (tap_awready_i),
    .tap_awaddr_i  (tap_awaddr_i),
    .tap_rvalid_i  (tap_rvalid_i),
    .tap_rready_i  (tap_rready_i),
    .tap_rdata_i   (tap_rdata_i),
    .tap_wvalid_i  (tap_wvalid_i),
    .tap_wready_i  (tap_wready_i),
    .tap_wdata_i   (tap_wdata_i),
    .ext_trig_i    (ctm_ext_trig),
    .mon_evt_i     (mon_evt),
    .cmp_hit_core_o(trig_cmp_hit_core),
    .cmp_hit_sys_o (trig_cmp_hit_sys),
    .trig_o        (trig),
    .trig_cause_o  (trig_cause),
    .seq_chg_o     (trig_seq_chg),
    .seq_byte_o    (trig_seq_byte),
    .state_o       (trig_state),
    .trace_clk_i   (trace_gclk),
    .trace_rst_ni  (trace_rst_n),
    .sink_trig_o   (sink_trig)
  );

  assign evt_trigger = trig;

  idl_sys_trace #(
    .NUM_CORES(NUM_CORES),
    .W        (W)
  ) u_sys_trace (
    .sys_clk_i    (sys_gclk),
    .sys_rst_ni   (sys_rst_n),
    .regs         (sys_regs[SYSF_SYSSRC]),
    .ts_i         (sys_ts),
    .trig_i       (trig),
    .trig_cause_i (trig_cause),
    .seq_chg_i    (trig_seq_chg),
    .seq_byte_i   (trig_seq_byte),
    .trig_state_i (trig_state),
    .rc_halted_i  (ctm_halted_evt),
    .rc_resumed_i (ctm_resumed_evt),
    .idle_o       (sys_src_idle),
    .trace_clk_i  (trace_gclk),
    .trace_rst_ni (trace_rst_n),
    .flush_req_i  (src_flush_req[NS-1]),
    .flush_sync_i (src_flush_sync[NS-1]),
    .flush_sync_busy_o(src_flush_busy[NS-1]),
    .fifo_valid_o (sys_fifo_valid),
    .fifo_ready_i (fun_in.ready[NS-1]),
    .fifo_data_o  (sys_fifo_data),
    .fifo_nbytes_o(sys_fifo_nbytes),
    .fifo_eop_o   (sys_fifo_eop),
    .fifo_marker_o(sys_fifo_marker)
  );

  // ---- debug access: TAP and port (TCK, system), frame 9 (system) ---------------------
  logic                  jtag_active;    // TCK level: operation pending or power-up request
  logic                  dap_pwrup_req;  // power-up request, system domain (frame 9)
  logic                  dap_pwrup;      // power-up request, TCK register (power controller)
  logic                  dap_pwrup_ack;  // power-up acknowledge, trace always-on register
  logic                  dap_en;
  logic                  dap_access;
  logic                  dap_err_bus;
  logic                  dap_err_refused;
  logic [APB_ADDR_W-1:0] dap_err_addr;
  logic                  dap_err_we;

  idl_dap #(
    .IDCODE(JTAG_IDCODE)
  ) u_dap (
    .tck_i         (jtag_tck_i),
    .tck_rst_ni    (tck_rst_n),
    .tck_sys_rst_ni(tck_sys_rst_n),
    .tms_i         (jtag_tms_i),
    .tdi_i         (jtag_tdi_i),
    .tdo_o         (jtag_tdo_o),
    .tdo_oe_o      (jtag_tdo_oe_o),
    .active_o      (jtag_active),
    .pwrup_tck_o   (dap_pwrup),
    .pwrup_ack_i   (dap_pwrup_ack),
    .sys_clk_i     (sys_gclk),
    .sys_rst_ni    (sys_rst_n),
    .bus           (dap_bus),
    .dap_en_i      (dap_en),
    .pwrup_req_o   (dap_pwrup_req),
    .access_o      (dap_access),
    .err_bus_o     (dap_err_bus),
    .err_refused_o (dap_err_refused),
    .err_addr_o    (dap_err_addr),
    .err_we_o      (dap_err_we)
  );

  idl_dap_regs u_dap_regs (
    .clk_i        (sys_gclk),
    .rst_ni       (sys_rst_n),
    .regs         (sys_regs[SYSF_DAP]),
    .dap_en_o     (dap_en),
    .pwrup_req_i  (dap_pwrup_req),
    .access_i     (dap_access),
    .err_bus_i    (dap_err_bus),
    .err_refused_i(dap_err_refused),
    .err_addr_i   (dap_err_addr),
    .err_we_i     (dap_err_we)
  );

  assign err_dap = dap_err_bus | dap_err_refused;  // frame 0 ERR_STATUS[3]

  // ---- interface between the cross-trigger hub and the power controller (system) ------
  // Per core i: the hub is the single arbiter between a halt and a quiesce of that core.
  logic [NC-1:0] pwr_q_req;     // power controller wants to quiesce core i (level, held)
  logic [NC-1:0] ctm_q_grant;   // hub: no halt handshake open, none starts while granted
  logic [NC-1:0] ctm_q_deny;    // hub: a halt handshake is open or pending for core i
  logic [NC-1:0] pwr_q_active;  // core i is quiesced
  logic [NC-1:0] ctm_wake;      // hub: halt request for quiesced core i (raise its QACTIVE)
  logic          ctm_busy;      // hub: a halt, resume or step handshake is open on any core

  // ---- cross-trigger matrix and run control --------------------------------------------
  // The hub (system domain, frame 6) and one run control per core (core domain i, with the
  // crossings of its hits, events, status and commands); doc/ctm.rst.
  logic [NC-1:0][NUM_CMP-1:0]  rc_hit;        // comparator hits of core i, system domain
  logic [NC-1:0]               rc_cmd_valid;  // hub command to core i
  idl_ctm_pkg::rc_cmd_e [NC-1:0] rc_cmd;
  logic [NC-1:0]               rc_cmd_busy;
  logic [NC-1:0]               rc_evt_halted;
  logic [NC-1:0]               rc_evt_step;
  logic [NC-1:0]               rc_evt_resumed;
  idl_ctm_pkg::rc_status_t [NC-1:0] rc_status;

  for (genvar i = 0; i < NC; i++) begin : g_runctl
    idl_runctl #(
      .RETIRE_WIDTH(RETIRE_WIDTH)
    ) u_runctl (
      .clk_i          (core_gclk[i]),
      .rst_ni         (core_rst_n[i]),
      .rt_valid_i     (rt_valid_i[i]),
      .rt_itype_i     (rt_itype_i[i]),
      .cmp_hit_i      (trig_cmp_hit_core[i]),
      .rc_halt_req_o  (rc_halt_req_o[i]),
      .rc_halted_i    (rc_halted_i[i]),
      .rc_resume_req_o(rc_resume_req_o[i]),
      .rc_running_i   (rc_running_i[i]),
      .rc_step_o      (rc_step_o[i]),
      .sys_clk_i      (sys_gclk),
      .sys_rst_ni     (sys_rst_n),
      .cmd_valid_i    (rc_cmd_valid[i]),
      .cmd_i          (rc_cmd[i]),
      .cmd_busy_o     (rc_cmd_busy[i]),
      .hit_o          (rc_hit[i]),
      .evt_halted_o   (rc_evt_halted[i]),
      .evt_step_o     (rc_evt_step[i]),
      .evt_resumed_o  (rc_evt_resumed[i]),
      .status_o       (rc_status[i])
    );
  end

  idl_ctm #(
    .NUM_CORES(NUM_CORES),
    .NUM_TAPS (NUM_TAPS)
  ) u_ctm (
    .clk_i         (sys_gclk),
    .rst_ni        (sys_rst_n),
    .regs          (sys_regs[SYSF_CTM]),
    .cmp_hit_core_i(rc_hit),
    .cmp_hit_sys_i (trig_cmp_hit_sys),
    .trig_i        (trig),
    .mon_ovf_i     (mon_cnt_ovf),
    .cmd_valid_o   (rc_cmd_valid),
    .cmd_o         (rc_cmd),
    .cmd_busy_i    (rc_cmd_busy),
    .evt_halted_i  (rc_evt_halted),
    .evt_step_i    (rc_evt_step),
    .evt_resumed_i (rc_evt_resumed),
    .status_i      (rc_status),
    .halted_evt_o  (ctm_halted_evt),
    .resumed_evt_o (ctm_resumed_evt),
    .ext_trig_o    (ctm_ext_trig),
    .irq_o         (evt_ctm),
    .pwr_q_req_i   (pwr_q_req),
    .pwr_q_active_i(pwr_q_active),
    .q_grant_o     (ctm_q_grant),
    .q_deny_o      (ctm_q_deny),
    .wake_o        (ctm_wake),
    .busy_o        (ctm_busy)
  );

  // ---- power and clock controller ------------------------------------------------------
  // idl_pwr (doc/pwr.rst): root gates of every domain and idle gates of the two sinks, the
  // Q-Channels of the cores and the subsystem (state machines on trace_clk_i), isolation of
  // the core inputs, frame 7. Its always-on parts run on the input clocks.
  logic [NC-1:0] core_idle_v;   // core_idle as a vector
  logic          sink_wake;     // on-chip sink: word, frame access or trigger arriving
  logic          msink_wake;    // memory sink: word, frame access or trigger arriving

  always_comb begin
    for (int unsigned i = 0; i < NC; i++) begin
      core_idle_v[i] = core_idle[i];
    end
  end
  assign sink_wake  = sram_in.valid[0] || trace_regs[FRAME_SINK-1].req || sink_trig;
  assign msink_wake = msink_rx.valid[0] || sys_regs[SYSF_MSINK].req || trig;

  idl_pwr #(
    .NUM_CORES   (NUM_CORES),
    .RETIRE_WIDTH(RETIRE_WIDTH),
    .NUM_TAPS    (NUM_TAPS),
    .MSINK_AXI_ID(MSINK_AXI_ID)
  ) u_pwr (
    .core_clk_i        (core_clk_i),
    .core_rst_ni       (core_rst_n),
    .sys_clk_i         (sys_clk_i),
    .sys_rst_ni        (sys_rst_n),
    .trace_clk_i       (trace_clk_i),
    .trace_rst_ni      (trace_rst_n),
    .scan_en_i         (dft_scan_en_i),
    .core_gclk_o       (core_gclk),
    .sys_gclk_o        (sys_gclk),
    .trace_gclk_o      (trace_gclk),
    .sink_gclk_o       (sink_gclk),
    .msink_gclk_o      (msink_gclk),
    .core_qreq_ni      (core_qreq_ni),
    .core_qaccept_no   (core_qaccept_no),
    .core_qdeny_o      (core_qdeny_o),
    .core_qactive_o    (core_qactive_o),
    .sys_qreq_ni       (sys_qreq_ni),
    .sys_qaccept_no    (sys_qaccept_no),
    .sys_qdeny_o       (sys_qdeny_o),
    .sys_qactive_o     (sys_qactive_o),
    .q_req_o           (pwr_q_req),
    .q_active_o        (pwr_q_active),
    .q_grant_i         (ctm_q_grant),
    .q_deny_i          (ctm_q_deny),
    .wake_i            (ctm_wake),
    .ctm_busy_i        (ctm_busy),
    .flush_req_o       (pwr_flush_req),
    .flush_done_i      (pwr_flush_done),
    .src_flush_i       (src_flush_req & src_flush_sync),
    .src_flush_busy_i  (src_flush_busy),
    .ts_stop_o         (ts_stop),
    .rt_valid_i        (rt_valid_i),
    .rt_valid_o        (rt_valid_iso),
    .rc_halted_i       (rc_halted_i),
    .core_idle_i       (core_idle_v),
    .tap_idle_i        (tap_idle),
    .sys_src_idle_i    (sys_src_idle),
    .msink_idle_i      (msink_idle),
    .funnel_empty_i    (funnel_empty),
    .sink_idle_i       (sink_idle),
    .msink_fifo_empty_i(msink_fifo_wr_count == '0),
    .sink_wake_i       (sink_wake),
    .msink_wake_i      (msink_wake),
    .jtag_active_i     (jtag_active),
    .dap_pwrup_i       (dap_pwrup),
    .dap_pwrup_ack_o   (dap_pwrup_ack),
    .dap_access_i      (dap_access),
    .apb_psel_i        (apb_psel_i),
    .apb_penable_i     (apb_penable_i),
    .apb_penable_o     (apb_penable_pwr),
    .m_awvalid_i       (m_axi.awvalid),
    .m_awready_i       (m_axi.awready),
    .m_wvalid_i        (m_axi.wvalid),
    .m_bvalid_i        (m_axi.bvalid),
    .m_bready_i        (m_axi.bready),
    .m_bid_i           (m_axi.bid),
    .core_cg_force_o   (core_cg_force),
    .sys_cg_force_o    (sys_cg_force),
    .regs              (sys_regs[SYSF_PWR])
  );

  // The trace-domain binary count of the timestamp generator has no consumer (every domain
  // takes the Gray code).
  logic unused_ts;
  assign unused_ts = ^ts;

endmodule
