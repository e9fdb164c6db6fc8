// qch_if: one Q-Channel between an SoC power controller (qch_ctrl_model) and a device (the
// DUT's Q pins), with the clock the controller runs on and the clock enable it gives the
// device's domain. The controller drives qreq_n and clk_en; the device drives qaccept_n,
// qdeny and qactive. clk is the domain's clock before the SoC's clock gate (it keeps running
// while the controller has the domain's input clock stopped); rst_n is the reset of the
// controller, the same as the device's.
interface qch_if (
  input logic clk,   // controller clock (free-running)
  input logic rst_n  // controller reset, active low
);
  logic qreq_n;     // controller: quiesce request, active low
  logic qaccept_n;  // device: quiesce accepted, active low
  logic qdeny;      // device: quiesce denied
  logic qactive;    // device: wants to run (hint; needs no clock)
  logic clk_en;     // controller: the domain's input clock runs (testbench clock gate)
endinterface
