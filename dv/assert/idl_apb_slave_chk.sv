// idl_apb_slave_chk: bound checker of idl_apb_slave.
// APB4 side: PENABLE only with PSEL; a setup phase is followed by an access phase; the
//   master holds the transfer while PREADY is low; PREADY only in an access phase; PSLVERR
//   and non-zero PRDATA only with PREADY. Register side (idl_reg_if host): a setup phase
//   raises req in the next cycle; req and the command held until ack; req low in the cycle
//   after ack; ack only while req; the command is the setup phase's, with zero strobes on
//   reads and PADDR[1:0] dropped.
module idl_apb_slave_chk
  import idl_pkg::*;
(
  input logic                  clk_i,      // system clock
  input logic                  rst_ni,     // system reset
  input logic                  psel_i,     // APB4 slave side
  input logic                  penable_i,
  input logic                  pwrite_i,
  input logic [APB_ADDR_W-1:0] paddr_i,
  input logic [REG_DATA_W-1:0] pwdata_i,
  input logic [REG_STRB_W-1:0] pstrb_i,
  input logic [REG_DATA_W-1:0] prdata_o,
  input logic                  pready_o,
  input logic                  pslverr_o,
  input logic                  bus_req,    // register bus (host side)
  input logic                  bus_we,
  input logic [APB_ADDR_W-1:0] bus_addr,
  input logic [REG_DATA_W-1:0] bus_wdata,
  input logic [REG_STRB_W-1:0] bus_wstrb,
  input logic                  bus_ack
);

  localparam int unsigned CMD_W = 1 + APB_ADDR_W + REG_DATA_W + REG_STRB_W;

  logic [APB_ADDR_W-1:0] word_addr;  // PADDR with the byte-in-word bits cleared
  logic [CMD_W-1:0]      apb_cmd;    // {PWRITE, PADDR, PWDATA, PSTRB}
  logic [CMD_W-1:0]      exp_cmd;    // register command expected from this setup phase
  logic [CMD_W-1:0]      bus_cmd;    // {we, addr, wdata, wstrb}

  assign word_addr = {paddr_i[APB_ADDR_W-1:2], 2'b00};
  assign apb_cmd   = {pwrite_i, paddr_i, pwdata_i, pstrb_i};
  assign exp_cmd   = {pwrite_i, word_addr, pwdata_i, pwrite_i ? pstrb_i : REG_STRB_W'(0)};
  assign bus_cmd   = {bus_we, bus_addr, bus_wdata, bus_wstrb};

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  // ---- APB4 master behaviour (environment) ------------------------------------------------
  a_penable_with_psel: assert property (@(posedge clk_i) disable iff (!rst_ni)
    penable_i |-> psel_i)
    else $error("idl_apb_slave_chk: PENABLE without PSEL");

  a_setup_then_access: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (psel_i && !penable_i) |=> (psel_i && penable_i))
    else $error("idl_apb_slave_chk: setup phase not followed by an access phase");

  a_access_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i && $stable(apb_cmd)))
    else $error("idl_apb_slave_chk: master changed a transfer before PREADY");

  // ---- APB4 slave responses ---------------------------------------------------------------
  a_pready_in_access: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pready_o |-> (psel_i && penable_i))
    else $error("idl_apb_slave_chk: PREADY outside an access phase");

  a_pslverr_with_pready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pslverr_o |-> pready_o)
    else $error("idl_apb_slave_chk: PSLVERR without PREADY");

  a_prdata_zero_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pready_o |-> (prdata_o == '0))
    else $error("idl_apb_slave_chk: PRDATA non-zero outside the ack cycle");

  a_pready_is_ack: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pready_o == (bus_req && bus_ack))
    else $error("idl_apb_slave_chk: PREADY differs from the register ack");

  // ---- register-bus host side -------------------------------------------------------------
  a_setup_raises_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (psel_i && !penable_i) |=> bus_req)
    else $error("idl_apb_slave_chk: setup phase did not raise req");

  a_req_command: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (psel_i && !penable_i) |=> (bus_cmd == $past(exp_cmd)))
    else $error("idl_apb_slave_chk: register command differs from the setup phase");

  a_req_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus_req && !bus_ack) |=> (bus_req && $stable(bus_cmd)))
    else $error("idl_apb_slave_chk: req or command changed before ack");

  a_req_drop: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus_req && bus_ack) |=> !bus_req)
    else $error("idl_apb_slave_chk: req high in the cycle after ack");

  a_ack_with_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus_ack |-> bus_req)
    else $error("idl_apb_slave_chk: ack without req");
  // verilog_format: on

endmodule
