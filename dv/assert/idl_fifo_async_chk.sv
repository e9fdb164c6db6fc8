// idl_fifo_async_chk: bound checker of idl_fifo_async.
// Write domain: a word is written only with wr_ready_o high (internal fill never above
//   DEPTH); wr_valid_i held with stable wr_data_i until taken (input rule); wr_count_o
//   within 0..DEPTH; the Gray write pointer changes in at most one bit per cycle.
// Read domain: rd_valid_o held with stable rd_data_o until taken; rd_count_o within
//   0..DEPTH and nonzero while rd_valid_o; the Gray read pointer changes in at most one bit.
// Across the domains (words moved counted on each side; the comparison reads the other
//   domain's counter, which is safe in simulation only): never more than DEPTH words held,
//   never a word read that was not written, wr_count_o never below the true fill and
//   rd_count_o never above it. A side in reset has moved no word since the common reset: its
//   counter is taken as 0 then (its clock may never have run, so its counter may not reset).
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

  int unsigned wr_words_q;  // words written since the write side left reset
  int unsigned rd_words_q;  // words read since the read side left reset
  int unsigned wr_words;    // words written, 0 while the write side is in reset
  int unsigned rd_words;    // words read, 0 while the read side is in reset

  assign wr_words = wr_rst_ni ? wr_words_q : 0;
  assign rd_words = rd_rst_ni ? rd_words_q : 0;

  always_ff @(posedge wr_clk_i) begin
    if (!wr_rst_ni) begin
      wr_words_q <= 0;
    end else if (wr_valid_i && wr_ready_o) begin
      wr_words_q <= wr_words_q + 1;
    end
  end

  always_ff @(posedge rd_clk_i) begin
    if (!rd_rst_ni) begin
      rd_words_q <= 0;
    end else if (rd_valid_o && rd_ready_i) begin
      rd_words_q <= rd_words_q + 1;
    end
  end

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

  a_no_overflow: assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni)
    wr_words_q <= rd_words + DEPTH)
    else $error("idl_fifo_async_chk: more than DEPTH words held");

  a_wr_count_safe: assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni)
    32'(wr_count_o) + rd_words >= wr_words_q)
    else $error("idl_fifo_async_chk: wr_count_o below the words held");

  a_no_underflow: assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
    rd_words_q <= wr_words)
    else $error("idl_fifo_async_chk: word read that was not written");

  a_rd_count_safe: assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
    32'(rd_count_o) + rd_words_q <= wr_words)
    else $error("idl_fifo_async_chk: rd_count_o above the words held");
  // verilog_format: on

endmodule
