// idl_ctrl_dom: the system-domain control plane of idl_dts (flat ports, a layout unit).
// Function: idl_reg_top (APB4 slave, register arbiter and fabric, frame 0, the bridges into
//   the trace domain and every core domain), the trigger unit idl_trig (frame 5; its
//   comparator slices of every core run on that core's clock inside it), the cross-trigger
//   hub idl_ctm (frame 6), the power and clock controller idl_pwr (frame 7; root gates of
//   every domain, Q-Channels), idl_sys_trace (frame 8) and the system-domain timestamp
//   receiver. Frames of the units in other wrappers cross the boundary flat (host side
//   here); system frames of units not built answer nothing (never requested).
// Clocks: sys_gclk (from idl_pwr) for most of it; the bridges' device sides, the trigger's
//   core slices and its sink-trigger crossing run on core_gclk[i] and trace_gclk; idl_pwr's
//   always-on parts run on the input clocks.
// Latency: as in the units; APB to frame 0 6 system cycles from the setup phase to PREADY.
// Handshakes: APB4 with PREADY and PSLVERR; *_reg_* and treg_* are idl_reg_if hosts, dap_*
//   an idl_reg_if device (AW = APB_ADDR_W); sys_fifo_* valid/ready on the trace clock.
module idl_ctrl_dom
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
  parameter logic [31:0]  JTAG_IDCODE     = idl_jtag_pkg::IDCODE_DEFAULT,  // device ID
  parameter int unsigned  AUTH            = 1,      // debug authentication unit built
  localparam int unsigned NC              = NUM_CORES,
  localparam int unsigned RW              = RETIRE_WIDTH,
  localparam int unsigned NT              = NUM_TAPS,
  localparam int unsigned NS              = NC + NT + 1,            // funnel inputs
  localparam int unsigned W               = FUNNEL_W,
  localparam int unsigned NB_W            = $clog2(W / 8) + 1,      // byte count width
  localparam int unsigned NTF             = 4,                      // trace frames 1-3, 10
  localparam int unsigned APB_PROT_W      = 3,                      // PPROT (APB4)
  localparam int unsigned ITYPE_W         = $bits(itype_e)          // instruction type
) (
  // input clocks, synchronized resets, DFT
  input  logic [NC-1:0]                 core_clk_i,          // core clocks
  input  logic                          sys_clk_i,           // system clock
  input  logic                          trace_clk_i,         // trace clock
  input  logic [NC-1:0]                 core_rst_ni,         // core synchronous resets
  input  logic                          sys_rst_ni,          // system synchronous reset
  input  logic                          trace_rst_ni,        // trace synchronous reset
  input  logic                          dft_scan_en_i,       // clock gates open
  // root-gated clocks of the domains (idl_pwr)
  output logic [NC-1:0]                 core_gclk_o,         // core i
  output logic                          sys_gclk_o,          // system
  output logic                          trace_gclk_o,        // trace
  output logic                          sink_gclk_o,         // on-chip sink's idle gate
  // APB4 slave (system domain)
  input  logic                          apb_psel_i,          // select
  input  logic                          apb_penable_i,       // access phase
  input  logic                          apb_pwrite_i,        // write
  input  logic [APB_ADDR_W-1:0]         apb_paddr_i,         // byte address
  input  logic [REG_DATA_W-1:0]         apb_pwdata_i,        // write data
  input  logic [REG_STRB_W-1:0]         apb_pstrb_i,         // write strobes
  input  logic [APB_PROT_W-1:0]         apb_pprot_i,         // protection, not checked
  output logic [REG_DATA_W-1:0]         apb_prdata_o,        // read data
  output logic                          apb_pready_o,        // ready
  output logic                          apb_pslverr_o,       // error response
  // interrupts (system domain, levels)
  output logic                          irq_trigger_o,       // trigger
  output logic                          irq_sink_o,          // sink threshold
  output logic                          irq_error_o,         // error
  // Q-Channels (requests asynchronous)
  input  logic [NC-1:0]                 core_qreq_ni,        // quiesce request, low
  output logic [NC-1:0]                 core_qaccept_no,     // accept, low
  output logic [NC-1:0]                 core_qdeny_o,        // deny
  output logic [NC-1:0]                 core_qactive_o,      // active
  input  logic                          sys_qreq_ni,         // quiesce request, low
  output logic                          sys_qaccept_no,      // accept, low
  output logic                          sys_qdeny_o,         // deny
  output logic                          sys_qactive_o,       // active
  // retirement (core i domain): valid to the power controller's isolation, slots to the
  // trigger's comparators; halted status to the power controller's wake
  input  logic [NC-1:0][RW-1:0]         rt_valid_i,          // slot valid
  input  logic [NC-1:0][RW-1:0][PC_W-1:0] rt_pc_i,           // pc or epc
  input  logic [NC-1:0][RW-1:0][ITYPE_W-1:0] rt_itype_i,     // instruction type
  output logic [NC-1:0][RW-1:0]         rt_valid_iso_o,      // slot valid, isolated
  input  logic [NC-1:0]                 rc_halted_i,         // core halted
  // tap address and data handshakes for the trigger's comparators (system domain)
  input  logic [NT-1:0]                 tap_arvalid_i,       // read address valid
  input  logic [NT-1:0]                 tap_arready_i,       // read address ready
  input  logic [NT-1:0][AXI_ADDR_W-1:0] tap_araddr_i,        // read address
  input  logic [NT-1:0]                 tap_awvalid_i,       // write address valid
  input  logic [NT-1:0]                 tap_awready_i,       // write address ready
  input  logic [NT-1:0][AXI_ADDR_W-1:0] tap_awaddr_i,        // write address
  input  logic [NT-1:0]                 tap_rvalid_i,        // read data valid
  input  logic [NT-1:0]                 tap_rready_i,        // read data ready
  input  logic [NT-1:0][AXI_DATA_W-1:0] tap_rdata_i,         // read data
  input  logic [NT-1:0]                 tap_wvalid_i,        // write data valid
  input  logic [NT-1:0]                 tap_wready_i,        // write data ready
  input  logic [NT-1:0][AXI_DATA_W-1:0] tap_wdata_i,         // write data
  // core domains: frame 16 + i (host sides of the bridges' device ends), run control
  output logic [NC-1:0]                       core_reg_req_o,      // access request
  output logic [NC-1:0]                       core_reg_we_o,       // write
  output logic [NC-1:0][FRAME_OFS_W-1:0]      core_reg_addr_o,     // byte offset in the frame
  output logic [NC-1:0][REG_DATA_W-1:0]       core_reg_wdata_o,    // write data
  output logic [NC-1:0][REG_STRB_W-1:0]       core_reg_wstrb_o,    // write strobes
  input  logic [NC-1:0]                       core_reg_ack_i,      // completion pulse
  input  logic [NC-1:0][REG_DATA_W-1:0]       core_reg_rdata_i,    // read data, with the ack
  input  logic [NC-1:0]                       core_reg_err_i,      // error, with the ack
  output logic [NC-1:0]                 rc_cmd_valid_o,      // hub command to core i
  output idl_ctm_pkg::rc_cmd_e [NC-1:0] rc_cmd_o,            // command
  input  logic [NC-1:0]                 rc_cmd_busy_i,       // command crossing in progress
  input  logic [NC-1:0][NUM_CMP-1:0]    rc_hit_i,            // comparator hits, crossed
  input  logic [NC-1:0]                 rc_evt_halted_i,     // pulse: halted
  input  logic [NC-1:0]                 rc_evt_step_i,       // pulse: halted after a step
  input  logic [NC-1:0]                 rc_evt_resumed_i,    // pulse: resumed
  input  idl_ctm_pkg::rc_status_t [NC-1:0] rc_status_i,      // status levels, crossed
  output logic [NC-1:0][NUM_CMP-1:0]    cmp_hit_core_o,      // comparator hits, core i domain
  output logic [1:0]                    seq_state_o,         // sequencer state, registered
  output logic [NC-1:0]                 core_cg_force_o,     // keep encoder i's gate open
  input  logic [NC-1:0]                 core_idle_i,         // encoder i and packetizer idle
  // taps (system domain): frames 20 + j and 24 + j, status
  output logic [NT-1:0]                       bte_reg_req_o,       // access request
  output logic [NT-1:0]                       bte_reg_we_o,        // write
  output logic [NT-1:0][FRAME_OFS_W-1:0]      bte_reg_addr_o,      // byte offset in the frame
  output logic [NT-1:0][REG_DATA_W-1:0]       bte_reg_wdata_o,     // write data
  output logic [NT-1:0][REG_STRB_W-1:0]       bte_reg_wstrb_o,     // write strobes
  input  logic [NT-1:0]                       bte_reg_ack_i,       // completion pulse
  input  logic [NT-1:0][REG_DATA_W-1:0]       bte_reg_rdata_i,     // read data, with the ack
  input  logic [NT-1:0]                       bte_reg_err_i,       // error, with the ack
  output logic [NT-1:0]                       pmu_reg_req_o,       // access request
  output logic [NT-1:0]                       pmu_reg_we_o,        // write
  output logic [NT-1:0][FRAME_OFS_W-1:0]      pmu_reg_addr_o,      // byte offset in the frame
  output logic [NT-1:0][REG_DATA_W-1:0]       pmu_reg_wdata_o,     // write data
  output logic [NT-1:0][REG_STRB_W-1:0]       pmu_reg_wstrb_o,     // write strobes
  input  logic [NT-1:0]                       pmu_reg_ack_i,       // completion pulse
  input  logic [NT-1:0][REG_DATA_W-1:0]       pmu_reg_rdata_i,     // read data, with the ack
  input  logic [NT-1:0]                       pmu_reg_err_i,       // error, with the ack
  output logic                          sys_cg_force_o,      // keep the bus encoders' gates open
  output logic [TS_W-1:0]               sys_ts_o,            // system-domain timestamp
  input  logic [NT-1:0]                 tap_idle_i,          // tap j idle
  input  logic [NT-1:0]                 tap_err_i,           // pulse: protocol error on tap j
  input  logic [4*NT-1:0]               mon_evt_i,           // monitor events, 4 j + w
  input  logic [NT-1:0]                 mon_cnt_ovf_i,       // monitor counter overflow
  // debug access (system domain): host into the arbiter, frame 9, status
  input  logic                                dap_req_i,           // access request
  input  logic                                dap_we_i,            // write
  input  logic [APB_ADDR_W-1:0]               dap_addr_i,          // byte address
  input  logic [REG_DATA_W-1:0]               dap_wdata_i,         // write data
  input  logic [REG_STRB_W-1:0]               dap_wstrb_i,         // write strobes
  output logic                                dap_ack_o,           // completion pulse
  output logic [REG_DATA_W-1:0]               dap_rdata_o,         // read data, with the ack
  output logic                                dap_err_o,           // error, with the ack
  output logic                                dap_reg_req_o,       // access request
  output logic                                dap_reg_we_o,        // write
  output logic [FRAME_OFS_W-1:0]              dap_reg_addr_o,      // byte offset in the frame
  output logic [REG_DATA_W-1:0]               dap_reg_wdata_o,     // write data
  output logic [REG_STRB_W-1:0]               dap_reg_wstrb_o,     // write strobes
  input  logic                                dap_reg_ack_i,       // completion pulse
  input  logic [REG_DATA_W-1:0]               dap_reg_rdata_i,     // read data, with the ack
  input  logic                                dap_reg_err_i,       // error, with the ack
  // debug authentication (doc/auth.rst): SoC levels (asynchronous), key, random numbers
  // (system domain), and the debug-access port's check
  input  logic                          auth_dbgen_i,        // invasive debug enable
  input  logic                          auth_niden_i,        // non-invasive debug enable
  input  logic                          auth_required_i,     // authentication required
  input  logic [AUTH_KEY_W-1:0]         auth_key_i,          // device key (static)
  input  logic                          rng_valid_i,         // random value offered
  output logic                          rng_ready_o,         // random value taken
  input  logic [AUTH_NONCE_W-1:0]       rng_data_i,          // random value
  output idl_auth_pkg::auth_level_e     dap_level_o,         // effective level to the port
  output logic                          dap_policy_ro_o,     // policy writes refused
  input  logic                          dap_locked_i,        // pulse: refused by the lock
  input  logic                          jtag_active_i,       // TCK level: operation pending
  input  logic                          dap_pwrup_i,         // TCK level: power-up request
  output logic                          dap_pwrup_ack_o,     // power-up acknowledge (trace)
  input  logic                          dap_access_i,        // an operation holds the bus
  input  logic                          dap_err_evt_i,       // pulse: an operation failed
  // trace domain: frames 1, 2, 3 (host sides of the bridges' device ends)
  output logic [NTF-1:0]         treg_req_o,          // access request
  output logic [NTF-1:0]         treg_we_o,           // write
  output logic [NTF-1:0][FRAME_OFS_W-1:0] treg_addr_o,         // byte offset in the frame
  output logic [NTF-1:0][REG_DATA_W-1:0] treg_wdata_o,        // write data
  output logic [NTF-1:0][REG_STRB_W-1:0] treg_wstrb_o,        // write strobes
  input  logic [NTF-1:0]         treg_ack_i,          // completion pulse
  input  logic [NTF-1:0][REG_DATA_W-1:0] treg_rdata_i,        // read data, with the ack
  input  logic [NTF-1:0]         treg_err_i,          // error, with the ack
  // trace domain: timestamp, flushes, idle and wake of the funnel and the sinks
  input  logic [TS_W-1:0]               ts_gray_i,           // Gray timestamp register
  input  logic                          ts_jump_i,           // jump flag register
  input  logic                          ts_lock_loss_i,      // toggle: lock lost (trace)
  output logic                          ts_stop_o,           // hold the timestamp
  output logic [NS-1:0]                 pwr_flush_req_o,     // flush input k with SYNC
  input  logic [NS-1:0]                 pwr_flush_done_i,    // that flush left the funnel
  input  logic [NS-1:0]                 src_flush_req_i,     // pulse: funnel flushes k
  input  logic [NS-1:0]                 src_flush_sync_i,    // with SYNC
  input  logic [NS-2:0]                 src_flush_busy_i,    // cores, taps: SYNC crossing
  input  logic                          funnel_empty_i,      // funnel empty
  input  logic [NS-1:0]                 funnel_tail_i,       // k needs a flush
  input  logic [NS-1:0]                 funnel_usable_i,     // a flush of k returns a marker
  output logic [NC-1:0]                 core_q_off_o,        // core i quiesced (trace register)
  input  logic                          sink_idle_i,         // on-chip sink idle
  input  logic                          sink_wake_i,         // on-chip sink gate wake
  input  logic                          sink_thresh_i,       // on-chip sink at threshold
  output logic                          sink_trig_o,         // pulse: trigger, trace domain
  input  logic                          msink_fifo_empty_i,  // memory-sink FIFO empty
  // trace port (doc/tport.rst, Power): its clock's root and idle gates, drain wait
  input  logic                          tp_clk_i,            // port clock (input)
  input  logic                          tp_rst_ni,           // port domain reset
  output logic                          tp_rgclk_o,          // port clock, root gate
  output logic                          tp_gclk_o,           // port clock, idle gate
  input  logic                          tport_idle_i,        // port idle (port root)
  input  logic                          tport_wake_i,        // port enable seen (port root)
  input  logic                          tport_busy_i,        // enabled, not drained (trace)
  // memory sink (system domain): frame 4 (host side), trigger, status, clock
  output logic                          msink_gclk_o,        // its idle gate (from sys_gclk)
  output logic                          msink_reg_req_o,     // access request
  output logic                          msink_reg_we_o,      // write
  output logic [FRAME_OFS_W-1:0]        msink_reg_addr_o,    // byte offset in the frame
  output logic [REG_DATA_W-1:0]         msink_reg_wdata_o,   // write data
  output logic [REG_STRB_W-1:0]         msink_reg_wstrb_o,   // write strobes
  input  logic                          msink_reg_ack_i,     // completion pulse
  input  logic [REG_DATA_W-1:0]         msink_reg_rdata_i,   // read data, with the ack
  input  logic                          msink_reg_err_i,     // error, with the ack
  output logic                          trig_o,              // pulse: trigger fired
  input  logic                          msink_thresh_i,      // fill at threshold (level)
  input  logic                          msink_err_i,         // pulse: bus error
  input  logic                          msink_prot_err_i,    // pulse: protocol error
  input  logic                          msink_idle_i,        // memory sink idle
  input  logic                          msink_wake_i,        // idle gate wake
  input  logic                          m_axi_awvalid_i,     // master AWVALID, observed
  input  logic                          m_axi_awready_i,     // master AWREADY, observed
  input  logic                          m_axi_wvalid_i,      // master WVALID, observed
  input  logic                          m_axi_bvalid_i,      // master BVALID, observed
  input  logic                          m_axi_bready_i,      // master BREADY, observed
  input  logic [AXI_ID_W-1:0]           m_axi_bid_i,         // master BID, observed
  // system message source: its FIFO's read side into funnel input NS - 1 (trace domain)
  output logic                          sys_fifo_valid_o,    // word for the funnel
  input  logic                          sys_fifo_ready_i,    // funnel takes it
  output logic [W-1:0]                  sys_fifo_data_o,     // word bytes
  output logic [NB_W-1:0]               sys_fifo_nbytes_o,   // valid bytes
  output logic                          sys_fifo_eop_o,      // last word of a packet
  output logic                          sys_fifo_marker_o    // flush marker
);

  // ---- clocks of the units (region "power and clock controller" drives them) ----------
  logic [NC-1:0] core_gclk;        // core clock per core, after the subsystem root gate
  logic          sys_gclk;         // system clock, after the subsystem root gate
  logic          trace_gclk;       // trace clock, after the subsystem root gate
  logic          apb_penable_pwr;  // PENABLE to the APB slave (setup after a wake)

  assign core_gclk_o  = core_gclk;
  assign sys_gclk_o   = sys_gclk;
  assign trace_gclk_o = trace_gclk;

  // ---- register path -------------------------------------------------------------------
  // System-domain frames of built units, per SYSF_* index (idl_pkg). A unit sets its bits
  // here in the change that builds it; the other entries are tied off below.
  localparam logic [NUM_SYS_FRAMES-1:0] AUTH_PRESENT =  // debug authentication
  (AUTH != 0) ? NUM_SYS_FRAMES'(1 << SYSF_AUTH) : '0;
  localparam logic [NUM_SYS_FRAMES-1:0] SYS_PRESENT =
      NUM_SYS_FRAMES'((1 << SYSF_MSINK) | (1 << SYSF_TRIG) | (1 << SYSF_SYSSRC) | (1 << SYSF_DAP)
                      | (1 << SYSF_PWR)
                      | (1 << SYSF_CTM)
                      | (((1 << NT) - 1) << SYSF_BTE0)    // bus encoders of the taps
  | (((1 << NT) - 1) << SYSF_PMU0))  // monitors of the taps
  | AUTH_PRESENT;

  idl_reg_if #(.AW(FRAME_OFS_W)) trace_regs[NTF] ();  // frames 1, 2, 3, 10
  idl_reg_if #(.AW(FRAME_OFS_W)) core_regs[NC] ();  // frames 16 + i
  idl_reg_if #(.AW(FRAME_OFS_W)) sys_regs[NUM_SYS_FRAMES] ();  // system frames (SYSF_*)
  idl_reg_if #(.AW(APB_ADDR_W)) dap_bus ();  // debug-access host into the arbiter
  // frame-0 events of system-domain units
  logic evt_trigger;
  logic evt_ctm;  // cross-trigger channel routed to the interrupt (pulse)
  logic trig;  // system-domain trigger pulse of idl_trig, to the memory sink and frame 0
  logic evt_msink;
  logic err_msink;
  logic err_tap;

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
    .rst_ni       (sys_rst_ni),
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
    .err_dap_i    (dap_err_evt_i),
    .err_msink_prot_i(msink_prot_err_i),
    .dap          (dap_bus),
    .sys_regs     (sys_regs),
    .trace_clk_i  (trace_gclk),
    .trace_rst_ni (trace_rst_ni),
    .trace_regs   (trace_regs),
    .sink_thresh_i(sink_thresh_i),
    .ts_lock_loss_i(ts_lock_loss_i),
    .core_clk_i   (core_gclk),
    .core_rst_ni  (core_rst_ni),
    .core_regs    (core_regs)
  );

  // ---- frames of the other wrappers, flat ----------------------------------------------
  assign dap_bus.req   = dap_req_i;
  assign dap_bus.we    = dap_we_i;
  assign dap_bus.addr  = dap_addr_i;
  assign dap_bus.wdata = dap_wdata_i;
  assign dap_bus.wstrb = dap_wstrb_i;
  assign dap_ack_o     = dap_bus.ack;
  assign dap_rdata_o   = dap_bus.rdata;
  assign dap_err_o     = dap_bus.err;

  for (genvar f = 0; f < NTF; f++) begin : g_trace_frame
    assign treg_req_o[f]       = trace_regs[f].req;
    assign treg_we_o[f]        = trace_regs[f].we;
    assign treg_addr_o[f]      = trace_regs[f].addr;
    assign treg_wdata_o[f]     = trace_regs[f].wdata;
    assign treg_wstrb_o[f]     = trace_regs[f].wstrb;
    assign trace_regs[f].ack   = treg_ack_i[f];
    assign trace_regs[f].rdata = treg_rdata_i[f];
    assign trace_regs[f].err   = treg_err_i[f];
  end

  for (genvar i = 0; i < NC; i++) begin : g_core_frame
    assign core_reg_req_o[i]   = core_regs[i].req;
    assign core_reg_we_o[i]    = core_regs[i].we;
    assign core_reg_addr_o[i]  = core_regs[i].addr;
    assign core_reg_wdata_o[i] = core_regs[i].wdata;
    assign core_reg_wstrb_o[i] = core_regs[i].wstrb;
    assign core_regs[i].ack    = core_reg_ack_i[i];
    assign core_regs[i].rdata  = core_reg_rdata_i[i];
    assign core_regs[i].err    = core_reg_err_i[i];
  end

  for (genvar j = 0; j < NT; j++) begin : g_tap_frame
    assign bte_reg_req_o[j]            = sys_regs[SYSF_BTE0+j].req;
    assign bte_reg_we_o[j]             = sys_regs[SYSF_BTE0+j].we;
    assign bte_reg_addr_o[j]           = sys_regs[SYSF_BTE0+j].addr;
    assign bte_reg_wdata_o[j]          = sys_regs[SYSF_BTE0+j].wdata;
    assign bte_reg_wstrb_o[j]          = sys_regs[SYSF_BTE0+j].wstrb;
    assign sys_regs[SYSF_BTE0+j].ack   = bte_reg_ack_i[j];
    assign sys_regs[SYSF_BTE0+j].rdata = bte_reg_rdata_i[j];
    assign sys_regs[SYSF_BTE0+j].err   = bte_reg_err_i[j];
    assign pmu_reg_req_o[j]            = sys_regs[SYSF_PMU0+j].req;
    assign pmu_reg_we_o[j]             = sys_regs[SYSF_PMU0+j].we;
    assign pmu_reg_addr_o[j]           = sys_regs[SYSF_PMU0+j].addr;
    assign pmu_reg_wdata_o[j]          = sys_regs[SYSF_PMU0+j].wdata;
    assign pmu_reg_wstrb_o[j]          = sys_regs[SYSF_PMU0+j].wstrb;
    assign sys_regs[SYSF_PMU0+j].ack   = pmu_reg_ack_i[j];
    assign sys_regs[SYSF_PMU0+j].rdata = pmu_reg_rdata_i[j];
    assign sys_regs[SYSF_PMU0+j].err   = pmu_reg_err_i[j];
  end

  assign dap_reg_req_o            = sys_regs[SYSF_DAP].req;
  assign dap_reg_we_o             = sys_regs[SYSF_DAP].we;
  assign dap_reg_addr_o           = sys_regs[SYSF_DAP].addr;
  assign dap_reg_wdata_o          = sys_regs[SYSF_DAP].wdata;
  assign dap_reg_wstrb_o          = sys_regs[SYSF_DAP].wstrb;
  assign sys_regs[SYSF_DAP].ack   = dap_reg_ack_i;
  assign sys_regs[SYSF_DAP].rdata = dap_reg_rdata_i;
  assign sys_regs[SYSF_DAP].err   = dap_reg_err_i;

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
  idl_ts_sync u_ts_sync_sys (
    .clk_i    (sys_gclk),
    .rst_ni   (sys_rst_ni),
    .ts_gray_i(ts_gray_i),
    .ts_jump_i(ts_jump_i),
    .ts_o     (sys_ts_o)
  );

  assign err_tap = |tap_err_i;

  // ---- memory sink (its own wrapper) ---------------------------------------------------
  assign msink_reg_req_o            = sys_regs[SYSF_MSINK].req;
  assign msink_reg_we_o             = sys_regs[SYSF_MSINK].we;
  assign msink_reg_addr_o           = sys_regs[SYSF_MSINK].addr;
  assign msink_reg_wdata_o          = sys_regs[SYSF_MSINK].wdata;
  assign msink_reg_wstrb_o          = sys_regs[SYSF_MSINK].wstrb;
  assign sys_regs[SYSF_MSINK].ack   = msink_reg_ack_i;
  assign sys_regs[SYSF_MSINK].rdata = msink_reg_rdata_i;
  assign sys_regs[SYSF_MSINK].err   = msink_reg_err_i;
  assign evt_msink                  = msink_thresh_i;
  assign err_msink                  = msink_err_i;
  assign trig_o                     = trig;

  // ---- trigger unit and system message source -----------------------------------------
  // The comparator hit pulses and the trigger feed the cross-trigger matrix (region below),
  // whose channels come back as ext_trig_i; its run-control events go to the system source.
  logic [NUM_CTI_CH-1:0]              ctm_ext_trig;       // channel pulses to the trigger
  logic [NC-1:0]                      ctm_halted_evt;     // core i halted, to the source
  logic [NC-1:0]                      ctm_resumed_evt;    // core i resumed, to the source
  logic [NUM_CMP-1:0]                 trig_cmp_hit_sys;   // system domain, for the matrix
  logic [7:0]                         trig_cause;
  logic                               trig_seq_chg;
  logic [7:0]                         trig_seq_byte;
  logic [idl_trig_pkg::TSTATE_W-1:0]  trig_state;
  logic                               sys_src_idle;
  logic                               sys_flush_busy;     // system source's SYNC crossing

  idl_trig #(
    .NUM_CORES   (NUM_CORES),
    .RETIRE_WIDTH(RETIRE_WIDTH),
    .NUM_TAPS    (NUM_TAPS)
  ) u_trig (
    .sys_clk_i     (sys_gclk),
    .sys_rst_ni    (sys_rst_ni),
    .scan_en_i     (dft_scan_en_i),
    .regs          (sys_regs[SYSF_TRIG]),
    .core_clk_i    (core_gclk),
    .core_rst_ni   (core_rst_ni),
    .rt_valid_i    (rt_valid_iso_o),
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
    .niden_i       (auth_niden_i),
    .ext_trig_i    (ctm_ext_trig),
    .mon_evt_i     (mon_evt_i),
    .cmp_hit_core_o(cmp_hit_core_o),
    .cmp_hit_sys_o (trig_cmp_hit_sys),
    .trig_o        (trig),
    .trig_cause_o  (trig_cause),
    .seq_chg_o     (trig_seq_chg),
    .seq_byte_o    (trig_seq_byte),
    .state_o       (trig_state),
    .trace_clk_i   (trace_gclk),
    .trace_rst_ni  (trace_rst_ni),
    .sink_trig_o   (sink_trig_o)
  );

  assign evt_trigger = trig;

  // The sequencer's state register (state[1:0] of {triggered, armed, state}) for the
  // instruction encoders' sequencer-state filter; each core domain crosses it itself.
  assign seq_state_o = trig_state[1:0];

  idl_sys_trace #(
    .NUM_CORES(NUM_CORES),
    .W        (W)
  ) u_sys_trace (
    .sys_clk_i        (sys_gclk),
    .sys_rst_ni       (sys_rst_ni),
    .regs             (sys_regs[SYSF_SYSSRC]),
    .ts_i             (sys_ts_o),
    .trig_i           (trig),
    .trig_cause_i     (trig_cause),
    .seq_chg_i        (trig_seq_chg),
    .seq_byte_i       (trig_seq_byte),
    .trig_state_i     (trig_state),
    .rc_halted_i      (ctm_halted_evt),
    .rc_resumed_i     (ctm_resumed_evt),
    .niden_i          (auth_niden_i),
    .idle_o           (sys_src_idle),
    .trace_clk_i      (trace_gclk),
    .trace_rst_ni     (trace_rst_ni),
    .flush_req_i      (src_flush_req_i[NS-1]),
    .flush_sync_i     (src_flush_sync_i[NS-1]),
    .flush_sync_busy_o(sys_flush_busy),
    .fifo_valid_o     (sys_fifo_valid_o),
    .fifo_ready_i     (sys_fifo_ready_i),
    .fifo_data_o      (sys_fifo_data_o),
    .fifo_nbytes_o    (sys_fifo_nbytes_o),
    .fifo_eop_o       (sys_fifo_eop_o),
    .fifo_marker_o    (sys_fifo_marker_o)
  );

  // ---- interface between the cross-trigger hub and the power controller (system) ------
  // Per core i: the hub is the single arbiter between a halt and a quiesce of that core.
  logic [NC-1:0] pwr_q_req;     // power controller wants to quiesce core i (level, held)
  logic [NC-1:0] ctm_q_grant;   // hub: no halt handshake open, none starts while granted
  logic [NC-1:0] ctm_q_deny;    // hub: a halt handshake is open or pending for core i
  logic [NC-1:0] pwr_q_active;  // core i is quiesced
  logic [NC-1:0] ctm_wake;      // hub: halt request for quiesced core i (raise its QACTIVE)
  logic          ctm_busy;      // hub: a halt, resume or step handshake is open on any core

  // ---- cross-trigger hub ---------------------------------------------------------------
  // The hub (frame 6); the run control of each core sits in that core's wrapper, with the
  // crossings of its hits, events, status and commands (doc/ctm.rst).
  idl_ctm #(
    .NUM_CORES(NUM_CORES),
    .NUM_TAPS (NUM_TAPS)
  ) u_ctm (
    .clk_i         (sys_gclk),
    .rst_ni        (sys_rst_ni),
    .regs          (sys_regs[SYSF_CTM]),
    .cmp_hit_core_i(rc_hit_i),
    .cmp_hit_sys_i (trig_cmp_hit_sys),
    .trig_i        (trig),
    .mon_ovf_i     (mon_cnt_ovf_i),
    .cmd_valid_o   (rc_cmd_valid_o),
    .cmd_o         (rc_cmd_o),
    .cmd_busy_i    (rc_cmd_busy_i),
    .evt_halted_i  (rc_evt_halted_i),
    .evt_step_i    (rc_evt_step_i),
    .evt_resumed_i (rc_evt_resumed_i),
    .status_i      (rc_status_i),
    .halted_evt_o  (ctm_halted_evt),
    .resumed_evt_o (ctm_resumed_evt),
    .ext_trig_o    (ctm_ext_trig),
    .irq_o         (evt_ctm),
    .pwr_q_req_i   (pwr_q_req),
    .pwr_q_active_i(pwr_q_active),
    .q_grant_o     (ctm_q_grant),
    .q_deny_o      (ctm_q_deny),
    .wake_o        (ctm_wake),
    .busy_o        (ctm_busy),
    .dbgen_i       (auth_dbgen_i)
  );

  // ---- debug authentication (frame 11; doc/auth.rst) ------------------------------------
  // The lock machine reads the inputs as synchronized here (status; the strap selects the
  // effective level); the gates of the other units synchronize their own copies.
  if (AUTH != 0) begin : g_auth
    logic [2:0] auth_sync;  // {required, dbgen, niden} in the system domain

    idl_sync_2ff #(
      .W        (3),
      .RESET_VAL(3'b111)
    ) u_sync_auth (
      .clk_i (sys_gclk),
      .rst_ni(sys_rst_ni),
      .d_i   ({auth_required_i, auth_dbgen_i, auth_niden_i}),
      .q_o   (auth_sync)
    );

    idl_auth #(
      .DEVICE_ID(JTAG_IDCODE)
    ) u_auth (
      .clk_i          (sys_gclk),
      .rst_ni         (sys_rst_ni),
      .regs           (sys_regs[SYSF_AUTH]),
      .required_i     (auth_sync[2]),
      .dbgen_i        (auth_sync[1]),
      .niden_i        (auth_sync[0]),
      .auth_key_i     (auth_key_i),
      .rng_valid_i    (rng_valid_i),
      .rng_ready_o    (rng_ready_o),
      .rng_data_i     (rng_data_i),
      .dap_level_o    (dap_level_o),
      .dap_policy_ro_o(dap_policy_ro_o),
      .dap_locked_i   (dap_locked_i)
    );
  end else begin : g_no_auth
    // No unit: the path is never locked and no random value is taken (the enables reach
    // the gates as 1 from idl_dts).
    assign rng_ready_o     = 1'b0;
    assign dap_level_o     = idl_auth_pkg::LVL_INV;
    assign dap_policy_ro_o = 1'b0;

    logic unused_auth;
    assign unused_auth = ^{auth_required_i, auth_key_i, rng_valid_i, rng_data_i, dap_locked_i};
  end

  // ---- power and clock controller ------------------------------------------------------
  // idl_pwr (doc/pwr.rst): root gates of every domain and idle gates of the two sinks, the
  // Q-Channels of the cores and the subsystem (state machines on trace_clk_i), isolation of
  // the core inputs, frame 7. Its always-on parts run on the input clocks.
  logic [NS-1:0] src_flush_busy;  // flush with SYNC not yet in the source domain

  assign src_flush_busy = {sys_flush_busy, src_flush_busy_i};

  idl_pwr #(
    .NUM_CORES   (NUM_CORES),
    .RETIRE_WIDTH(RETIRE_WIDTH),
    .NUM_TAPS    (NUM_TAPS)
  ) u_pwr (
    .core_clk_i        (core_clk_i),
    .core_rst_ni       (core_rst_ni),
    .sys_clk_i         (sys_clk_i),
    .sys_rst_ni        (sys_rst_ni),
    .trace_clk_i       (trace_clk_i),
    .trace_rst_ni      (trace_rst_ni),
    .scan_en_i         (dft_scan_en_i),
    .core_gclk_o       (core_gclk),
    .sys_gclk_o        (sys_gclk),
    .trace_gclk_o      (trace_gclk),
    .sink_gclk_o       (sink_gclk_o),
    .msink_gclk_o      (msink_gclk_o),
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
    .flush_req_o       (pwr_flush_req_o),
    .flush_done_i      (pwr_flush_done_i),
    .src_flush_i       (src_flush_req_i & src_flush_sync_i),
    .src_flush_busy_i  (src_flush_busy),
    .ts_stop_o         (ts_stop_o),
    .rt_valid_i        (rt_valid_i),
    .rt_valid_o        (rt_valid_iso_o),
    .rc_halted_i       (rc_halted_i),
    .core_idle_i       (core_idle_i),
    .tap_idle_i        (tap_idle_i),
    .sys_src_idle_i    (sys_src_idle),
    .msink_idle_i      (msink_idle_i),
    .funnel_empty_i    (funnel_empty_i),
    .funnel_tail_i     (funnel_tail_i),
    .funnel_usable_i   (funnel_usable_i),
    .core_q_off_o      (core_q_off_o),
    .sink_idle_i       (sink_idle_i),
    .msink_fifo_empty_i(msink_fifo_empty_i),
    .tport_busy_i      (tport_busy_i),
    .tp_clk_i          (tp_clk_i),
    .tp_rst_ni         (tp_rst_ni),
    .tp_rgclk_o        (tp_rgclk_o),
    .tp_gclk_o         (tp_gclk_o),
    .tport_idle_i      (tport_idle_i),
    .tport_wake_i      (tport_wake_i),
    .sink_wake_i       (sink_wake_i),
    .msink_wake_i      (msink_wake_i),
    .jtag_active_i     (jtag_active_i),
    .dap_pwrup_i       (dap_pwrup_i),
    .dap_pwrup_ack_o   (dap_pwrup_ack_o),
    .dap_access_i      (dap_access_i),
    .apb_psel_i        (apb_psel_i),
    .apb_penable_i     (apb_penable_i),
    .apb_penable_o     (apb_penable_pwr),
    .m_awvalid_i       (m_axi_awvalid_i),
    .m_awready_i       (m_axi_awready_i),
    .m_wvalid_i        (m_axi_wvalid_i),
    .m_bvalid_i        (m_axi_bvalid_i),
    .m_bready_i        (m_axi_bready_i),
    .m_bid_i           (m_axi_bid_i),
    .core_cg_force_o   (core_cg_force_o),
    .sys_cg_force_o    (sys_cg_force_o),
    .regs              (sys_regs[SYSF_PWR])
  );

endmodule
