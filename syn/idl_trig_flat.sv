// idl_trig_flat: flat-port synthesis top of idl_trig for the per-unit timing run (make
//   synth-unit). The flow cannot take interface ports at the top, so this module carries the
//   register interface of idl_trig to ports of its own and holds no logic.
// Function: wiring only; idl_trig's function, latency and handshakes apply unchanged.
// Latency: none added. Handshakes: the reg_* ports are the idl_reg_if device side.
module idl_trig_flat
  import idl_pkg::*;
  import idl_trig_pkg::*;
#(
  parameter int unsigned  NUM_CORES    = 4,  // cores
  parameter int unsigned  RETIRE_WIDTH = 2,  // retirement slots per core
  parameter int unsigned  NUM_TAPS     = 4,  // AXI taps
  localparam int unsigned NC           = NUM_CORES,
  localparam int unsigned RW           = RETIRE_WIDTH,
  localparam int unsigned NT           = NUM_TAPS
) (
  // system domain
  input  logic                          sys_clk_i,       // system clock
  input  logic                          sys_rst_ni,      // synchronous reset
  input  logic                          scan_en_i,       // DFT: clock gates open
  // registers (frame offsets)
  input  logic                          reg_req_i,       // access request
  input  logic                          reg_we_i,        // write access
  input  logic [FRAME_OFS_W-1:0]        reg_addr_i,      // byte offset
  input  logic [REG_DATA_W-1:0]         reg_wdata_i,     // write data
  input  logic [REG_STRB_W-1:0]         reg_wstrb_i,     // write strobes
  output logic                          reg_ack_o,       // completion pulse
  output logic [REG_DATA_W-1:0]         reg_rdata_o,     // read data
  output logic                          reg_err_o,       // error response
  // core domains
  input  logic [NC-1:0]                 core_clk_i,      // core clocks
  input  logic [NC-1:0]                 core_rst_ni,     // core resets
  input  logic [NC-1:0][RW-1:0]         rt_valid_i,      // slot valid
  input  logic [NC-1:0][RW-1:0][PC_W-1:0] rt_pc_i,       // pc
  input  logic [NC-1:0][RW-1:0][2:0]    rt_itype_i,      // instruction type
  // taps (system domain)
  input  logic [NT-1:0]                 tap_arvalid_i,   // read address valid
  input  logic [NT-1:0]                 tap_arready_i,   // read address ready
  input  logic [NT-1:0][AXI_ADDR_W-1:0] tap_araddr_i,    // read address
  input  logic [NT-1:0]                 tap_awvalid_i,   // write address valid
  input  logic [NT-1:0]                 tap_awready_i,   // write address ready
  input  logic [NT-1:0][AXI_ADDR_W-1:0] tap_awaddr_i,    // write address
  input  logic [NT-1:0]                 tap_rvalid_i,    // read data valid
  input  logic [NT-1:0]                 tap_rready_i,    // read data ready
  input  logic [NT-1:0][AXI_DATA_W-1:0] tap_rdata_i,     // read data
  input  logic [NT-1:0]                 tap_wvalid_i,    // write data valid
  input  logic [NT-1:0]                 tap_wready_i,    // write data ready
  input  logic [NT-1:0][AXI_DATA_W-1:0] tap_wdata_i,     // write data
  // events
  input  logic                          niden_i,         // non-invasive debug enable
  input  logic [NUM_CTI_CH-1:0]         ext_trig_i,      // cross-trigger channels
  input  logic [NT*MON_PER_TAP-1:0]     mon_evt_i,       // monitor events
  // outputs
  output logic [NC-1:0][NUM_CMP-1:0]    cmp_hit_core_o,  // core-domain hit pulses
  output logic [NUM_CMP-1:0]            cmp_hit_sys_o,   // system-domain hit pulses
  output logic                          trig_o,          // trigger pulse
  output logic [7:0]                    trig_cause_o,    // PKT_TRIGGER byte
  output logic                          seq_chg_o,       // sequencer change pulse
  output logic [7:0]                    seq_byte_o,      // PKT_SEQ byte
  output logic [TSTATE_W-1:0]           state_o,         // trigger-unit state
  // trace domain
  input  logic                          trace_clk_i,     // trace clock
  input  logic                          trace_rst_ni,    // trace reset
  output logic                          sink_trig_o      // trigger pulse, trace domain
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

  idl_trig #(
    .NUM_CORES   (NUM_CORES),
    .RETIRE_WIDTH(RETIRE_WIDTH),
    .NUM_TAPS    (NUM_TAPS)
  ) u_trig (
    .sys_clk_i     (sys_clk_i),
    .sys_rst_ni    (sys_rst_ni),
    .scan_en_i     (scan_en_i),
    .regs          (regs),
    .core_clk_i    (core_clk_i),
    .core_rst_ni   (core_rst_ni),
    .rt_valid_i    (rt_valid_i),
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
    .niden_i       (niden_i),
    .ext_trig_i    (ext_trig_i),
    .mon_evt_i     (mon_evt_i),
    .cmp_hit_core_o(cmp_hit_core_o),
    .cmp_hit_sys_o (cmp_hit_sys_o),
    .trig_o        (trig_o),
    .trig_cause_o  (trig_cause_o),
    .seq_chg_o     (seq_chg_o),
    .seq_byte_o    (seq_byte_o),
    .state_o       (state_o),
    .trace_clk_i   (trace_clk_i),
    .trace_rst_ni  (trace_rst_ni),
    .sink_trig_o   (sink_trig_o)
  );

endmodule
