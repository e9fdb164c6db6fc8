// idl_rst_sync_chk: bound checker of idl_rst_sync (outside test mode).
// Checks: rst_no is low at every clock edge where rst_ni is low (asynchronous assertion);
//   rst_no rises only after rst_ni has been high at the two previous edges (synchronous
//   deassertion); in test mode rst_no equals rst_ni.
module idl_rst_sync_chk (
  input logic clk_i,        // domain clock
  input logic rst_ni,       // asynchronous reset input
  input logic test_mode_i,  // DFT bypass
  input logic rst_no        // domain reset
);

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_assert_async: assert property (@(posedge clk_i) disable iff (test_mode_i)
    !rst_ni |-> !rst_no)
    else $error("idl_rst_sync_chk: rst_no high while rst_ni low");

  a_deassert_sync: assert property (@(posedge clk_i) disable iff (test_mode_i)
    $rose(rst_no) |-> ($past(rst_ni, 1) && $past(rst_ni, 2)))
    else $error("idl_rst_sync_chk: rst_no rose less than two cycles after rst_ni");

  a_test_bypass: assert property (@(posedge clk_i)
    test_mode_i |-> (rst_no == rst_ni))
    else $error("idl_rst_sync_chk: test mode does not pass rst_ni");
  // verilog_format: on

endmodule
