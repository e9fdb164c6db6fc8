// idl_dbg_dom: the debug-access block of idl_dts (flat ports, a layout unit of its own).
// Function: idl_dap (JTAG TAP and debug-access port in TCK, its request and response
//   crossing to the system domain through idl_cdc_req_ack) as a host of the register
//   arbiter, and its frame 9 (idl_dap_regs). The host bus and frame 9 cross the boundary
//   flat. The SoC authentication inputs and the random-number port of the authenticated
//   debug unlock are collected here until that unit is built (rng_ready_o constant 0).
// Clocks: jtag_tck_i for the TAP and the port's TCK side (reset by TRST* and by rst_ni,
//   each synchronized to TCK here); sys_gclk_i (sys_gclk) for the port's system side and
//   frame 9. The crossings are inside idl_dap (common cells).
// Latency: as in idl_dap and idl_dap_regs (doc/jtag.rst).
// Handshakes: dap_* is an idl_reg_if host (req held until the ack pulse), AW = APB_ADDR_W;
//   reg_* is the frame-9 idl_reg_if device; rng_valid_i / rng_ready_o valid/ready.
module idl_dbg_dom
  import idl_pkg::*;
#(
  parameter logic [31:0] JTAG_IDCODE = idl_jtag_pkg::IDCODE_DEFAULT  // JTAG IDCODE
) (
  // JTAG (TCK domain)
  input  logic                    jtag_tck_i,       // test clock
  input  logic                    jtag_trst_ni,     // test reset
  input  logic                    rst_ni,           // asynchronous reset of the subsystem
  input  logic                    dft_test_mode_i,  // reset synchronizer bypass
  input  logic                    jtag_tms_i,       // test mode select
  input  logic                    jtag_tdi_i,       // test data in
  output logic                    jtag_tdo_o,       // test data out
  output logic                    jtag_tdo_oe_o,    // test data out enable
  output logic                    jtag_active_o,    // TCK level: operation or power-up
  // system domain
  input  logic                    sys_gclk_i,       // system clock (root-gated)
  input  logic                    sys_rst_ni,       // system synchronous reset
  output logic                    pwrup_req_o,      // power-up request, system domain
  output logic                    access_o,         // an operation holds the register bus
  // debug-access host into the register arbiter (system domain), AW = APB_ADDR_W
  output logic                    dap_req_o,        // access request
  output logic                    dap_we_o,         // write
  output logic [APB_ADDR_W-1:0]   dap_addr_o,       // byte address
  output logic [REG_DATA_W-1:0]   dap_wdata_o,      // write data
  output logic [REG_STRB_W-1:0]   dap_wstrb_o,      // write strobes
  input  logic                    dap_ack_i,        // completion pulse
  input  logic [REG_DATA_W-1:0]   dap_rdata_i,      // read data, with the ack
  input  logic                    dap_err_i,        // error, with the ack
  // register frame 9 (system domain, device side)
  input  logic                    reg_req_i,        // access request
  input  logic                    reg_we_i,         // write
  input  logic [FRAME_OFS_W-1:0]  reg_addr_i,       // byte offset in the frame
  input  logic [REG_DATA_W-1:0]   reg_wdata_i,      // write data
  input  logic [REG_STRB_W-1:0]   reg_wstrb_i,      // write strobes
  output logic                    reg_ack_o,        // completion pulse
  output logic [REG_DATA_W-1:0]   reg_rdata_o,      // read data, with the ack
  output logic                    reg_err_o,        // error, with the ack
  // SoC authentication (levels, asynchronous) and random-number port (system domain)
  input  logic                    auth_dbgen_i,     // invasive debug enable
  input  logic                    auth_niden_i,     // non-invasive debug enable
  input  logic                    auth_required_i,  // authentication-required strap
  input  logic [AUTH_KEY_W-1:0]   auth_key_i,       // device key
  input  logic                    rng_valid_i,      // random value valid
  output logic                    rng_ready_o,      // random value taken
  input  logic [AUTH_NONCE_W-1:0] rng_data_i        // random value
);

  idl_reg_if #(.AW(APB_ADDR_W)) dap_bus ();
  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();

  logic                  tck_rst_n;      // TRST*, synchronized to TCK
  logic                  tck_sys_rst_n;  // rst_ni, synchronized to TCK
  logic                  dap_en;
  logic                  dap_err_bus;
  logic                  dap_err_refused;
  logic [APB_ADDR_W-1:0] dap_err_addr;
  logic                  dap_err_we;

  assign dap_req_o     = dap_bus.req;
  assign dap_we_o      = dap_bus.we;
  assign dap_addr_o    = dap_bus.addr;
  assign dap_wdata_o   = dap_bus.wdata;
  assign dap_wstrb_o   = dap_bus.wstrb;
  assign dap_bus.ack   = dap_ack_i;
  assign dap_bus.rdata = dap_rdata_i;
  assign dap_bus.err   = dap_err_i;
  assign regs.req      = reg_req_i;
  assign regs.we       = reg_we_i;
  assign regs.addr     = reg_addr_i;
  assign regs.wdata    = reg_wdata_i;
  assign regs.wstrb    = reg_wstrb_i;
  assign reg_ack_o     = regs.ack;
  assign reg_rdata_o   = regs.rdata;
  assign reg_err_o     = regs.err;

  // ---- TCK reset synchronizers --------------------------------------------------------
  // TRST* resets the TAP and the port's TCK side; rst_ni resets the TCK side of the
  // debug-access crossing (both sides of the cell reset together).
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

  // ---- debug-access port and frame 9 ---------------------------------------------------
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
    .active_o      (jtag_active_o),
    .sys_clk_i     (sys_gclk_i),
    .sys_rst_ni    (sys_rst_ni),
    .bus           (dap_bus),
    .dap_en_i      (dap_en),
    .pwrup_req_o   (pwrup_req_o),
    .access_o      (access_o),
    .err_bus_o     (dap_err_bus),
    .err_refused_o (dap_err_refused),
    .err_addr_o    (dap_err_addr),
    .err_we_o      (dap_err_we)
  );

  idl_dap_regs u_dap_regs (
    .clk_i        (sys_gclk_i),
    .rst_ni       (sys_rst_ni),
    .regs         (regs),
    .dap_en_o     (dap_en),
    .pwrup_req_i  (pwrup_req_o),
    .access_i     (access_o),
    .err_bus_i    (dap_err_bus),
    .err_refused_i(dap_err_refused),
    .err_addr_i   (dap_err_addr),
    .err_we_i     (dap_err_we)
  );

  // ---- authenticated debug unlock: not built -------------------------------------------
  // No random value is taken and the authentication inputs have no consumer until the
  // unit is built (doc/known_issues.rst).
  assign rng_ready_o = 1'b0;

  logic unused_auth;
  assign unused_auth = ^{auth_dbgen_i, auth_niden_i, auth_required_i, auth_key_i, rng_valid_i,
                         rng_data_i};

endmodule
