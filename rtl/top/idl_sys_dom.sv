// idl_sys_dom: the system domain of idl_dts (flat ports), with the debug access in TCK.
// Function: the system-domain reset synchronizer; per tap an idl_tap_dom; idl_ctrl_dom (register
//   top, trigger unit, cross-trigger hub, power controller, system source); idl_msink_dom
//   (memory sink, AXI4 master); idl_dbg_dom (JTAG TAP, debug-access port, frame 9). Each of
//   them has flat ports and is a layout unit of its own. The subsystem's pins reach the
//   wrapper that uses them by implicit named connection (.*, same name, unchanged); every
//   other port is connected explicitly.
// Clocks: sys_gclk (idl_pwr's root gate) for the units, msink_gclk for the memory sink,
//   jtag_tck_i for the TAP; idl_pwr's always-on parts and the reset synchronizer run on
//   the input clocks; trace_gclk and core_gclk[i] reach the crossing cells inside.
// Latency: as in the wrappers.
// Handshakes: APB4 with PREADY and PSLVERR; AXI4 write master; core_reg_* and treg_*
//   idl_reg_if hosts; src_* valid/ready on the trace clock (funnel inputs NC to NS - 1).
module idl_sys_dom
  import idl_pkg::*;
#(
  parameter int unsigned  NUM_CORES       = 4,      // cores traced
  parameter int unsigned  RETIRE_WIDTH    = 2,      // retirement slots per core
  parameter int unsigned  NUM_TAPS        = 4,      // AXI taps
  parameter int unsigned  MAX_OUTSTANDING = 16,     // tracked transactions per direction
  parameter int unsigned  DICT_ENTRIES    = 16,     // dictionary entries
  parameter int unsigned  FUNNEL_W        = 64,     // funnel width in bits
  parameter int unsigned  SINK_BYTES      = 32768,  // on-chip sink bytes
  parameter int unsigned  HIST_BINS       = 16,     // latency histogram bins
  parameter logic [31:0]  JTAG_IDCODE     = idl_jtag_pkg::IDCODE_DEFAULT,  // JTAG IDCODE
  parameter int unsigned  AUTH            = 1,      // debug authentication unit built
  localparam int unsigned NC              = NUM_CORES,
  localparam int unsigned RW              = RETIRE_WIDTH,
  localparam int unsigned NT              = NUM_TAPS,
  localparam int unsigned NS              = NC + NT + 1,        // funnel inputs
  localparam int unsigned W               = FUNNEL_W,
  localparam int unsigned NB_W            = $clog2(W / 8) + 1,  // byte count width
  localparam int unsigned NTF             = 4,                  // trace frames 1-3, 10
  localparam int unsigned APB_PROT_W      = 3,                  // PPROT (APB4)
  localparam int unsigned ITYPE_W         = $bits(itype_e)      // instruction type
) (
  // input clocks, asynchronous reset, DFT
  input  logic [NC-1:0]                       core_clk_i,       // core clock per core
  input  logic                                      sys_clk_i,        // system bus clock
  input  logic                                      trace_clk_i,      // trace clock
  input  logic                                      rst_ni,           // asynchronous reset
  input  logic                                      dft_scan_en_i,    // clock gates open
  input  logic                                      dft_test_mode_i,  // reset synchronizer bypass
  // synchronized resets and root-gated clocks of the domains
  output logic                                sys_rst_no,       // system synchronous reset
  input  logic [NC-1:0]                       core_rst_ni,      // core synchronous resets
  input  logic                                      trace_rst_ni,     // trace synchronous reset
  output logic [NC-1:0]                       core_gclk_o,      // core i
  output logic                                sys_gclk_o,       // system
  output logic                                trace_gclk_o,     // trace
  output logic                                sink_gclk_o,      // on-chip sink's idle gate
  // APB4 slave (system domain)
  input  logic                               apb_psel_i,       // select
  input  logic                               apb_penable_i,    // access phase
  input  logic                               apb_pwrite_i,     // write
  input  logic [APB_ADDR_W-1:0]               apb_paddr_i,      // byte address
  input  logic [REG_DATA_W-1:0]               apb_pwdata_i,     // write data
  input  logic [REG_STRB_W-1:0]               apb_pstrb_i,      // write strobes
  input  logic [APB_PROT_W-1:0]               apb_pprot_i,      // protection, not checked
  output logic [REG_DATA_W-1:0]               apb_prdata_o,     // read data
  output logic                                apb_pready_o,     // ready
  output logic                                apb_pslverr_o,    // error response
  // JTAG (TCK domain)
  input  logic                               jtag_tck_i,       // test clock
  input  logic                               jtag_tms_i,       // test mode select
  input  logic                               jtag_tdi_i,       // test data in
  input  logic                               jtag_trst_ni,     // test reset
  output logic                                jtag_tdo_o,       // test data out
  output logic                                jtag_tdo_oe_o,    // test data out enable
  // Q-Channel per core domain and for the subsystem (requests asynchronous)
  input  logic [NC-1:0]                       core_qreq_ni,     // quiesce request, low
  output logic [NC-1:0]                       core_qaccept_no,  // accept, low
  output logic [NC-1:0]                       core_qdeny_o,     // deny
  output logic [NC-1:0]                       core_qactive_o,   // active
  input  logic                               sys_qreq_ni,      // quiesce request, low
  output logic                                sys_qaccept_no,   // accept, low
  output logic                                sys_qdeny_o,      // deny
  output logic                                sys_qactive_o,    // active
  // passive AXI4 taps (system domain): write address channel
  input  logic [NT-1:0]                       tap_awvalid_i,    // valid
  input  logic [NT-1:0]                       tap_awready_i,    // ready
  input  logic [NT-1:0][AXI_ID_W-1:0]         tap_awid_i,       // ID
  input  logic [NT-1:0][AXI_ADDR_W-1:0]       tap_awaddr_i,     // address
  input  logic [NT-1:0][AXI_LEN_W-1:0]        tap_awlen_i,      // burst length
  input  logic [NT-1:0][AXI_SIZE_W-1:0]       tap_awsize_i,     // beat size
  input  logic [NT-1:0][AXI_BURST_W-1:0]      tap_awburst_i,    // burst type
  input  logic [NT-1:0]                       tap_awlock_i,     // exclusive
  input  logic [NT-1:0][AXI_CACHE_W-1:0]      tap_awcache_i,    // cache attributes
  input  logic [NT-1:0][AXI_PROT_W-1:0]       tap_awprot_i,     // protection
  input  logic [NT-1:0][AXI_QOS_W-1:0]        tap_awqos_i,      // quality of service
  // taps: write data channel
  input  logic [NT-1:0]                       tap_wvalid_i,     // valid
  input  logic [NT-1:0]                       tap_wready_i,     // ready
  input  logic [NT-1:0][AXI_DATA_W-1:0]       tap_wdata_i,      // data
  input  logic [NT-1:0][AXI_STRB_W-1:0]       tap_wstrb_i,      // strobes
  input  logic [NT-1:0]                       tap_wlast_i,      // last beat
  // taps: write response channel
  input  logic [NT-1:0]                       tap_bvalid_i,     // valid
  input  logic [NT-1:0]                       tap_bready_i,     // ready
  input  logic [NT-1:0][AXI_ID_W-1:0]         tap_bid_i,        // ID
  input  logic [NT-1:0][AXI_RESP_W-1:0]       tap_bresp_i,      // response
  // taps: read address channel
  input  logic [NT-1:0]                       tap_arvalid_i,    // valid
  input  logic [NT-1:0]                       tap_arready_i,    // ready
  input  logic [NT-1:0][AXI_ID_W-1:0]         tap_arid_i,       // ID
  input  logic [NT-1:0][AXI_ADDR_W-1:0]       tap_araddr_i,     // address
  input  logic [NT-1:0][AXI_LEN_W-1:0]        tap_arlen_i,      // burst length
  input  logic [NT-1:0][AXI_SIZE_W-1:0]       tap_arsize_i,     // beat size
  input  logic [NT-1:0][AXI_BURST_W-1:0]      tap_arburst_i,    // burst type
  input  logic [NT-1:0]                       tap_arlock_i,     // exclusive
  input  logic [NT-1:0][AXI_CACHE_W-1:0]      tap_arcache_i,    // cache attributes
  input  logic [NT-1:0][AXI_PROT_W-1:0]       tap_arprot_i,     // protection
  input  logic [NT-1:0][AXI_QOS_W-1:0]        tap_arqos_i,      // quality of service
  // taps: read data channel
  input  logic [NT-1:0]                       tap_rvalid_i,     // valid
  input  logic [NT-1:0]                       tap_rready_i,     // ready
  input  logic [NT-1:0][AXI_ID_W-1:0]         tap_rid_i,        // ID
  input  logic [NT-1:0][AXI_DATA_W-1:0]       tap_rdata_i,      // data
  input  logic [NT-1:0][AXI_RESP_W-1:0]       tap_rresp_i,      // response
  input  logic [NT-1:0]                       tap_rlast_i,      // last beat
  // AXI4 master of the memory sink (system domain): write address channel
  output logic                                m_axi_awvalid_o,  // valid
  input  logic                               m_axi_awready_i,  // ready
  output logic [AXI_ID_W-1:0]                 m_axi_awid_o,     // ID
  output logic [AXI_ADDR_W-1:0]               m_axi_awaddr_o,   // address
  output logic [AXI_LEN_W-1:0]                m_axi_awlen_o,    // burst length
  output logic [AXI_SIZE_W-1:0]               m_axi_awsize_o,   // beat size
  output logic [AXI_BURST_W-1:0]              m_axi_awburst_o,  // burst type
  output logic                                m_axi_awlock_o,   // exclusive
  output logic [AXI_CACHE_W-1:0]              m_axi_awcache_o,  // cache attributes
  output logic [AXI_PROT_W-1:0]               m_axi_awprot_o,   // protection
  output logic [AXI_QOS_W-1:0]                m_axi_awqos_o,    // quality of service
  // master: write data channel
  output logic                                m_axi_wvalid_o,   // valid
  input  logic                               m_axi_wready_i,   // ready
  output logic [AXI_DATA_W-1:0]               m_axi_wdata_o,    // data
  output logic [AXI_STRB_W-1:0]               m_axi_wstrb_o,    // strobes
  output logic                                m_axi_wlast_o,    // last beat
  // master: write response channel
  input  logic                               m_axi_bvalid_i,   // valid
  output logic                                m_axi_bready_o,   // ready
  input  logic [AXI_ID_W-1:0]                 m_axi_bid_i,      // ID
  input  logic [AXI_RESP_W-1:0]               m_axi_bresp_i,    // response
  // master: read address channel (reads are never issued)
  output logic                                m_axi_arvalid_o,  // valid
  input  logic                               m_axi_arready_i,  // ready
  output logic [AXI_ID_W-1:0]                 m_axi_arid_o,     // ID
  output logic [AXI_ADDR_W-1:0]               m_axi_araddr_o,   // address
  output logic [AXI_LEN_W-1:0]                m_axi_arlen_o,    // burst length
  output logic [AXI_SIZE_W-1:0]               m_axi_arsize_o,   // beat size
  output logic [AXI_BURST_W-1:0]              m_axi_arburst_o,  // burst type
  output logic                                m_axi_arlock_o,   // exclusive
  output logic [AXI_CACHE_W-1:0]              m_axi_arcache_o,  // cache attributes
  output logic [AXI_PROT_W-1:0]               m_axi_arprot_o,   // protection
  output logic [AXI_QOS_W-1:0]                m_axi_arqos_o,    // quality of service
  // master: read data channel
  input  logic                               m_axi_rvalid_i,   // valid
  output logic                                m_axi_rready_o,   // ready
  input  logic [AXI_ID_W-1:0]                 m_axi_rid_i,      // ID
  input  logic [AXI_DATA_W-1:0]               m_axi_rdata_i,    // data
  input  logic [AXI_RESP_W-1:0]               m_axi_rresp_i,    // response
  input  logic                               m_axi_rlast_i,    // last beat
  // interrupts (system domain, levels)
  output logic                                irq_trigger_o,    // trigger
  output logic                                irq_sink_o,       // sink threshold
  output logic                                irq_error_o,      // error
  // SoC authentication (levels, asynchronous) and random-number port (system domain)
  input  logic                               auth_dbgen_i,     // invasive debug enable
  input  logic                               auth_niden_i,     // non-invasive debug enable
  input  logic                               auth_required_i,  // authentication-required strap
  input  logic [AUTH_KEY_W-1:0]               auth_key_i,       // device key, 128 bits
  input  logic                               rng_valid_i,      // random value valid
  output logic                                rng_ready_o,      // random value taken
  input  logic [AUTH_NONCE_W-1:0]             rng_data_i,       // 64-bit random value
  // core domains: retirement, frames 16 + i, run control, trigger hits, status
  input  logic [NC-1:0][RW-1:0]               rt_valid_i,       // slot valid
  input  logic [NC-1:0][RW-1:0][PC_W-1:0]     rt_pc_i,          // pc or epc
  input  logic [NC-1:0][RW-1:0][ITYPE_W-1:0]  rt_itype_i,       // instruction type
  input  logic [NC-1:0]                       rc_halted_i,      // core halted
  output logic [NC-1:0][RW-1:0]               rt_valid_iso_o,   // slot valid, isolated
  output logic [NC-1:0]                       core_reg_req_o,   // access request
  output logic [NC-1:0]                       core_reg_we_o,    // write
  output logic [NC-1:0][FRAME_OFS_W-1:0]      core_reg_addr_o,  // byte offset in the frame
  output logic [NC-1:0][REG_DATA_W-1:0]       core_reg_wdata_o, // write data
  output logic [NC-1:0][REG_STRB_W-1:0]       core_reg_wstrb_o, // write strobes
  input  logic [NC-1:0]                       core_reg_ack_i,   // completion pulse
  input  logic [NC-1:0][REG_DATA_W-1:0]       core_reg_rdata_i, // read data, with the ack
  input  logic [NC-1:0]                       core_reg_err_i,   // error, with the ack
  output logic [NC-1:0]                       rc_cmd_valid_o,   // hub command to core i
  output idl_ctm_pkg::rc_cmd_e [NC-1:0]       rc_cmd_o,         // command
  input  logic [NC-1:0]                       rc_cmd_busy_i,    // command crossing in progress
  input  logic [NC-1:0][NUM_CMP-1:0]          rc_hit_i,         // comparator hits, crossed
  input  logic [NC-1:0]                       rc_evt_halted_i,  // pulse: halted
  input  logic [NC-1:0]                       rc_evt_step_i,    // pulse: halted after a step
  input  logic [NC-1:0]                       rc_evt_resumed_i, // pulse: resumed
  input  idl_ctm_pkg::rc_status_t [NC-1:0]    rc_status_i,      // status levels
  output logic [NC-1:0][NUM_CMP-1:0]          cmp_hit_core_o,   // comparator hits, core domain
  output logic [1:0]                          seq_state_o,      // sequencer state (system)
  output logic [NC-1:0]                       core_cg_force_o,  // keep encoder i's gate open
  input  logic [NC-1:0]                       core_idle_i,      // encoder i and packetizer idle
  input  logic [NC-1:0]                       core_flush_busy_i, // core i: SYNC flush crossing
  // trace domain: frames 1, 2, 3, timestamp, flushes, idle and wake
  output logic [NTF-1:0]                      treg_req_o,       // access request
  output logic [NTF-1:0]                      treg_we_o,        // write
  output logic [NTF-1:0][FRAME_OFS_W-1:0]     treg_addr_o,      // byte offset in the frame
  output logic [NTF-1:0][REG_DATA_W-1:0]      treg_wdata_o,     // write data
  output logic [NTF-1:0][REG_STRB_W-1:0]      treg_wstrb_o,     // write strobes
  input  logic [NTF-1:0]                      treg_ack_i,       // completion pulse
  input  logic [NTF-1:0][REG_DATA_W-1:0]      treg_rdata_i,     // read data, with the ack
  input  logic [NTF-1:0]                      treg_err_i,       // error, with the ack
  input  logic [TS_W-1:0]                     ts_gray_i,        // Gray timestamp register
  input  logic                                ts_jump_i,        // jump flag register
  input  logic                                ts_lock_loss_i,   // toggle: lock lost (trace)
  output logic                                ts_stop_o,        // hold the timestamp
  output logic [NS-1:0]                       pwr_flush_req_o,  // flush input k with SYNC
  input  logic [NS-1:0]                       pwr_flush_done_i, // that flush left the funnel
  input  logic [NS-1:0]                       src_flush_req_i,  // pulse: funnel flushes k
  input  logic [NS-1:0]                       src_flush_sync_i, // with SYNC
  input  logic                                      funnel_empty_i,   // funnel empty
  input  logic [NS-1:0]                             funnel_tail_i,    // k needs a flush
  input  logic [NS-1:0]                             funnel_usable_i,  // flush of k returns a marker
  output logic [NC-1:0]                             core_q_off_o,     // core i quiesced (trace reg)
  input  logic                                      sink_idle_i,      // on-chip sink idle
  input  logic                                      sink_wake_i,      // on-chip sink gate wake
  input  logic                                      sink_thresh_i,    // on-chip sink at threshold
  output logic                                sink_trig_o,      // pulse: trigger, trace domain
  input  logic                                      msink_fifo_empty_i, // memory-sink FIFO empty
  // trace port: root and idle gates of its clock, drain wait (idl_pwr in idl_ctrl_dom)
  input  logic                                      tp_clk_i,           // port clock (input)
  input  logic                                      tp_rst_ni,          // port domain reset
  output logic                                      tp_rgclk_o,         // root-gated
  output logic                                      tp_gclk_o,          // idle-gated
  input  logic                                      tport_idle_i,       // port idle
  input  logic                                      tport_wake_i,       // port enable seen
  input  logic                                      tport_busy_i,       // not drained
  // memory sink's FIFO read side (system domain), capture level and stop
  input  logic                                      msink_valid_i,    // word offered
  output logic                                msink_ready_o,    // word taken
  input  logic [W-1:0]                        msink_data_i,     // word bytes
  input  logic                                      msink_marker_i,   // flush marker
  output logic                                msink_capture_o,  // capture running (level)
  output logic                                msink_flush_req_o, // pulse: stop
  // funnel inputs NC + j (tap j) and NS - 1 (system source), trace domain
  output logic [NT:0]                         src_valid_o,      // word offered
  input  logic [NT:0]                         src_ready_i,      // word taken
  output logic [NT:0][W-1:0]                  src_data_o,       // word bytes
  output logic [NT:0][NB_W-1:0]               src_nbytes_o,     // valid bytes
  output logic [NT:0]                         src_eop_o,        // last word of a packet
  output logic [NT:0]                         src_marker_o      // flush marker
);

  // ---- reset synchronizer (test-mode bypass), 2 system cycles to leave -----------------
  logic sys_rst_n;

  idl_rst_sync u_rst_sync_sys (
    .clk_i      (sys_clk_i),
    .rst_ni     (rst_ni),
    .test_mode_i(dft_test_mode_i),
    .rst_no     (sys_rst_n)
  );

  assign sys_rst_no = sys_rst_n;

  // ---- nets between the wrappers of the system domain ----------------------------------
  logic                            sys_gclk;         // system clock after the root gate
  logic                            msink_gclk;       // memory sink's idle gate
  logic                            sys_cg_force;     // keep the bus encoders' gates open
  logic [TS_W-1:0]                 sys_ts;           // system-domain timestamp
  // frames 20 + j, 24 + j (host side: idl_ctrl_dom)
  logic [NT-1:0]                   bte_reg_req;
  logic [NT-1:0]                   bte_reg_we;
  logic [NT-1:0][FRAME_OFS_W-1:0]  bte_reg_addr;
  logic [NT-1:0][REG_DATA_W-1:0]   bte_reg_wdata;
  logic [NT-1:0][REG_STRB_W-1:0]   bte_reg_wstrb;
  logic [NT-1:0]                   bte_reg_ack;
  logic [NT-1:0][REG_DATA_W-1:0]   bte_reg_rdata;
  logic [NT-1:0]                   bte_reg_err;
  logic [NT-1:0]                   pmu_reg_req;
  logic [NT-1:0]                   pmu_reg_we;
  logic [NT-1:0][FRAME_OFS_W-1:0]  pmu_reg_addr;
  logic [NT-1:0][REG_DATA_W-1:0]   pmu_reg_wdata;
  logic [NT-1:0][REG_STRB_W-1:0]   pmu_reg_wstrb;
  logic [NT-1:0]                   pmu_reg_ack;
  logic [NT-1:0][REG_DATA_W-1:0]   pmu_reg_rdata;
  logic [NT-1:0]                   pmu_reg_err;
  // tap status
  logic [NT-1:0]                   tap_idle;         // encoder, packetizer and monitor idle
  logic [NT-1:0]                   tap_err;          // pulse: orphan response
  logic [NT-1:0]                   tap_flush_busy;   // SYNC flush crossing to tap j
  // Monitor events per tap, in the trigger unit's order (doc/trig.rst): bit 4j + w window w
  // hit, bit 4j + 3 latency above its threshold.
  logic [4*NT-1:0]                 mon_evt;
  logic [NT-1:0]                   mon_cnt_ovf;      // pulse: monitor counter overflow
  // frame 4 and the memory sink's status
  logic                            msink_reg_req;
  logic                            msink_reg_we;
  logic [FRAME_OFS_W-1:0]          msink_reg_addr;
  logic [REG_DATA_W-1:0]           msink_reg_wdata;
  logic [REG_STRB_W-1:0]           msink_reg_wstrb;
  logic                            msink_reg_ack;
  logic [REG_DATA_W-1:0]           msink_reg_rdata;
  logic                            msink_reg_err;
  logic                            trig;             // pulse: trigger fired
  logic                            msink_thresh;
  logic                            msink_err;
  logic                            msink_idle;
  logic                            msink_wake;
  // debug access: host into the arbiter, frame 9, status
  logic                            dap_req;
  logic                            dap_we;
  logic [APB_ADDR_W-1:0]           dap_addr;
  logic [REG_DATA_W-1:0]           dap_wdata;
  logic [REG_STRB_W-1:0]           dap_wstrb;
  logic                            dap_ack;
  logic [REG_DATA_W-1:0]           dap_rdata;
  logic                            dap_err;
  logic                            dap_reg_req;
  logic                            dap_reg_we;
  logic [FRAME_OFS_W-1:0]          dap_reg_addr;
  logic [REG_DATA_W-1:0]           dap_reg_wdata;
  logic [REG_STRB_W-1:0]           dap_reg_wstrb;
  logic                            dap_reg_ack;
  logic [REG_DATA_W-1:0]           dap_reg_rdata;
  logic                            dap_reg_err;
  logic                            jtag_active;      // TCK level: operation or power-up request
  logic                            dap_pwrup;        // TCK level: power-up request
  logic                            dap_pwrup_ack;    // power-up acknowledge (idl_pwr, trace)
  logic                            dap_err_evt;      // pulse: an operation failed or refused
  logic                            msink_prot_err;   // pulse: memory-sink protocol error
  logic                            dap_access;       // an operation holds the register bus
  idl_auth_pkg::auth_level_e       dap_level;        // effective authentication level
  logic                            dap_policy_ro;    // debug-access policy writes refused
  logic                            dap_locked;       // pulse: an operation refused by the lock

  assign sys_gclk_o = sys_gclk;

  // ---- bus trace: one wrapper per tap ----------------------------------------------------
  for (genvar j = 0; j < NT; j++) begin : g_tap
    idl_tap_dom #(
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .DICT_ENTRIES   (DICT_ENTRIES),
      .W              (W),
      .HIST_BINS      (HIST_BINS)
    ) u_tap_dom (
      .clk_i            (sys_gclk),
      .rst_ni           (sys_rst_n),
      .scan_en_i        (dft_scan_en_i),
      .cg_force_i       (sys_cg_force),
      .tap_awvalid_i    (tap_awvalid_i[j]),
      .tap_awready_i    (tap_awready_i[j]),
      .tap_awid_i       (tap_awid_i[j]),
      .tap_awaddr_i     (tap_awaddr_i[j]),
      .tap_awlen_i      (tap_awlen_i[j]),
      .tap_awsize_i     (tap_awsize_i[j]),
      .tap_awburst_i    (tap_awburst_i[j]),
      .tap_awlock_i     (tap_awlock_i[j]),
      .tap_awcache_i    (tap_awcache_i[j]),
      .tap_awprot_i     (tap_awprot_i[j]),
      .tap_awqos_i      (tap_awqos_i[j]),
      .tap_wvalid_i     (tap_wvalid_i[j]),
      .tap_wready_i     (tap_wready_i[j]),
      .tap_wdata_i      (tap_wdata_i[j]),
      .tap_wstrb_i      (tap_wstrb_i[j]),
      .tap_wlast_i      (tap_wlast_i[j]),
      .tap_bvalid_i     (tap_bvalid_i[j]),
      .tap_bready_i     (tap_bready_i[j]),
      .tap_bid_i        (tap_bid_i[j]),
      .tap_bresp_i      (tap_bresp_i[j]),
      .tap_arvalid_i    (tap_arvalid_i[j]),
      .tap_arready_i    (tap_arready_i[j]),
      .tap_arid_i       (tap_arid_i[j]),
      .tap_araddr_i     (tap_araddr_i[j]),
      .tap_arlen_i      (tap_arlen_i[j]),
      .tap_arsize_i     (tap_arsize_i[j]),
      .tap_arburst_i    (tap_arburst_i[j]),
      .tap_arlock_i     (tap_arlock_i[j]),
      .tap_arcache_i    (tap_arcache_i[j]),
      .tap_arprot_i     (tap_arprot_i[j]),
      .tap_arqos_i      (tap_arqos_i[j]),
      .tap_rvalid_i     (tap_rvalid_i[j]),
      .tap_rready_i     (tap_rready_i[j]),
      .tap_rid_i        (tap_rid_i[j]),
      .tap_rdata_i      (tap_rdata_i[j]),
      .tap_rresp_i      (tap_rresp_i[j]),
      .tap_rlast_i      (tap_rlast_i[j]),
      .bte_reg_req_i    (bte_reg_req[j]),
      .bte_reg_we_i     (bte_reg_we[j]),
      .bte_reg_addr_i   (bte_reg_addr[j]),
      .bte_reg_wdata_i  (bte_reg_wdata[j]),
      .bte_reg_wstrb_i  (bte_reg_wstrb[j]),
      .bte_reg_ack_o    (bte_reg_ack[j]),
      .bte_reg_rdata_o  (bte_reg_rdata[j]),
      .bte_reg_err_o    (bte_reg_err[j]),
      .pmu_reg_req_i    (pmu_reg_req[j]),
      .pmu_reg_we_i     (pmu_reg_we[j]),
      .pmu_reg_addr_i   (pmu_reg_addr[j]),
      .pmu_reg_wdata_i  (pmu_reg_wdata[j]),
      .pmu_reg_wstrb_i  (pmu_reg_wstrb[j]),
      .pmu_reg_ack_o    (pmu_reg_ack[j]),
      .pmu_reg_rdata_o  (pmu_reg_rdata[j]),
      .pmu_reg_err_o    (pmu_reg_err[j]),
      .ts_i             (sys_ts),
      .err_tap_o        (tap_err[j]),
      .mon_win_hit_o    (mon_evt[4*j+:NUM_WIN]),
      .mon_lat_over_o   (mon_evt[4*j+3]),
      .mon_cnt_ovf_o    (mon_cnt_ovf[j]),
      .niden_i          (auth_niden_i),
      .idle_o           (tap_idle[j]),
      .trace_clk_i      (trace_gclk_o),
      .trace_rst_ni     (trace_rst_ni),
      .flush_req_i      (src_flush_req_i[NC+j]),
      .flush_sync_i     (src_flush_sync_i[NC+j]),
      .flush_sync_busy_o(tap_flush_busy[j]),
      .fifo_valid_o     (src_valid_o[j]),
      .fifo_ready_i     (src_ready_i[j]),
      .fifo_data_o      (src_data_o[j]),
      .fifo_nbytes_o    (src_nbytes_o[j]),
      .fifo_eop_o       (src_eop_o[j]),
      .fifo_marker_o    (src_marker_o[j])
    );
  end

  // ---- control plane ---------------------------------------------------------------------
  // .* connects the subsystem's pins of the same name: clocks, DFT, APB, interrupts,
  // Q-Channels, retirement valid, pc and type, halted status, the taps' address and data
  // handshakes, the master's AWREADY and BVALID.
  idl_ctrl_dom #(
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
  ) u_ctrl_dom (
    .core_rst_ni       (core_rst_ni),
    .sys_rst_ni        (sys_rst_n),
    .trace_rst_ni      (trace_rst_ni),
    .core_gclk_o       (core_gclk_o),
    .sys_gclk_o        (sys_gclk),
    .trace_gclk_o      (trace_gclk_o),
    .sink_gclk_o       (sink_gclk_o),
    .rt_valid_iso_o    (rt_valid_iso_o),
    .core_reg_req_o    (core_reg_req_o),
    .core_reg_we_o     (core_reg_we_o),
    .core_reg_addr_o   (core_reg_addr_o),
    .core_reg_wdata_o  (core_reg_wdata_o),
    .core_reg_wstrb_o  (core_reg_wstrb_o),
    .core_reg_ack_i    (core_reg_ack_i),
    .core_reg_rdata_i  (core_reg_rdata_i),
    .core_reg_err_i    (core_reg_err_i),
    .rc_cmd_valid_o    (rc_cmd_valid_o),
    .rc_cmd_o          (rc_cmd_o),
    .rc_cmd_busy_i     (rc_cmd_busy_i),
    .rc_hit_i          (rc_hit_i),
    .rc_evt_halted_i   (rc_evt_halted_i),
    .rc_evt_step_i     (rc_evt_step_i),
    .rc_evt_resumed_i  (rc_evt_resumed_i),
    .rc_status_i       (rc_status_i),
    .cmp_hit_core_o    (cmp_hit_core_o),
    .seq_state_o       (seq_state_o),
    .core_cg_force_o   (core_cg_force_o),
    .core_idle_i       (core_idle_i),
    .bte_reg_req_o     (bte_reg_req),
    .bte_reg_we_o      (bte_reg_we),
    .bte_reg_addr_o    (bte_reg_addr),
    .bte_reg_wdata_o   (bte_reg_wdata),
    .bte_reg_wstrb_o   (bte_reg_wstrb),
    .bte_reg_ack_i     (bte_reg_ack),
    .bte_reg_rdata_i   (bte_reg_rdata),
    .bte_reg_err_i     (bte_reg_err),
    .pmu_reg_req_o     (pmu_reg_req),
    .pmu_reg_we_o      (pmu_reg_we),
    .pmu_reg_addr_o    (pmu_reg_addr),
    .pmu_reg_wdata_o   (pmu_reg_wdata),
    .pmu_reg_wstrb_o   (pmu_reg_wstrb),
    .pmu_reg_ack_i     (pmu_reg_ack),
    .pmu_reg_rdata_i   (pmu_reg_rdata),
    .pmu_reg_err_i     (pmu_reg_err),
    .sys_cg_force_o    (sys_cg_force),
    .sys_ts_o          (sys_ts),
    .tap_idle_i        (tap_idle),
    .tap_err_i         (tap_err),
    .mon_evt_i         (mon_evt),
    .mon_cnt_ovf_i     (mon_cnt_ovf),
    .dap_req_i         (dap_req),
    .dap_we_i          (dap_we),
    .dap_addr_i        (dap_addr),
    .dap_wdata_i       (dap_wdata),
    .dap_wstrb_i       (dap_wstrb),
    .dap_ack_o         (dap_ack),
    .dap_rdata_o       (dap_rdata),
    .dap_err_o         (dap_err),
    .dap_reg_req_o     (dap_reg_req),
    .dap_reg_we_o      (dap_reg_we),
    .dap_reg_addr_o    (dap_reg_addr),
    .dap_reg_wdata_o   (dap_reg_wdata),
    .dap_reg_wstrb_o   (dap_reg_wstrb),
    .dap_reg_ack_i     (dap_reg_ack),
    .dap_reg_rdata_i   (dap_reg_rdata),
    .dap_reg_err_i     (dap_reg_err),
    .jtag_active_i     (jtag_active),
    .dap_pwrup_i       (dap_pwrup),
    .dap_pwrup_ack_o   (dap_pwrup_ack),
    .dap_access_i      (dap_access),
    .dap_err_evt_i     (dap_err_evt),
    .treg_req_o        (treg_req_o),
    .treg_we_o         (treg_we_o),
    .treg_addr_o       (treg_addr_o),
    .treg_wdata_o      (treg_wdata_o),
    .treg_wstrb_o      (treg_wstrb_o),
    .treg_ack_i        (treg_ack_i),
    .treg_rdata_i      (treg_rdata_i),
    .treg_err_i        (treg_err_i),
    .ts_gray_i         (ts_gray_i),
    .ts_jump_i         (ts_jump_i),
    .ts_lock_loss_i    (ts_lock_loss_i),
    .ts_stop_o         (ts_stop_o),
    .pwr_flush_req_o   (pwr_flush_req_o),
    .pwr_flush_done_i  (pwr_flush_done_i),
    .src_flush_req_i   (src_flush_req_i),
    .src_flush_sync_i  (src_flush_sync_i),
    .src_flush_busy_i  ({tap_flush_busy, core_flush_busy_i}),
    .funnel_empty_i    (funnel_empty_i),
    .funnel_tail_i     (funnel_tail_i),
    .funnel_usable_i   (funnel_usable_i),
    .core_q_off_o      (core_q_off_o),
    .sink_idle_i       (sink_idle_i),
    .sink_wake_i       (sink_wake_i),
    .sink_thresh_i     (sink_thresh_i),
    .sink_trig_o       (sink_trig_o),
    .msink_fifo_empty_i(msink_fifo_empty_i),
    .tp_clk_i          (tp_clk_i),
    .tp_rst_ni         (tp_rst_ni),
    .tp_rgclk_o        (tp_rgclk_o),
    .tp_gclk_o         (tp_gclk_o),
    .tport_idle_i      (tport_idle_i),
    .tport_wake_i      (tport_wake_i),
    .tport_busy_i      (tport_busy_i),
    .msink_gclk_o      (msink_gclk),
    .msink_reg_req_o   (msink_reg_req),
    .msink_reg_we_o    (msink_reg_we),
    .msink_reg_addr_o  (msink_reg_addr),
    .msink_reg_wdata_o (msink_reg_wdata),
    .msink_reg_wstrb_o (msink_reg_wstrb),
    .msink_reg_ack_i   (msink_reg_ack),
    .msink_reg_rdata_i (msink_reg_rdata),
    .msink_reg_err_i   (msink_reg_err),
    .trig_o            (trig),
    .msink_thresh_i    (msink_thresh),
    .msink_err_i       (msink_err),
    .msink_prot_err_i  (msink_prot_err),
    .msink_idle_i      (msink_idle),
    .msink_wake_i      (msink_wake),
    .m_axi_awvalid_i   (m_axi_awvalid_o),
    .m_axi_wvalid_i    (m_axi_wvalid_o),
    .m_axi_bready_i    (m_axi_bready_o),
    .sys_fifo_valid_o  (src_valid_o[NT]),
    .sys_fifo_ready_i  (src_ready_i[NT]),
    .sys_fifo_data_o   (src_data_o[NT]),
    .sys_fifo_nbytes_o (src_nbytes_o[NT]),
    .sys_fifo_eop_o    (src_eop_o[NT]),
    .sys_fifo_marker_o (src_marker_o[NT]),
    .dap_level_o       (dap_level),
    .dap_policy_ro_o   (dap_policy_ro),
    .dap_locked_i      (dap_locked),
    .*
  );

  // ---- memory sink ---------------------------------------------------------------------
  // .* connects the AXI4 master pins.
  idl_msink_dom #(
    .W(W)
  ) u_msink_dom (
    .clk_i        (msink_gclk),
    .rst_ni       (sys_rst_n),
    .fifo_valid_i (msink_valid_i),
    .fifo_ready_o (msink_ready_o),
    .fifo_data_i  (msink_data_i),
    .fifo_marker_i(msink_marker_i),
    .reg_req_i    (msink_reg_req),
    .reg_we_i     (msink_reg_we),
    .reg_addr_i   (msink_reg_addr),
    .reg_wdata_i  (msink_reg_wdata),
    .reg_wstrb_i  (msink_reg_wstrb),
    .reg_ack_o    (msink_reg_ack),
    .reg_rdata_o  (msink_reg_rdata),
    .reg_err_o    (msink_reg_err),
    .trig_i       (trig),
    .flush_req_o  (msink_flush_req_o),
    .capture_o    (msink_capture_o),
    .thresh_o     (msink_thresh),
    .err_o        (msink_err),
    .prot_err_o   (msink_prot_err),
    .idle_o       (msink_idle),
    .wake_o       (msink_wake),
    .*
  );

  // ---- debug access ----------------------------------------------------------------------
  // .* connects the JTAG pins, rst_ni and dft_test_mode_i.
  idl_dbg_dom #(
    .JTAG_IDCODE(JTAG_IDCODE)
  ) u_dbg_dom (
    .jtag_active_o(jtag_active),
    .sys_gclk_i   (sys_gclk),
    .sys_rst_ni   (sys_rst_n),
    .pwrup_tck_o  (dap_pwrup),
    .pwrup_ack_i  (dap_pwrup_ack),
    .access_o     (dap_access),
    .err_o        (dap_err_evt),
    .dap_req_o    (dap_req),
    .dap_we_o     (dap_we),
    .dap_addr_o   (dap_addr),
    .dap_wdata_o  (dap_wdata),
    .dap_wstrb_o  (dap_wstrb),
    .dap_ack_i    (dap_ack),
    .dap_rdata_i  (dap_rdata),
    .dap_err_i    (dap_err),
    .reg_req_i    (dap_reg_req),
    .reg_we_i     (dap_reg_we),
    .reg_addr_i   (dap_reg_addr),
    .reg_wdata_i  (dap_reg_wdata),
    .reg_wstrb_i  (dap_reg_wstrb),
    .reg_ack_o    (dap_reg_ack),
    .reg_rdata_o  (dap_reg_rdata),
    .reg_err_o    (dap_reg_err),
    .dap_level_i  (dap_level),
    .dap_policy_ro_i(dap_policy_ro),
    .dap_locked_o (dap_locked),
    .*
  );

endmodule
