// idl_jtag_flat: flat-port synthesis top of the debug-access unit for the per-unit timing
//   run (make synth-unit UNIT=jtag): idl_dap (TAP, TCK side, crossing, system side) and its
//   frame idl_dap_regs, as idl_dts connects them. The flow cannot take interface ports at
//   the top, so the register-bus host and the frame's device side become ports.
// Function: wiring only; the function, latency and handshakes of idl_dap and idl_dap_regs
//   apply unchanged.
// Latency: none added. Handshakes: bus_* is the idl_reg_if host side (AW = APB_ADDR_W),
//   reg_* the frame's idl_reg_if device side (AW = FRAME_OFS_W).
module idl_jtag_flat
  import idl_pkg::*;
(
  // JTAG (TCK domain)
  input  logic                   tck_i,           // test clock
  input  logic                   tck_rst_ni,      // TRST*, synchronized to TCK
  input  logic                   tck_sys_rst_ni,  // rst_ni, synchronized to TCK
  input  logic                   tms_i,           // test mode select
  input  logic                   tdi_i,           // test data in
  output logic                   tdo_o,           // test data out
  output logic                   tdo_oe_o,        // test data out enable
  output logic                   active_o,        // TCK activity level
  output logic                   pwrup_tck_o,     // power-up request, TCK register
  input  logic                   pwrup_ack_i,     // power-up acknowledge (power controller)
  // system domain
  input  logic                   sys_clk_i,       // system clock
  input  logic                   sys_rst_ni,      // system synchronous reset
  // debug-access host towards the register arbiter
  output logic                   bus_req_o,       // access request
  output logic                   bus_we_o,        // write access
  output logic [APB_ADDR_W-1:0]  bus_addr_o,      // byte address
  output logic [REG_DATA_W-1:0]  bus_wdata_o,     // write data
  output logic [REG_STRB_W-1:0]  bus_wstrb_o,     // write strobes
  input  logic                   bus_ack_i,       // completion pulse
  input  logic [REG_DATA_W-1:0]  bus_rdata_i,     // read data
  input  logic                   bus_err_i,       // error response
  // register frame 9
  input  logic                   reg_req_i,       // access request
  input  logic                   reg_we_i,        // write access
  input  logic [FRAME_OFS_W-1:0] reg_addr_i,      // byte offset
  input  logic [REG_DATA_W-1:0]  reg_wdata_i,     // write data
  input  logic [REG_STRB_W-1:0]  reg_wstrb_i,     // write strobes
  output logic                   reg_ack_o,       // completion pulse
  output logic [REG_DATA_W-1:0]  reg_rdata_o,     // read data
  output logic                   reg_err_o,       // error response
  // authentication check (system domain)
  input  idl_auth_pkg::auth_level_e dap_level_i,  // effective authentication level
  input  logic                   dap_policy_ro_i, // policy writes refused
  // status
  output logic                   pwrup_req_o      // power-up request, system domain
);

  idl_reg_if #(.AW(APB_ADDR_W)) bus ();
  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();

  logic                  dap_en;
  logic                  access;
  logic                  err_bus;
  logic                  err_refused;
  logic                  err_locked;
  logic [APB_ADDR_W-1:0] err_addr;
  logic                  err_we;

  assign bus_req_o   = bus.req;
  assign bus_we_o    = bus.we;
  assign bus_addr_o  = bus.addr;
  assign bus_wdata_o = bus.wdata;
  assign bus_wstrb_o = bus.wstrb;
  assign bus.ack     = bus_ack_i;
  assign bus.rdata   = bus_rdata_i;
  assign bus.err     = bus_err_i;

  assign regs.req    = reg_req_i;
  assign regs.we     = reg_we_i;
  assign regs.addr   = reg_addr_i;
  assign regs.wdata  = reg_wdata_i;
  assign regs.wstrb  = reg_wstrb_i;
  assign reg_ack_o   = regs.ack;
  assign reg_rdata_o = regs.rdata;
  assign reg_err_o   = regs.err;

  idl_dap u_dap (
    .tck_i         (tck_i),
    .tck_rst_ni    (tck_rst_ni),
    .tck_sys_rst_ni(tck_sys_rst_ni),
    .tms_i         (tms_i),
    .tdi_i         (tdi_i),
    .tdo_o         (tdo_o),
    .tdo_oe_o      (tdo_oe_o),
    .active_o      (active_o),
    .pwrup_tck_o   (pwrup_tck_o),
    .pwrup_ack_i   (pwrup_ack_i),
    .sys_clk_i     (sys_clk_i),
    .sys_rst_ni    (sys_rst_ni),
    .bus           (bus),
    .dap_en_i      (dap_en),
    .dap_level_i   (dap_level_i),
    .dap_policy_ro_i(dap_policy_ro_i),
    .err_locked_o  (err_locked),
    .pwrup_req_o   (pwrup_req_o),
    .access_o      (access),
    .err_bus_o     (err_bus),
    .err_refused_o (err_refused),
    .err_addr_o    (err_addr),
    .err_we_o      (err_we)
  );

  idl_dap_regs u_dap_regs (
    .clk_i        (sys_clk_i),
    .rst_ni       (sys_rst_ni),
    .regs         (regs),
    .dap_en_o     (dap_en),
    .pwrup_req_i  (pwrup_req_o),
    .access_i     (access),
    .err_bus_i    (err_bus),
    .err_refused_i(err_refused),
    .err_locked_i (err_locked),
    .err_addr_i   (err_addr),
    .err_we_i     (err_we)
  );

endmodule
