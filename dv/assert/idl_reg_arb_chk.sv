// idl_reg_arb_chk: bound checker of idl_reg_arb.
// Every port keeps the idl_reg_if rules (req held until ack, low in the cycle after ack, ack
//   only while req). The arbiter acks at most one host, only the granted one, passes rdata and
//   err back, forwards the granted host's command and holds it until the fabric's ack,
//   raises bus.req in the cycle after an idle cycle with a request, grants the other host
//   under contention, and grants a host that waited through the other's access at the next
//   grant: a host sees at most one access of the other during its request (no starvation).
module idl_reg_arb_chk
  import idl_pkg::*;
(
  input logic                  clk_i,      // system clock
  input logic                  rst_ni,     // system reset
  input logic                  apb_req,    // APB host
  input logic                  apb_we,
  input logic [APB_ADDR_W-1:0] apb_addr,
  input logic [REG_DATA_W-1:0] apb_wdata,
  input logic [REG_STRB_W-1:0] apb_wstrb,
  input logic                  apb_ack,
  input logic [REG_DATA_W-1:0] apb_rdata,
  input logic                  apb_err,
  input logic                  dap_req,    // debug-access host
  input logic                  dap_we,
  input logic [APB_ADDR_W-1:0] dap_addr,
  input logic [REG_DATA_W-1:0] dap_wdata,
  input logic [REG_STRB_W-1:0] dap_wstrb,
  input logic                  dap_ack,
  input logic [REG_DATA_W-1:0] dap_rdata,
  input logic                  dap_err,
  input logic                  bus_req,    // towards the fabric
  input logic                  bus_we,
  input logic [APB_ADDR_W-1:0] bus_addr,
  input logic [REG_DATA_W-1:0] bus_wdata,
  input logic [REG_STRB_W-1:0] bus_wstrb,
  input logic                  bus_ack,
  input logic [REG_DATA_W-1:0] bus_rdata,
  input logic                  bus_err,
  input logic                  owner_q     // granted host: 0 APB, 1 debug-access port
);

  localparam int unsigned CMD_W = 1 + APB_ADDR_W + REG_DATA_W + REG_STRB_W;

  logic [CMD_W-1:0] apb_cmd;  // {we, addr, wdata, wstrb} of each port
  logic [CMD_W-1:0] dap_cmd;
  logic [CMD_W-1:0] bus_cmd;

  assign apb_cmd = {apb_we, apb_addr, apb_wdata, apb_wstrb};
  assign dap_cmd = {dap_we, dap_addr, dap_wdata, dap_wstrb};
  assign bus_cmd = {bus_we, bus_addr, bus_wdata, bus_wstrb};

  logic [1:0] apb_waited_q;  // accesses of the other host during this host's request
  logic [1:0] dap_waited_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !apb_req || apb_ack) begin
      apb_waited_q <= '0;
    end else if (dap_ack && apb_waited_q != 2'd3) begin
      apb_waited_q <= apb_waited_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !dap_req || dap_ack) begin
      dap_waited_q <= '0;
    end else if (apb_ack && dap_waited_q != 2'd3) begin
      dap_waited_q <= dap_waited_q + 1'b1;
    end
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  // ---- hosts' protocol (environment) ------------------------------------------------------
  a_apb_req_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (apb_req && !apb_ack) |=> apb_req)
    else $error("idl_reg_arb_chk: APB host dropped req before ack");

  a_apb_req_drop: assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_ack |=> !apb_req)
    else $error("idl_reg_arb_chk: APB host req high in the cycle after ack");

  a_dap_req_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dap_req && !dap_ack) |=> dap_req)
    else $error("idl_reg_arb_chk: debug-access host dropped req before ack");

  a_dap_req_drop: assert property (@(posedge clk_i) disable iff (!rst_ni)
    dap_ack |=> !dap_req)
    else $error("idl_reg_arb_chk: debug-access host req high in the cycle after ack");

  // ---- responses to the hosts -------------------------------------------------------------
  a_one_ack: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(apb_ack && dap_ack))
    else $error("idl_reg_arb_chk: both hosts acked");

  a_apb_ack_granted: assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_ack |-> (apb_req && bus_ack && !owner_q))
    else $error("idl_reg_arb_chk: APB ack without its grant");

  a_dap_ack_granted: assert property (@(posedge clk_i) disable iff (!rst_ni)
    dap_ack |-> (dap_req && bus_ack && owner_q))
    else $error("idl_reg_arb_chk: debug-access ack without its grant");

  a_ack_forwarded: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus_req && bus_ack) |-> (apb_ack || dap_ack))
    else $error("idl_reg_arb_chk: fabric ack not forwarded");

  a_rsp_pass: assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rdata == bus_rdata && apb_err == bus_err && dap_rdata == bus_rdata && dap_err == bus_err)
    else $error("idl_reg_arb_chk: rdata or err not passed back");

  // ---- fabric side ------------------------------------------------------------------------
  a_bus_cmd_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus_req && !bus_ack) |=> $stable(bus_cmd))
    else $error("idl_reg_arb_chk: fabric command changed before ack");

  a_idle_grant: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!bus_req && (apb_req || dap_req)) |=> bus_req)
    else $error("idl_reg_arb_chk: idle arbiter did not grant a request");

  a_bus_req_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus_req && !bus_ack) |=> (bus_req && $stable(owner_q)))
    else $error("idl_reg_arb_chk: grant changed before ack");

  a_bus_req_drop: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus_req && bus_ack) |=> !bus_req)
    else $error("idl_reg_arb_chk: fabric req high in the cycle after ack");

  a_bus_ack_with_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus_ack |-> bus_req)
    else $error("idl_reg_arb_chk: fabric ack without req");

  a_bus_cmd: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus_req |-> (owner_q ? (dap_req && bus_cmd == dap_cmd) : (apb_req && bus_cmd == apb_cmd)))
    else $error("idl_reg_arb_chk: fabric command is not the granted host's");

  // ---- fairness ---------------------------------------------------------------------------
  a_rr_alternate: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!bus_req && apb_req && dap_req) |=> (bus_req && owner_q != $past(owner_q)))
    else $error("idl_reg_arb_chk: contention not granted to the other host");

  a_no_starve_dap: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus_req && bus_ack && !owner_q && dap_req) |=> ##1 (bus_req && owner_q))
    else $error("idl_reg_arb_chk: waiting debug-access host not granted next");

  a_wait_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_waited_q <= 2'd1 && dap_waited_q <= 2'd1)
    else $error("idl_reg_arb_chk: a host waited through more than one access of the other");

  a_no_starve_apb: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus_req && bus_ack && owner_q && apb_req) |=> ##1 (bus_req && !owner_q))
    else $error("idl_reg_arb_chk: waiting APB host not granted next");
  // verilog_format: on

endmodule
