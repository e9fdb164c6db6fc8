// fakeram_256x64 (simulation model for netlist simulation): the ASAP7 macro of 256 words of
//   64 bits that syn/idl_sram_sp.sv instantiates, as idl_fakeram_sp_model (function, latency
//   and the behaviour after a write are given there).
// Latency: 1 cycle read. Handshakes: none.
module fakeram_256x64 (
  // clock
  input  logic        clk,      // clock
  // access port
  input  logic        ce_in,    // access this cycle
  input  logic        we_in,    // write (1) or read (0)
  input  logic [7:0]  addr_in,  // word address
  input  logic [63:0] wd_in,    // write data
  output logic [63:0] rd_out    // read data, 1 cycle after a read
);

  idl_fakeram_sp_model #(
    .W(64)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
