// clk_rst_if: carries a clock and its active-low reset into a class through a virtual
// interface. axi_mem_agent waits on the rising edge of clk and idles its channels while
// rst_n is low.
interface clk_rst_if (
  input logic clk,   // clock observed by the class
  input logic rst_n  // reset of that clock's domain, active low
);
endinterface
