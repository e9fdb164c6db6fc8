// tb_apb_if: APB4 signals between the testbench master and the slave under test.
interface tb_apb_if (
  input logic clk  // APB clock (system clock)
);
  logic        psel;     // slave select
  logic        penable;  // access phase
  logic        pwrite;   // write transfer
  logic [16:0] paddr;    // byte address
  logic [31:0] pwdata;   // write data
  logic [3:0]  pstrb;    // write strobes
  logic [2:0]  pprot;    // protection type
  logic [31:0] prdata;   // read data
  logic        pready;   // transfer complete
  logic        pslverr;  // error response
endinterface
