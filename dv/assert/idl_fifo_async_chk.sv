// idl_fifo_async_chk: bound checker of idl_fifo_async.
// Write domain: a word is written only with wr_ready_o high (internal fill never above
//   DEPTH); wr_valid_i held with stable wr_data_i until taken (input rule); wr_count_o
//   within 0..DEPTH; the Gray write pointer changes in at most one bit per cycle.
// Read domain: rd_valid_o held with stable rd_data_o until taken; rd_count_o within
//   0..DEPTH and nonzero while rd_valid_o; the Gray read pointer changes in at most one bit.
module idl_fifo_async_chk #(
  parameter int unsigned W     = 8,   // word width
  parameter int unsigned DEPTH = 16   // words
) (
  input logic                   wr_clk_i,    // write clock
  input logic                   wr_rst_ni,   // write reset
  input logic                   wr_valid_i,  // word offered
  input logic                   wr_ready_o,  // space
  input logic [W-1:0]           wr_data_i,   // word
  input logic [$clog2(DEPTH):0] wr_count_o,  // write-side fill
  input logic [$clog2(DEPTH):0] wr_gray_q,   // Gray write pointer
  input logic                   rd_clk_i,    // read clock
  input logic                   rd_rst_ni,   // read reset
  input logic                   rd_valid_o,  // word available
  input logic                   rd_ready_i,  // word taken
  input logic [W-1:0]           rd_data_o,   // word
  input logic [$clog2(DEPTH):0] rd_count_o,  // read-side fill
  input logic [$clog2(DEPTH):0] rd_gray_q    // Gray read pointer
);

  localparam int unsigned CW = $clog2(DEPTH) + 1;

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_wr_count_range: assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni)
    wr_count_o <= CW'(DEPTH))
    else $error("idl_fifo_async_chk: wr_count_o above DEPTH");

  a_wr_not_full: assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni)
    wr_ready_o |-> (wr_count_o < CW'(DEPTH)))
    else $error("idl_fifo_async_chk: wr_ready_o while full");

  a_wr_valid_held: assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni)
    (wr_valid_i && !wr_ready_o) |=> (wr_valid_i && $stable(wr_data_i)))
    else $error("idl_fifo_async_chk: wr_valid_i dropped or wr_data_i changed before taken");

  a_wr_gray_one_bit: assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni)
    $onehot0(wr_gray_q ^ $past(wr_gray_q)))
    else $error("idl_fifo_async_chk: Gray write pointer changed in more than one bit");

  a_rd_count_range: assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
    rd_count_o <= CW'(DEPTH))
    else $error("idl_fifo_async_chk: rd_count_o above DEPTH");

  a_rd_valid_count: assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
    rd_valid_o == (rd_count_o != '0))
    else $error("idl_fifo_async_chk: rd_valid_o disagrees with rd_count_o");

  a_rd_valid_held: assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
    (rd_valid_o && !rd_ready_i) |=> (rd_valid_o && $stable(rd_data_o)))
    else $error("idl_fifo_async_chk: rd_valid_o dropped or rd_data_o changed before taken");

  a_rd_gray_one_bit: assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
    $onehot0(rd_gray_q ^ $past(rd_gray_q)))
    else $error("idl_fifo_async_chk: Gray read pointer changed in more than one bit");
  // verilog_format: on

endmodule
