// idl_ite_filter_chk: bound checker of idl_ite_filter (reads its internal signals).
// Checks: at most NW entries per cycle; an OVERFLOW marker and a flush entry never share a
//   cycle; nothing is written from a slot while an overflow is open (other than the exit
//   cycle); an event is dropped only in an overflow; the marker is written only with
//   NW entries free.
module idl_ite_filter_chk
  import idl_pkg::*;
#(
  parameter int unsigned RETIRE_WIDTH = 2,  // slots per cycle
  parameter int unsigned NW           = 3,  // writes per cycle
  parameter int unsigned FREE_W       = 5   // width of free_i
) (
  input logic                                clk_i,       // ungated clock
  input logic                                rst_ni,      // reset
  input logic [$clog2(NW+1)-1:0]             wr_num_o,    // entries written
  input logic [FREE_W-1:0]                   free_i,      // free entries
  input logic                                ovf_q,       // overflow open
  input logic                                ovf_exit,    // OVERFLOW written now
  input logic                                ovf_begin,   // overflow begins now
  input logic                                fl_write,    // flush entry written now
  input logic [$clog2(2*RETIRE_WIDTH+1)-1:0] drop_num_o   // events dropped now
);

  /* verilator lint_off CMPCONST */  // constant at NW = 3 (2-bit field), a bound at NW = 2
  a_nw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_num_o <= ($clog2(NW + 1))'(NW))
  else $error("idl_ite_filter_chk: more than NW entries in a cycle");
  /* verilator lint_on CMPCONST */

  a_ovf_flush_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ovf_exit && fl_write))
  else $error("idl_ite_filter_chk: OVERFLOW and flush entry in one cycle");

  a_quiet_in_ovf :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ovf_q && !ovf_exit) |-> (wr_num_o == '0))
  else $error("idl_ite_filter_chk: entry written during an overflow");

  a_drop_in_ovf :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (drop_num_o != '0) |-> ((ovf_q && !ovf_exit) || ovf_begin))
  else $error("idl_ite_filter_chk: event dropped outside an overflow");

  a_exit_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ovf_exit |-> (free_i >= FREE_W'(NW)))
  else $error("idl_ite_filter_chk: OVERFLOW marker written without NW entries free");

endmodule
