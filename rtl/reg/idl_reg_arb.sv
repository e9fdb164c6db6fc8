// idl_reg_arb: arbiter of the two register-bus hosts (APB slave and debug-access port) in
// front of the register fabric (system clock domain).
// Function: one access at a time. When idle, a requesting host is granted in the next cycle
//   (bus.req rises one cycle after the host's req); with both requesting, the host that was
//   not granted last wins (round robin), so neither can be starved: a pending request is
//   granted at the next grant at the latest. The grant is held until bus.ack, which is
//   returned to the granted host only, in the same cycle (ack, rdata, err pass through).
// Latency: one cycle from a host's req to bus.req; none on the response.
// Handshakes: idl_reg_if on all three ports. bus.req is low in the cycle after bus.ack, as
//   the interface requires, even when the other host is waiting; the granted host drops its
//   req in that same cycle, so it is never granted twice for one access.
module idl_reg_arb
  import idl_pkg::*;
(
  // clock and reset (system domain)
  input  logic    clk_i,   // system clock
  input  logic    rst_ni,  // synchronous reset, active low
  // hosts
  idl_reg_if.dev  apb,     // APB slave (AW = APB_ADDR_W)
  idl_reg_if.dev  dap,     // debug-access port (AW = APB_ADDR_W)
  // towards the fabric
  idl_reg_if.host bus      // AW = APB_ADDR_W
);

  typedef enum logic {
    HOST_APB = 1'b0,
    HOST_DAP = 1'b1
  } host_e;

  logic  start;    // grant a new access this cycle
  host_e pick;     // host granted by a new access
  logic  busy_q;   // an access is granted and not yet acknowledged
  logic  busy_d;
  host_e owner_q;  // host of the current (or last) access
  host_e owner_d;

  if (apb.AW != APB_ADDR_W || dap.AW != APB_ADDR_W || bus.AW != APB_ADDR_W) begin : g_param_check_aw
    $error("idl_reg_arb: every port must be an idl_reg_if with AW = APB_ADDR_W");
  end

  // ---- grant ------------------------------------------------------------------------------
  assign start = ~busy_q & (apb.req | dap.req);

  // Round robin over two hosts: on contention, the host that was not granted last.
  always_comb begin
    pick = HOST_APB;
    if (apb.req && dap.req) begin
      pick = (owner_q == HOST_APB) ? HOST_DAP : HOST_APB;
    end else if (dap.req) begin
      pick = HOST_DAP;
    end
  end

  always_comb begin
    busy_d  = busy_q;
    owner_d = owner_q;
    if (busy_q && bus.ack) begin
      busy_d = 1'b0;
    end else if (start) begin
      busy_d  = 1'b1;
      owner_d = pick;
    end
  end

  // owner_q is control state (it steers the response and the round-robin order): reset.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      owner_q <= HOST_DAP;
    end else begin
      busy_q  <= busy_d;
      owner_q <= owner_d;
    end
  end

  // ---- command multiplexer ----------------------------------------------------------------
  // Each host holds its command stable until its ack, so a multiplexer steered by the
  // registered owner forwards a stable command.
  assign bus.req   = busy_q;
  assign bus.we    = (owner_q == HOST_DAP) ? dap.we : apb.we;
  assign bus.addr  = (owner_q == HOST_DAP) ? dap.addr : apb.addr;
  assign bus.wdata = (owner_q == HOST_DAP) ? dap.wdata : apb.wdata;
  assign bus.wstrb = (owner_q == HOST_DAP) ? dap.wstrb : apb.wstrb;

  // ---- response ---------------------------------------------------------------------------
  assign apb.ack   = busy_q & bus.ack & (owner_q == HOST_APB);
  assign apb.rdata = bus.rdata;
  assign apb.err   = bus.err;
  assign dap.ack   = busy_q & bus.ack & (owner_q == HOST_DAP);
  assign dap.rdata = bus.rdata;
  assign dap.err   = bus.err;

endmodule
