// idl_auth_flat: flat-port synthesis top of the debug authentication unit for the per-unit
//   timing run (make synth-unit UNIT=auth): idl_auth with its frame 11 register bus carried
//   to ports. The flow cannot take interface ports at the top.
// Function: wiring only; the function, latency and handshakes of idl_auth apply unchanged.
// Latency: none added. Handshakes: reg_* is the frame's idl_reg_if device side
//   (AW = FRAME_OFS_W); rng_* is valid/ready.
module idl_auth_flat
  import idl_pkg::*;
  import idl_auth_pkg::*;
(
  // clock and reset (system domain)
  input  logic                   clk_i,            // system clock
  input  logic                   rst_ni,           // synchronous reset
  // register frame 11
  input  logic                   reg_req_i,        // access request
  input  logic                   reg_we_i,         // write access
  input  logic [FRAME_OFS_W-1:0] reg_addr_i,       // byte offset
  input  logic [REG_DATA_W-1:0]  reg_wdata_i,      // write data
  input  logic [REG_STRB_W-1:0]  reg_wstrb_i,      // write strobes
  output logic                   reg_ack_o,        // completion pulse
  output logic [REG_DATA_W-1:0]  reg_rdata_o,      // read data
  output logic                   reg_err_o,        // error response
  // SoC inputs, synchronized
  input  logic                   required_i,       // authentication required
  input  logic                   dbgen_i,          // invasive debug enable
  input  logic                   niden_i,          // non-invasive debug enable
  // key and random-number input
  input  logic [KEY_W-1:0]       auth_key_i,       // device key
  input  logic                   rng_valid_i,      // random value offered
  output logic                   rng_ready_o,      // taken
  input  logic [NONCE_W-1:0]     rng_data_i,       // random value
  // debug-access port check
  output auth_level_e            dap_level_o,      // effective level
  output logic                   dap_policy_ro_o,  // policy writes refused
  input  logic                   dap_locked_i      // pulse: an operation refused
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

  idl_auth u_auth (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .regs           (regs),
    .required_i     (required_i),
    .dbgen_i        (dbgen_i),
    .niden_i        (niden_i),
    .auth_key_i     (auth_key_i),
    .rng_valid_i    (rng_valid_i),
    .rng_ready_o    (rng_ready_o),
    .rng_data_i     (rng_data_i),
    .dap_level_o    (dap_level_o),
    .dap_policy_ro_o(dap_policy_ro_o),
    .dap_locked_i   (dap_locked_i)
  );

endmodule
