// idl_pwr_flat: flat-port synthesis top of the power and clock controller for the per-unit
//   timing run (make synth-unit UNIT=pwr): idl_pwr alone, its frame-7 register interface
//   carried to ports (the flow cannot take interface ports at the top).
// Function: wiring only; the function, latency and handshakes of idl_pwr apply unchanged.
// Latency: none added. Handshakes: reg_* is the frame's idl_reg_if device side
//   (AW = FRAME_OFS_W).
module idl_pwr_flat
  import idl_pkg::*;
#(
  parameter int unsigned  NUM_CORES    = 4,  // cores
  parameter int unsigned  RETIRE_WIDTH = 2,  // slots per core
  parameter int unsigned  NUM_TAPS     = 4,  // AXI taps
  localparam int unsigned NC           = NUM_CORES,
  localparam int unsigned RW           = RETIRE_WIDTH,
  localparam int unsigned NT           = NUM_TAPS,
  localparam int unsigned NS           = NUM_CORES + NUM_TAPS + 1
) (
  // input clocks and resets, DFT
  input  logic [NC-1:0]          core_clk_i,          // core clocks
  input  logic [NC-1:0]          core_rst_ni,         // core domain resets
  input  logic                   sys_clk_i,           // system clock
  input  logic                   sys_rst_ni,          // system domain reset
  input  logic                   trace_clk_i,         // trace clock
  input  logic                   trace_rst_ni,        // trace domain reset
  input  logic                   scan_en_i,           // DFT: every gate open
  // gated clocks
  output logic [NC-1:0]          core_gclk_o,         // core root-gated clocks
  output logic                   sys_gclk_o,          // system root-gated clock
  output logic                   trace_gclk_o,        // trace root-gated clock
  output logic                   sink_gclk_o,         // on-chip sink clock
  output logic                   msink_gclk_o,        // memory sink clock
  // Q-Channel pins
  input  logic [NC-1:0]          core_qreq_ni,        // core quiesce requests
  output logic [NC-1:0]          core_qaccept_no,     // core accepts
  output logic [NC-1:0]          core_qdeny_o,        // core denies
  output logic [NC-1:0]          core_qactive_o,      // core active
  input  logic                   sys_qreq_ni,         // subsystem quiesce request
  output logic                   sys_qaccept_no,      // subsystem accept
  output logic                   sys_qdeny_o,         // subsystem deny
  output logic                   sys_qactive_o,       // subsystem active
  // cross-trigger hub (system domain)
  output logic [NC-1:0]          q_req_o,             // quiesce of core i wanted
  output logic [NC-1:0]          q_active_o,          // core i quiesced
  input  logic [NC-1:0]          q_grant_i,           // hub grant
  input  logic [NC-1:0]          q_deny_i,            // hub deny
  input  logic [NC-1:0]          wake_i,              // halt held for a quiesced core
  input  logic                   ctm_busy_i,          // run-control handshake open
  // funnel flush and timestamp (trace domain)
  output logic [NS-1:0]          flush_req_o,         // flush requests
  input  logic [NS-1:0]          flush_done_i,        // flush completions
  input  logic [NS-1:0]          src_flush_i,         // funnel's SYNC flush pulses to sources
  input  logic [NS-1:0]          src_flush_busy_i,    // those pulses still crossing
  output logic                   ts_stop_o,           // timestamp stop
  // core inputs (core i domain)
  input  logic [NC-1:0][RW-1:0]  rt_valid_i,          // retirement slot valid
  output logic [NC-1:0][RW-1:0]  rt_valid_o,          // isolated
  input  logic [NC-1:0]          rc_halted_i,         // core halted
  // idle status
  input  logic [NC-1:0]          core_idle_i,         // core trace paths idle
  input  logic [NT-1:0]          tap_idle_i,          // tap trace paths idle
  input  logic                   sys_src_idle_i,      // system source idle
  input  logic                   msink_idle_i,        // memory sink idle
  input  logic                   funnel_empty_i,      // funnel empty
  input  logic [NS-1:0]          funnel_tail_i,       // input k needs a flush
  input  logic [NS-1:0]          funnel_usable_i,     // a flush of k returns a marker
  output logic [NC-1:0]          core_q_off_o,        // core i quiesced, to the funnel
  input  logic                   sink_idle_i,         // on-chip sink idle
  input  logic                   msink_fifo_empty_i,  // memory-sink FIFO empty
  input  logic                   sink_wake_i,         // on-chip sink input arriving
  input  logic                   msink_wake_i,        // memory sink input arriving
  // debug access and APB
  input  logic                   jtag_active_i,       // TCK activity level
  input  logic                   dap_pwrup_i,         // power-up request (TCK register)
  output logic                   dap_pwrup_ack_o,     // power-up acknowledge
  input  logic                   dap_access_i,        // debug access on the bus
  input  logic                   apb_psel_i,          // APB select
  input  logic                   apb_penable_i,       // APB enable
  output logic                   apb_penable_o,       // APB enable to the slave
  // memory-sink AXI master, observed
  input  logic                   m_awvalid_i,         // AWVALID
  input  logic                   m_awready_i,         // AWREADY
  input  logic                   m_wvalid_i,          // WVALID
  input  logic                   m_bvalid_i,          // BVALID
  input  logic                   m_bready_i,          // BREADY
  input  logic [AXI_ID_W-1:0]    m_bid_i,             // BID
  // policy of the encoders' own gates
  output logic [NC-1:0]          core_cg_force_o,     // instruction encoder i (core i)
  output logic                   sys_cg_force_o,      // bus encoders (system)
  // register frame 7
  input  logic                   reg_req_i,           // access request
  input  logic                   reg_we_i,            // write access
  input  logic [FRAME_OFS_W-1:0] reg_addr_i,          // byte offset
  input  logic [REG_DATA_W-1:0]  reg_wdata_i,         // write data
  input  logic [REG_STRB_W-1:0]  reg_wstrb_i,         // write strobes
  output logic                   reg_ack_o,           // completion pulse
  output logic [REG_DATA_W-1:0]  reg_rdata_o,         // read data
  output logic                   reg_err_o            // error response
);

  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();

  assign regs.req    = reg_req_i;
  assign regs.we     = reg_we_i;
  assign regs.addr   = reg_addr_i;
  assign regs.wdata  = reg_wdata_i;
  assign regs.wstrb  = reg_wstrb_i;
  assign reg_ack_o   = regs.ack;
  assign reg_rdata_o = regs.rdata;
  assign reg_err_o   = regs.err;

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
    .scan_en_i         (scan_en_i),
    .core_gclk_o       (core_gclk_o),
    .sys_gclk_o        (sys_gclk_o),
    .trace_gclk_o      (trace_gclk_o),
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
    .q_req_o           (q_req_o),
    .q_active_o        (q_active_o),
    .q_grant_i         (q_grant_i),
    .q_deny_i          (q_deny_i),
    .wake_i            (wake_i),
    .ctm_busy_i        (ctm_busy_i),
    .flush_req_o       (flush_req_o),
    .flush_done_i      (flush_done_i),
    .src_flush_i       (src_flush_i),
    .src_flush_busy_i  (src_flush_busy_i),
    .ts_stop_o         (ts_stop_o),
    .rt_valid_i        (rt_valid_i),
    .rt_valid_o        (rt_valid_o),
    .rc_halted_i       (rc_halted_i),
    .core_idle_i       (core_idle_i),
    .tap_idle_i        (tap_idle_i),
    .sys_src_idle_i    (sys_src_idle_i),
    .msink_idle_i      (msink_idle_i),
    .funnel_empty_i    (funnel_empty_i),
    .funnel_tail_i     (funnel_tail_i),
    .funnel_usable_i   (funnel_usable_i),
    .core_q_off_o      (core_q_off_o),
    .sink_idle_i       (sink_idle_i),
    .msink_fifo_empty_i(msink_fifo_empty_i),
    .sink_wake_i       (sink_wake_i),
    .msink_wake_i      (msink_wake_i),
    .jtag_active_i     (jtag_active_i),
    .dap_pwrup_i       (dap_pwrup_i),
    .dap_pwrup_ack_o   (dap_pwrup_ack_o),
    .dap_access_i      (dap_access_i),
    .apb_psel_i        (apb_psel_i),
    .apb_penable_i     (apb_penable_i),
    .apb_penable_o     (apb_penable_o),
    .m_awvalid_i       (m_awvalid_i),
    .m_awready_i       (m_awready_i),
    .m_wvalid_i        (m_wvalid_i),
    .m_bvalid_i        (m_bvalid_i),
    .m_bready_i        (m_bready_i),
    .m_bid_i           (m_bid_i),
    .core_cg_force_o   (core_cg_force_o),
    .sys_cg_force_o    (sys_cg_force_o),
    .regs              (regs)
  );

endmodule
