// idl_dts: top level of the Idyll-DTS debug and trace subsystem (flat ports, doc/integration.rst).
// Function: wiring of the per-domain wrappers, each with flat ports and a layout unit of its
//   own: per core an idl_core_dom (reset synchronizer, timestamp receiver, instruction
//   encoder, source link, run control); idl_sys_dom (system reset synchronizer, per tap an
//   idl_tap_dom, the control plane idl_ctrl_dom with the register top, trigger unit,
//   cross-trigger hub, power controller and system source, the memory sink idl_msink_dom,
//   the debug access idl_dbg_dom in TCK); idl_trace_dom (trace and trace-port reset
//   synchronizers, timestamp generator with the cross-die link, funnel, replicator, on-chip
//   sink, the memory sink's dual-clock FIFO). The other release-2 units are not built: their
//   ports are tied off inside the wrapper where each will sit (outputs 0, inputs unused).
// Clocks: idl_pwr (in idl_ctrl_dom) gates every domain's root clock; core_gclk, sys_gclk,
//   trace_gclk and sink_gclk are its outputs. Every crossing is in a common cell.
// Reset: one idl_rst_sync per clock (test-mode bypass), 2 cycles of its clock to leave.
// Connections: the pins reach the wrapper that uses them unchanged by implicit named
//   connection (.*); every net between wrappers and every indexed pin is explicit.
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
  // release 2 (doc/integration.rst): units not built yet keep their ports tied off
  parameter int unsigned TP_MAX_W        = 16,    // trace port data pins: 4, 8 or 16
  parameter int unsigned DTRACE          = 1,     // data-address trace: 0 or 1
  parameter int unsigned TS_LINK         = 1,     // cross-die timestamp link: 0 or 1
  parameter int unsigned AUTH            = 1,     // authenticated debug unlock: 0 or 1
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
  output logic                               irq_error_o,      // error
  // parallel trace port (tp_clk domain, asynchronous to every other clock)
  input  logic                               tp_clk_i,         // trace port clock (TRACECLKIN)
  output logic [TP_MAX_W-1:0]                tp_data_rise_o,   // data for the rising edge
  output logic [TP_MAX_W-1:0]                tp_data_fall_o,   // data for the falling edge
  output logic                               tp_ctl_rise_o,    // control pin, rising edge
  output logic                               tp_ctl_fall_o,    // control pin, falling edge
  output logic                               tp_clk_en_o,      // forwarded pad clock enable
  // data-address retirement (core i domain), per slot; ignored when DTRACE is 0
  input  logic [NC-1:0][RW-1:0]              rt_mem_valid_i,   // slot is a load or store
  input  logic [NC-1:0][RW-1:0]              rt_mem_store_i,   // store (1) or load (0)
  input  logic [NC-1:0][RW-1:0][1:0]         rt_mem_size_i,    // log2 of the access bytes
  input  logic [NC-1:0][RW-1:0][PC_W-1:0]    rt_mem_addr_i,    // virtual data address
  // cross-die timestamp link (leader outputs in the trace domain; follower inputs async)
  output logic                               ts_link_strobe_o, // leader strobe
  output logic                               ts_link_data_o,   // leader data
  input  logic                               ts_link_strobe_i, // follower strobe
  input  logic                               ts_link_data_i,   // follower data
  // SoC authentication (levels, asynchronous) and random-number port (system domain)
  input  logic                               auth_dbgen_i,     // invasive debug enable
  input  logic                               auth_niden_i,     // non-invasive debug enable
  input  logic                               auth_required_i,  // authentication-required strap
  input  logic [AUTH_KEY_W-1:0]              auth_key_i,       // device key, 128 bits
  input  logic                               rng_valid_i,      // random value valid
  output logic                               rng_ready_o,      // random value taken
  input  logic [AUTH_NONCE_W-1:0]            rng_data_i        // 64-bit random value
);

  localparam int unsigned NS = NUM_CORES + NUM_TAPS + 1;  // funnel inputs
  localparam int unsigned W = FUNNEL_W;
  localparam int unsigned NB_W = $clog2(W / 8) + 1;
  localparam int unsigned NTF = 4;  // trace-domain frames 1, 2, 3 and 10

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
  // The port's active width is programmable down to one pin; the pins built are 4 to 16.
  if (TP_MAX_W != 4 && TP_MAX_W != 8 && TP_MAX_W != 16) begin : g_check_tp_w
    $error("idl_dts: TP_MAX_W must be 4, 8 or 16");
  end
  if (DTRACE > 1) begin : g_check_dtrace
    $error("idl_dts: DTRACE must be 0 or 1");
  end
  if (TS_LINK > 1) begin : g_check_ts_link
    $error("idl_dts: TS_LINK must be 0 or 1");
  end
  if (AUTH > 1) begin : g_check_auth
    $error("idl_dts: AUTH must be 0 or 1");
  end

  // ---- SoC debug authentication inputs (doc/auth.rst) -----------------------------------
  // Without the unit (AUTH = 0) the enables are taken as 1 and the strap as 0: the block of
  // the first release.
  logic auth_dbgen;     // invasive debug enable, to the hub and every run control
  logic auth_niden;     // non-invasive debug enable, to every trace source and monitor
  logic auth_required;  // authentication required, to the unit

  assign auth_dbgen    = (AUTH != 0) ? auth_dbgen_i : 1'b1;
  assign auth_niden    = (AUTH != 0) ? auth_niden_i : 1'b1;
  assign auth_required = (AUTH != 0) ? auth_required_i : 1'b0;

  // ---- nets between the wrappers -------------------------------------------------------
  // clocks after the root gates (idl_pwr) and synchronized resets
  logic [NC-1:0]                     core_gclk;         // core clock per core
  logic                              sys_gclk;          // system clock
  logic                              trace_gclk;        // trace clock
  logic                              sink_gclk;         // on-chip sink's idle gate
  logic [NC-1:0]                     core_rst_n;        // core domain resets
  logic                              sys_rst_n;         // system domain reset
  logic                              trace_rst_n;       // trace domain reset
  // core domains and the system domain
  logic [NC-1:0][RW-1:0]             rt_valid_iso;      // retirement valid, isolated
  logic [NC-1:0]                     core_reg_req;      // frame 16 + i, after its bridge
  logic [NC-1:0]                     core_reg_we;
  logic [NC-1:0][FRAME_OFS_W-1:0]    core_reg_addr;
  logic [NC-1:0][REG_DATA_W-1:0]     core_reg_wdata;
  logic [NC-1:0][REG_STRB_W-1:0]     core_reg_wstrb;
  logic [NC-1:0]                     core_reg_ack;
  logic [NC-1:0][REG_DATA_W-1:0]     core_reg_rdata;
  logic [NC-1:0]                     core_reg_err;
  logic [NC-1:0]                     rc_cmd_valid;      // hub command to core i
  idl_ctm_pkg::rc_cmd_e [NC-1:0]     rc_cmd;
  logic [NC-1:0]                     rc_cmd_busy;
  logic [NC-1:0][NUM_CMP-1:0]        rc_hit;            // comparator hits, system domain
  logic [NC-1:0]                     rc_evt_halted;
  logic [NC-1:0]                     rc_evt_step;
  logic [NC-1:0]                     rc_evt_resumed;
  idl_ctm_pkg::rc_status_t [NC-1:0]  rc_status;
  logic [NC-1:0][NUM_CMP-1:0]        cmp_hit_core;      // comparator hits, core i domain
  logic [1:0]                        seq_state;         // sequencer state, system domain
  logic [NC-1:0]                     core_cg_force;     // keep encoder i's gate open
  logic [NC-1:0]                     core_idle;         // encoder and packetizer idle
  // funnel inputs (trace domain): core k, then the taps, then the system source
  logic [NS-1:0]                     src_valid;
  logic [NS-1:0]                     src_ready;
  logic [NS-1:0][W-1:0]              src_data;
  logic [NS-1:0][NB_W-1:0]           src_nbytes;
  logic [NS-1:0]                     src_eop;
  logic [NS-1:0]                     src_marker;
  logic [NS-1:0]                     src_flush_req;     // flush pulse per funnel input
  logic [NS-1:0]                     src_flush_sync;    // flush SYNC flag per funnel input
  logic [NC-1:0]                     core_flush_busy;   // SYNC flush not yet in core i
  logic [TS_W-1:0]                   ts_gray;           // Gray timestamp, to every domain
  logic                              ts_jump;           // jump flag beside the Gray code
  logic                              ts_lock_loss;      // toggles: link lock lost (trace)
  // trace domain and the system domain
  logic [NTF-1:0]                    treg_req;          // frames 1, 2, 3, 10, after bridges
  logic [NTF-1:0]                    treg_we;
  logic [NTF-1:0][FRAME_OFS_W-1:0]   treg_addr;
  logic [NTF-1:0][REG_DATA_W-1:0]    treg_wdata;
  logic [NTF-1:0][REG_STRB_W-1:0]    treg_wstrb;
  logic [NTF-1:0]                    treg_ack;
  logic [NTF-1:0][REG_DATA_W-1:0]    treg_rdata;
  logic [NTF-1:0]                    treg_err;
  logic                              ts_stop;           // timestamp holds (subsystem stop)
  logic [NS-1:0]                     pwr_flush_req;     // power controller's SYNC flushes
  logic [NS-1:0]                     pwr_flush_done;
  logic                              funnel_empty;
  logic [NS-1:0]                     funnel_tail;
  logic [NS-1:0]                     funnel_usable;
  logic [NC-1:0]                     core_q_off;
  logic                              sink_idle;
  logic                              sink_wake;
  logic                              sink_thresh;       // on-chip sink at threshold (level)
  logic                              sink_trig;         // trigger, trace domain
  logic                              msink_fifo_empty;  // memory-sink FIFO write count 0
  logic                              msink_valid;       // memory-sink FIFO read side
  logic                              msink_ready;
  logic [W-1:0]                      msink_data;
  logic                              msink_marker;
  logic                              msink_capture;     // memory sink capturing (level)
  logic                              msink_flush_req;   // memory sink stop (pulse)
  // trace port: its reset, its gated clocks (idl_pwr) and the power hooks
  logic                              tp_rst_n;          // port domain reset
  logic                              tp_rgclk;          // port clock after the root gate
  logic                              tp_gclk;           // port clock after its idle gate
  logic                              tport_idle;        // port idle (port root register)
  logic                              tport_wake;        // port enable seen (port root)
  logic                              tport_busy;        // enabled and not drained (trace)

  // ---- core domains --------------------------------------------------------------------
  for (genvar i = 0; i < NC; i++) begin : g_core
    idl_core_dom #(
      .RETIRE_WIDTH(RETIRE_WIDTH),
      .DICT_ENTRIES(DICT_ENTRIES),
      .W           (W)
    ) u_core_dom (
      .core_clk_i       (core_clk_i[i]),
      .rst_ni           (rst_ni),
      .dft_test_mode_i  (dft_test_mode_i),
      .rst_no           (core_rst_n[i]),
      .clk_i            (core_gclk[i]),
      .scan_en_i        (dft_scan_en_i),
      .cg_force_i       (core_cg_force[i]),
      .rt_valid_i       (rt_valid_i[i]),
      .rt_valid_iso_i   (rt_valid_iso[i]),
      .rt_pc_i          (rt_pc_i[i]),
      .rt_itype_i       (rt_itype_i[i]),
      .rt_priv_i        (rt_priv_i[i]),
      .rt_cause_i       (rt_cause_i[i]),
      .rt_mem_valid_i   (rt_mem_valid_i[i]),
      .rt_mem_store_i   (rt_mem_store_i[i]),
      .rt_mem_size_i    (rt_mem_size_i[i]),
      .rt_mem_addr_i    (rt_mem_addr_i[i]),
      .rc_halt_req_o    (rc_halt_req_o[i]),
      .rc_halted_i      (rc_halted_i[i]),
      .rc_resume_req_o  (rc_resume_req_o[i]),
      .rc_running_i     (rc_running_i[i]),
      .rc_step_o        (rc_step_o[i]),
      .cmp_hit_i        (cmp_hit_core[i]),
      .seq_state_i      (seq_state),
      .reg_req_i        (core_reg_req[i]),
      .reg_we_i         (core_reg_we[i]),
      .reg_addr_i       (core_reg_addr[i]),
      .reg_wdata_i      (core_reg_wdata[i]),
      .reg_wstrb_i      (core_reg_wstrb[i]),
      .reg_ack_o        (core_reg_ack[i]),
      .reg_rdata_o      (core_reg_rdata[i]),
      .reg_err_o        (core_reg_err[i]),
      .auth_dbgen_i     (auth_dbgen),
      .auth_niden_i     (auth_niden),
      .idle_o           (core_idle[i]),
      .sys_gclk_i       (sys_gclk),
      .sys_rst_ni       (sys_rst_n),
      .cmd_valid_i      (rc_cmd_valid[i]),
      .cmd_i            (rc_cmd[i]),
      .cmd_busy_o       (rc_cmd_busy[i]),
      .hit_o            (rc_hit[i]),
      .evt_halted_o     (rc_evt_halted[i]),
      .evt_step_o       (rc_evt_step[i]),
      .evt_resumed_o    (rc_evt_resumed[i]),
      .status_o         (rc_status[i]),
      .trace_gclk_i     (trace_gclk),
      .trace_rst_ni     (trace_rst_n),
      .ts_gray_i        (ts_gray),
      .ts_jump_i        (ts_jump),
      .flush_req_i      (src_flush_req[i]),
      .flush_sync_i     (src_flush_sync[i]),
      .flush_sync_busy_o(core_flush_busy[i]),
      .fifo_valid_o     (src_valid[i]),
      .fifo_ready_i     (src_ready[i]),
      .fifo_data_o      (src_data[i]),
      .fifo_nbytes_o    (src_nbytes[i]),
      .fifo_eop_o       (src_eop[i]),
      .fifo_marker_o    (src_marker[i])
    );
  end

  // ---- system domain -------------------------------------------------------------------
  idl_sys_dom #(
    .NUM_CORES      (NUM_CORES),
    .RETIRE_WIDTH   (RETIRE_WIDTH),
    .NUM_TAPS       (NUM_TAPS),
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (DICT_ENTRIES),
    .FUNNEL_W       (FUNNEL_W),
    .SINK_BYTES     (SINK_BYTES),
    .HIST_BINS      (HIST_BINS),
    .JTAG_IDCODE    (JTAG_IDCODE),
    .AUTH           (AUTH)
  ) u_sys_dom (
    .sys_rst_no        (sys_rst_n),
    .core_rst_ni       (core_rst_n),
    .trace_rst_ni      (trace_rst_n),
    .core_gclk_o       (core_gclk),
    .sys_gclk_o        (sys_gclk),
    .trace_gclk_o      (trace_gclk),
    .sink_gclk_o       (sink_gclk),
    .rt_valid_iso_o    (rt_valid_iso),
    .core_reg_req_o    (core_reg_req),
    .core_reg_we_o     (core_reg_we),
    .core_reg_addr_o   (core_reg_addr),
    .core_reg_wdata_o  (core_reg_wdata),
    .core_reg_wstrb_o  (core_reg_wstrb),
    .core_reg_ack_i    (core_reg_ack),
    .core_reg_rdata_i  (core_reg_rdata),
    .core_reg_err_i    (core_reg_err),
    .rc_cmd_valid_o    (rc_cmd_valid),
    .rc_cmd_o          (rc_cmd),
    .rc_cmd_busy_i     (rc_cmd_busy),
    .rc_hit_i          (rc_hit),
    .rc_evt_halted_i   (rc_evt_halted),
    .rc_evt_step_i     (rc_evt_step),
    .rc_evt_resumed_i  (rc_evt_resumed),
    .rc_status_i       (rc_status),
    .cmp_hit_core_o    (cmp_hit_core),
    .seq_state_o       (seq_state),
    .core_cg_force_o   (core_cg_force),
    .core_idle_i       (core_idle),
    .core_flush_busy_i (core_flush_busy),
    .treg_req_o        (treg_req),
    .treg_we_o         (treg_we),
    .treg_addr_o       (treg_addr),
    .treg_wdata_o      (treg_wdata),
    .treg_wstrb_o      (treg_wstrb),
    .treg_ack_i        (treg_ack),
    .treg_rdata_i      (treg_rdata),
    .treg_err_i        (treg_err),
    .ts_gray_i         (ts_gray),
    .ts_jump_i         (ts_jump),
    .ts_lock_loss_i    (ts_lock_loss),
    .ts_stop_o         (ts_stop),
    .pwr_flush_req_o   (pwr_flush_req),
    .pwr_flush_done_i  (pwr_flush_done),
    .src_flush_req_i   (src_flush_req),
    .src_flush_sync_i  (src_flush_sync),
    .funnel_empty_i    (funnel_empty),
    .funnel_tail_i     (funnel_tail),
    .funnel_usable_i   (funnel_usable),
    .core_q_off_o      (core_q_off),
    .sink_idle_i       (sink_idle),
    .sink_wake_i       (sink_wake),
    .sink_thresh_i     (sink_thresh),
    .sink_trig_o       (sink_trig),
    .msink_fifo_empty_i(msink_fifo_empty),
    .tp_rst_ni         (tp_rst_n),
    .tp_rgclk_o        (tp_rgclk),
    .tp_gclk_o         (tp_gclk),
    .tport_idle_i      (tport_idle),
    .tport_wake_i      (tport_wake),
    .tport_busy_i      (tport_busy),
    .msink_valid_i     (msink_valid),
    .msink_ready_o     (msink_ready),
    .msink_data_i      (msink_data),
    .msink_marker_i    (msink_marker),
    .msink_capture_o   (msink_capture),
    .msink_flush_req_o (msink_flush_req),
    .src_valid_o       (src_valid[NS-1:NC]),
    .src_ready_i       (src_ready[NS-1:NC]),
    .src_data_o        (src_data[NS-1:NC]),
    .src_nbytes_o      (src_nbytes[NS-1:NC]),
    .src_eop_o         (src_eop[NS-1:NC]),
    .src_marker_o      (src_marker[NS-1:NC]),
    .auth_dbgen_i      (auth_dbgen),
    .auth_niden_i      (auth_niden),
    .auth_required_i   (auth_required),
    .*
  );

  // ---- trace domain --------------------------------------------------------------------
  idl_trace_dom #(
    .NUM_CORES (NUM_CORES),
    .NUM_TAPS  (NUM_TAPS),
    .W         (W),
    .SINK_BYTES(SINK_BYTES),
    .TP_MAX_W  (TP_MAX_W),
    .TS_LINK   (TS_LINK)
  ) u_trace_dom (
    .trace_rst_no      (trace_rst_n),
    .trace_gclk_i      (trace_gclk),
    .sink_gclk_i       (sink_gclk),
    .sys_gclk_i        (sys_gclk),
    .sys_rst_ni        (sys_rst_n),
    .treg_req_i        (treg_req),
    .treg_we_i         (treg_we),
    .treg_addr_i       (treg_addr),
    .treg_wdata_i      (treg_wdata),
    .treg_wstrb_i      (treg_wstrb),
    .treg_ack_o        (treg_ack),
    .treg_rdata_o      (treg_rdata),
    .treg_err_o        (treg_err),
    .ts_stop_i         (ts_stop),
    .ts_gray_o         (ts_gray),
    .ts_jump_o         (ts_jump),
    .ts_lock_loss_o    (ts_lock_loss),
    .src_valid_i       (src_valid),
    .src_ready_o       (src_ready),
    .src_data_i        (src_data),
    .src_nbytes_i      (src_nbytes),
    .src_eop_i         (src_eop),
    .src_marker_i      (src_marker),
    .src_flush_req_o   (src_flush_req),
    .src_flush_sync_o  (src_flush_sync),
    .pwr_flush_req_i   (pwr_flush_req),
    .pwr_flush_done_o  (pwr_flush_done),
    .funnel_empty_o    (funnel_empty),
    .funnel_tail_o     (funnel_tail),
    .funnel_usable_o   (funnel_usable),
    .core_q_off_i      (core_q_off),
    .sink_idle_o       (sink_idle),
    .sink_wake_o       (sink_wake),
    .sink_thresh_o     (sink_thresh),
    .sink_trig_i       (sink_trig),
    .msink_fifo_empty_o(msink_fifo_empty),
    .tp_rst_no         (tp_rst_n),
    .tp_rgclk_i        (tp_rgclk),
    .tp_gclk_i         (tp_gclk),
    .tport_idle_o      (tport_idle),
    .tport_wake_o      (tport_wake),
    .tport_busy_o      (tport_busy),
    .msink_valid_o     (msink_valid),
    .msink_ready_i     (msink_ready),
    .msink_data_o      (msink_data),
    .msink_marker_o    (msink_marker),
    .msink_capture_i   (msink_capture),
    .msink_flush_req_i (msink_flush_req),
    .*
  );

endmodule
