// idl_sram_sp_chk: bound checker of idl_sram_sp.
// Checks: rdata_o changes only in the cycle after a read request (held across writes and
//   idle cycles); the address is within DEPTH on every request.
module idl_sram_sp_chk #(
  parameter int unsigned W     = 32,   // word width
  parameter int unsigned DEPTH = 1024  // words
) (
  input logic                     clk_i,    // clock
  input logic                     req_i,    // access
  input logic                     we_i,     // write
  input logic [$clog2(DEPTH)-1:0] addr_i,   // address
  input logic [W-1:0]             rdata_o   // read data
);

  // The cell has no reset: skip the first edge, where $past has no history.
  bit past_valid;  // set after the first edge

  initial past_valid = 1'b0;  // checker only: the first edge has no history

  always @(posedge clk_i) begin
    past_valid <= 1'b1;
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_rdata_held: assert property (@(posedge clk_i)
    past_valid && !$past(req_i && !we_i) |-> $stable(rdata_o))
    else $error("idl_sram_sp_chk: rdata_o changed without a read");

  a_addr_range: assert property (@(posedge clk_i)
    req_i |-> (32'(addr_i) < DEPTH))
    else $error("idl_sram_sp_chk: address at or above DEPTH");
  // verilog_format: on

endmodule
