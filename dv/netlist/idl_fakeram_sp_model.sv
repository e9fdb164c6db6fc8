// idl_fakeram_sp_model (simulation model for netlist simulation): a single-port ASAP7 fakeram
//   macro of 256 words of W bits, as the project models it for make netlist-sim in place of
//   the platform's model (whose write ORs the data into the word). Instantiated by the models
//   named after the macros that syn/idl_sram_sp.sv uses (fakeram7_256x32, fakeram_256x64).
// Function: one access per cycle while ce_in is high: a write (we_in high) stores wd_in at
//   addr_in; a read loads the word at addr_in into rd_out. After a write rd_out is X (the
//   output of a single-port macro after a write is not specified); while ce_in is low rd_out
//   holds. An X on we_in or addr_in during an access, or on ce_in, makes the whole array and
//   rd_out X.
// Latency: 1 cycle read. Handshakes: none. The array starts at X (no initial values).
module idl_fakeram_sp_model #(
  parameter int unsigned W = 32  // word width
) (
  // clock
  input  logic          clk,      // clock
  // access port
  input  logic          ce_in,    // access this cycle
  input  logic          we_in,    // write (1) or read (0)
  input  logic [7:0]    addr_in,  // word address
  input  logic [W-1:0] wd_in,    // write data
  output logic [W-1:0] rd_out    // read data, 1 cycle after a read
);

  logic [W-1:0] mem[256];  // words

  always_ff @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if ((^we_in === 1'bx) || (^addr_in === 1'bx)) begin
        for (int j = 0; j < 256; j++) mem[j] <= 'x;
        rd_out <= 'x;
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end else if (ce_in !== 1'b0) begin
      for (int j = 0; j < 256; j++) mem[j] <= 'x;
      rd_out <= 'x;
    end
  end

endmodule
