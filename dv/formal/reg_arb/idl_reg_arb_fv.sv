// idl_reg_arb_fv: formal harness and properties of idl_reg_arb (SymbiYosys, reg_arb.sby).
// Environment (rtl/if/idl_reg_if.sv rules, assumed for both hosts and for the fabric): a host
//   holds req with a stable command until ack and drops req in the cycle after ack; the
//   fabric acks only while req is high, at the earliest in the cycle after req rises, for
//   one cycle. rdata and err are free. rst_ni is low in the first cycle and free afterwards.
// Properties (doc/regs_uarch.rst, idl_reg_arb): towards the fabric the arbiter keeps the
//   same rules (req held with a stable command until ack, low in the cycle after ack); the
//   command is the granted host's and that host is requesting; a fabric ack goes to exactly
//   one host, the granted one, with rdata and err passed through; an idle arbiter with a
//   request raises bus.req in the next cycle; with both hosts requesting at an idle arbiter,
//   the host not granted last wins; a waiting host sees at most one access of the other host
//   before its own ack (no starvation).
// Form: clocked assert property of one expression (sampled values, as in SVA), $past kept in
//   explicit registers. The harness relies on initial values of its own registers only.
module idl_reg_arb_fv
  import idl_pkg::*;
(
  // clock and reset
  input logic                  clk_i,      // system clock
  input logic                  rst_ni,     // synchronous reset, active low
  // APB host (free, constrained below)
  input logic                  apb_req_i,
  input logic                  apb_we_i,
  input logic [APB_ADDR_W-1:0] apb_addr_i,
  input logic [REG_DATA_W-1:0] apb_wdata_i,
  input logic [REG_STRB_W-1:0] apb_wstrb_i,
  // debug-access host (free, constrained below)
  input logic                  dap_req_i,
  input logic                  dap_we_i,
  input logic [APB_ADDR_W-1:0] dap_addr_i,
  input logic [REG_DATA_W-1:0] dap_wdata_i,
  input logic [REG_STRB_W-1:0] dap_wstrb_i,
  // fabric (free, constrained below)
  input logic                  bus_ack_i,
  input logic [REG_DATA_W-1:0] bus_rdata_i,
  input logic                  bus_err_i
);

  localparam int unsigned CMD_W = 1 + APB_ADDR_W + REG_DATA_W + REG_STRB_W;

  idl_reg_if #(.AW(APB_ADDR_W)) apb ();
  idl_reg_if #(.AW(APB_ADDR_W)) dap ();
  idl_reg_if #(.AW(APB_ADDR_W)) bus ();

  assign apb.req   = apb_req_i;
  assign apb.we    = apb_we_i;
  assign apb.addr  = apb_addr_i;
  assign apb.wdata = apb_wdata_i;
  assign apb.wstrb = apb_wstrb_i;
  assign dap.req   = dap_req_i;
  assign dap.we    = dap_we_i;
  assign dap.addr  = dap_addr_i;
  assign dap.wdata = dap_wdata_i;
  assign dap.wstrb = dap_wstrb_i;
  assign bus.ack   = bus_ack_i;
  assign bus.rdata = bus_rdata_i;
  assign bus.err   = bus_err_i;

  idl_reg_arb u_dut (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .apb   (apb),
    .dap   (dap),
    .bus   (bus)
  );

  logic [CMD_W-1:0] apb_cmd;
  logic [CMD_W-1:0] dap_cmd;
  logic [CMD_W-1:0] bus_cmd;
  logic             owner_dap;  // granted host: the arbiter's registered owner

  assign apb_cmd   = {apb.we, apb.addr, apb.wdata, apb.wstrb};
  assign dap_cmd   = {dap.we, dap.addr, dap.wdata, dap.wstrb};
  assign bus_cmd   = {bus.we, bus.addr, bus.wdata, bus.wstrb};
  assign owner_dap = u_dut.owner_q;

  // ---- previous cycle ------------------------------------------------------------------
  logic             first_q = 1'b1;
  logic             run_q = 1'b0;  // out of reset in the previous cycle
  logic             apb_wait_q;    // APB req high and not acked
  logic             dap_wait_q;
  logic             apb_ack_q;
  logic             dap_ack_q;
  logic [CMD_W-1:0] apb_cmd_q;
  logic [CMD_W-1:0] dap_cmd_q;
  logic             bus_req_q;
  logic             bus_ack_q;
  logic [CMD_W-1:0] bus_cmd_q;
  logic             idle_req_q;    // idle arbiter and a host requesting
  logic             contend_q;     // idle arbiter and both hosts requesting
  logic             owner_dap_q;
  logic [1:0]       apb_waited_q;  // accesses of the other host during this host's request
  logic [1:0]       dap_waited_q;

  always_ff @(posedge clk_i) begin
    first_q     <= 1'b0;
    run_q       <= rst_ni;
    apb_wait_q  <= apb.req && !apb.ack;
    dap_wait_q  <= dap.req && !dap.ack;
    apb_ack_q   <= apb.ack;
    dap_ack_q   <= dap.ack;
    apb_cmd_q   <= apb_cmd;
    dap_cmd_q   <= dap_cmd;
    bus_req_q   <= bus.req;
    bus_ack_q   <= bus.ack;
    bus_cmd_q   <= bus_cmd;
    idle_req_q  <= !bus.req && (apb.req || dap.req);
    contend_q   <= !bus.req && apb.req && dap.req;
    owner_dap_q <= owner_dap;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !apb.req || apb.ack) begin
      apb_waited_q <= '0;
    end else if (dap.ack && apb_waited_q != 2'd3) begin
      apb_waited_q <= apb_waited_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !dap.req || dap.ack) begin
      dap_waited_q <= '0;
    end else if (apb.ack && dap_waited_q != 2'd3) begin
      dap_waited_q <= dap_waited_q + 1'b1;
    end
  end

  // ---- environment ---------------------------------------------------------------------
  logic env_ok;  // the rules of idl_reg_if hold from the previous cycle to this one

  always_comb begin
    env_ok = 1'b1;
    if (run_q && rst_ni) begin
      if (apb_wait_q && !(apb.req && apb_cmd == apb_cmd_q)) env_ok = 1'b0;
      if (dap_wait_q && !(dap.req && dap_cmd == dap_cmd_q)) env_ok = 1'b0;
      if (apb_ack_q && apb.req) env_ok = 1'b0;
      if (dap_ack_q && dap.req) env_ok = 1'b0;
      if (bus.ack && !(bus.req && bus_req_q && !bus_ack_q)) env_ok = 1'b0;
    end
    if (!run_q && rst_ni && bus.ack) env_ok = 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (env_ok);
  end

  // ---- properties ----------------------------------------------------------------------
  // verilog_format: off
  a_bus_held: assert property (@(posedge clk_i) !rst_ni || !run_q || !bus_req_q || bus_ack_q ||
    (bus.req && bus_cmd == bus_cmd_q && owner_dap == owner_dap_q));
  a_bus_drop: assert property (@(posedge clk_i) !rst_ni || !run_q || !bus_ack_q || !bus.req);
  a_bus_cmd: assert property (@(posedge clk_i) !rst_ni || !bus.req ||
    (owner_dap ? (dap.req && bus_cmd == dap_cmd) : (apb.req && bus_cmd == apb_cmd)));
  a_one_ack: assert property (@(posedge clk_i) !rst_ni || !(apb.ack && dap.ack));
  a_ack_forward: assert property (@(posedge clk_i) !rst_ni ||
    ((apb.ack || dap.ack) == (bus.req && bus.ack)));
  a_ack_owner: assert property (@(posedge clk_i) !rst_ni ||
    ((!apb.ack || (apb.req && !owner_dap)) && (!dap.ack || (dap.req && owner_dap))));
  a_rsp_pass: assert property (@(posedge clk_i) !rst_ni ||
    (apb.rdata == bus.rdata && apb.err == bus.err && dap.rdata == bus.rdata &&
     dap.err == bus.err));
  a_idle_grant: assert property (@(posedge clk_i) !rst_ni || !run_q || !idle_req_q || bus.req);
  a_round_robin: assert property (@(posedge clk_i) !rst_ni || !run_q || !contend_q ||
    (bus.req && owner_dap != owner_dap_q));
  a_wait_bound: assert property (@(posedge clk_i) !rst_ni ||
    (apb_waited_q <= 2'd1 && dap_waited_q <= 2'd1));

  // ---- covers --------------------------------------------------------------------------
  c_apb_waits: cover property (@(posedge clk_i) rst_ni && apb_waited_q == 2'd1 && apb.ack);
  c_dap_waits: cover property (@(posedge clk_i) rst_ni && dap_waited_q == 2'd1 && dap.ack);
  c_back_to_back: cover property (@(posedge clk_i) rst_ni && contend_q && bus_ack_q);
  c_reset_busy: cover property (@(posedge clk_i) run_q && !rst_ni && bus.req);
  // verilog_format: on

endmodule
