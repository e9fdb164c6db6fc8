// idl_rf_1r1w_chk: bound checker of idl_rf_1r1w.
// Checks: rd_data_o changes only in the cycle after rd_en_i; addresses within DEPTH.
module idl_rf_1r1w_chk #(
  parameter int unsigned W     = 8,   // word width
  parameter int unsigned DEPTH = 16   // words
) (
  input logic                     wr_clk_i,   // write clock
  input logic                     wr_en_i,    // write
  input logic [$clog2(DEPTH)-1:0] wr_addr_i,  // write address
  input logic                     rd_clk_i,   // read clock
  input logic                     rd_en_i,    // read
  input logic [$clog2(DEPTH)-1:0] rd_addr_i,  // read address
  input logic [W-1:0]             rd_data_o   // read data
);

  // The cell has no reset: skip the first edge, where $past has no history.
  bit past_valid;  // set after the first edge

  initial past_valid = 1'b0;  // checker only: the first edge has no history

  always @(posedge rd_clk_i) begin
    past_valid <= 1'b1;
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_rdata_held: assert property (@(posedge rd_clk_i)
    past_valid && !$past(rd_en_i) |-> $stable(rd_data_o))
    else $error("idl_rf_1r1w_chk: rd_data_o changed without a read");

  a_wr_addr_range: assert property (@(posedge wr_clk_i)
    wr_en_i |-> (32'(wr_addr_i) < DEPTH))
    else $error("idl_rf_1r1w_chk: write address at or above DEPTH");

  a_rd_addr_range: assert property (@(posedge rd_clk_i)
    rd_en_i |-> (32'(rd_addr_i) < DEPTH))
    else $error("idl_rf_1r1w_chk: read address at or above DEPTH");
  // verilog_format: on

endmodule
