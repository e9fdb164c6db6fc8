// idl_ctm_flat: flat-port synthesis top of idl_ctm for the per-unit timing run (make
//   synth-unit UNIT=ctm). The flow cannot take interface ports at the top, so this module
//   carries the register interface of idl_ctm to ports of its own and holds no logic.
// Function: wiring only; idl_ctm's function, latency and handshakes apply unchanged.
// Latency: none added. Handshakes: the reg_* ports are the idl_reg_if device side.
module idl_ctm_flat
  import idl_pkg::*;
  import idl_ctm_pkg::*;
#(
  parameter int unsigned  NUM_CORES = 4,  // cores
  parameter int unsigned  NUM_TAPS  = 4,  // AXI taps
  localparam int unsigned NC        = NUM_CORES,
  localparam int unsigned NT        = NUM_TAPS
) (
  // system domain
  input  logic                       clk_i,           // system clock
  input  logic                       rst_ni,          // synchronous reset
  // registers (frame offsets)
  input  logic                       reg_req_i,       // access request
  input  logic                       reg_we_i,        // write access
  input  logic [FRAME_OFS_W-1:0]     reg_addr_i,      // byte offset
  input  logic [REG_DATA_W-1:0]      reg_wdata_i,     // write data
  input  logic [REG_STRB_W-1:0]      reg_wstrb_i,     // write strobes
  output logic                       reg_ack_o,       // completion pulse
  output logic [REG_DATA_W-1:0]      reg_rdata_o,     // read data
  output logic                       reg_err_o,       // error response
  // event inputs
  input  logic [NC-1:0][NUM_CMP-1:0] cmp_hit_core_i,  // comparator hits of core i, crossed
  input  logic [NUM_CMP-1:0]         cmp_hit_sys_i,   // comparator hits, system slices
  input  logic                       trig_i,          // trigger pulse
  input  logic [NT-1:0]              mon_ovf_i,       // monitor counter overflow
  // run control of the cores (system side)
  output logic [NC-1:0]              cmd_valid_o,     // command request
  output rc_cmd_e [NC-1:0]           cmd_o,           // command
  input  logic [NC-1:0]              cmd_busy_i,      // command crossing busy
  input  logic [NC-1:0]              evt_halted_i,    // halted event
  input  logic [NC-1:0]              evt_step_i,      // step-done event
  input  logic [NC-1:0]              evt_resumed_i,   // resumed event
  input  rc_status_t [NC-1:0]        status_i,        // synchronized status
  // outputs
  output logic [NC-1:0]              halted_evt_o,    // to the system source
  output logic [NC-1:0]              resumed_evt_o,   // to the system source
  output logic [NUM_CTI_CH-1:0]      ext_trig_o,      // to the trigger unit
  output logic                       irq_o,           // to frame 0
  // quiesce arbitration
  input  logic [NC-1:0]              pwr_q_req_i,     // quiesce wanted
  input  logic [NC-1:0]              pwr_q_active_i,  // core quiesced
  output logic [NC-1:0]              q_grant_o,       // granted
  output logic [NC-1:0]              q_deny_o,        // denied
  output logic [NC-1:0]              wake_o,          // wake for a held halt
  output logic                       busy_o,          // run control busy
  // SoC invasive debug enable
  input  logic                       dbgen_i          // auth_dbgen_i (asynchronous)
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

  idl_ctm #(
    .NUM_CORES(NUM_CORES),
    .NUM_TAPS (NUM_TAPS)
  ) u_ctm (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .regs          (regs),
    .cmp_hit_core_i(cmp_hit_core_i),
    .cmp_hit_sys_i (cmp_hit_sys_i),
    .trig_i        (trig_i),
    .mon_ovf_i     (mon_ovf_i),
    .cmd_valid_o   (cmd_valid_o),
    .cmd_o         (cmd_o),
    .cmd_busy_i    (cmd_busy_i),
    .evt_halted_i  (evt_halted_i),
    .evt_step_i    (evt_step_i),
    .evt_resumed_i (evt_resumed_i),
    .status_i      (status_i),
    .halted_evt_o  (halted_evt_o),
    .resumed_evt_o (resumed_evt_o),
    .ext_trig_o    (ext_trig_o),
    .irq_o         (irq_o),
    .pwr_q_req_i   (pwr_q_req_i),
    .pwr_q_active_i(pwr_q_active_i),
    .q_grant_o     (q_grant_o),
    .q_deny_o      (q_deny_o),
    .wake_o        (wake_o),
    .busy_o        (busy_o),
    .dbgen_i       (dbgen_i)
  );

endmodule
