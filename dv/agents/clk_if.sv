// clk_if: carries one clock into a class through a virtual interface. retire_bfm waits on
// the rising edge of clk of the core domain it drives.
interface clk_if (
  input logic clk  // clock observed by the class
);
endinterface
