// tb_auth_hooks: serves the authentication tests' hooks (test_auth_hooks) in tb_dts.
// Cycle probe: counts the system clock's rising edges and stamps the APB pins (the
// testbench's side of the bus) at each falling edge: a transfer's setup phase (PSEL high,
// PENABLE low) and its PREADY cycle, each numbered by the cycle in which the pins held them.
// The tests derive from these the cycle in which frame 11 saw an access (doc/regs_uarch.rst,
// Access flow and latency), never from the design.
// Preload: forces the failure counts (F, the total) and AUTH_DENIED of idl_auth to the
// requested values for one cycle, from one falling edge to the next, while nothing else
// changes them (the test requests it with the unit idle and no debug-access operation), so
// the registers hold the values afterwards. The forced registers are reached by hierarchical
// name: a test hook into the design's counters, used only by test_auth_sat and test_auth_lkend.
`define AUTH_UNIT tb_dts.dut.u_sys_dom.u_ctrl_dom.g_auth.u_auth

module tb_auth_hooks (
  input logic       clk_i,      // system clock
  input logic       psel_i,     // APB pins
  input logic       penable_i,
  input logic       pready_i,
  input logic       pwrite_i,
  input logic [16:0] paddr_i
);
  initial test_auth_hooks::cyc = 0;

  // cyc is the number of the current cycle from its rising edge on; the pins are sampled at
  // the falling edge, in the middle of the cycle, clear of the edges at which they change.
  always @(posedge clk_i) test_auth_hooks::cyc++;

  always @(negedge clk_i) begin
    if (psel_i === 1'b1 && penable_i === 1'b0) test_auth_hooks::apb_setup_c = test_auth_hooks::cyc;
    if (psel_i === 1'b1 && penable_i === 1'b1 && pready_i === 1'b1) begin
      test_auth_hooks::apb_rdy_c = test_auth_hooks::cyc;
      test_auth_hooks::apb_addr  = paddr_i;
      test_auth_hooks::apb_we    = pwrite_i;
      test_auth_hooks::apb_n++;
    end
  end

  // The preload forces registers of the RTL by name; the netlist (IDL_NETLIST) has none.
`ifndef IDL_NETLIST
  logic [15:0] pl_fails;
  logic [15:0] pl_total;
  logic [15:0] pl_denied;

  always @(negedge clk_i) begin
    if (test_auth_hooks::preload_req && !test_auth_hooks::preload_served) begin
      pl_fails  = test_auth_hooks::preload_fails;
      pl_total  = test_auth_hooks::preload_total;
      pl_denied = test_auth_hooks::preload_denied;
      force `AUTH_UNIT.fails_q = pl_fails;
      force `AUTH_UNIT.fails_total_q = pl_total;
      force `AUTH_UNIT.u_regs.denied_q = pl_denied;
      @(negedge clk_i);
      release `AUTH_UNIT.fails_q;
      release `AUTH_UNIT.fails_total_q;
      release `AUTH_UNIT.u_regs.denied_q;
      test_auth_hooks::preload_req = 0;
      test_auth_hooks::preload_served = 1;
    end
  end
`endif
endmodule

`undef AUTH_UNIT
