// idl_ite_recbuf_chk: bound checker of idl_ite_recbuf.
// Checks: a cycle never writes more entries than are free (the buffer never overflows its
//   storage); the count stays within DEPTH; each registered free-space flag equals its
//   compare of DEPTH - count; the record offered is held stable until stage 2 takes it.
module idl_ite_recbuf_chk
  import idl_ite_pkg::*;
#(
  parameter int unsigned NW    = 3,   // writes per cycle
  parameter int unsigned DEPTH = 16,  // entries
  parameter int unsigned CNT_W = 5    // count width
) (
  input logic                    clk_i,        // gated clock
  input logic                    rst_ni,       // reset
  input logic [$clog2(NW+1)-1:0] wr_num_i,     // entries written
  input logic [NW:0]             free_ge_o,    // bit k: k or more entries free
  input logic [CNT_W-1:0]        count_o,      // entries held
  input logic                    rec_valid_o,  // record offered
  input ite_rec_t                rec_o,        // record
  input logic                    rec_take_i    // record taken
);

  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(wr_num_i) + 32'(count_o)) <= DEPTH)
  else $error("idl_ite_recbuf_chk: more entries written than free");

  /* verilator lint_off CMPCONST */  // constant at NW = 3 (2-bit field), a bound at NW = 2
  a_write_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_num_i <= ($clog2(NW + 1))'(NW))
  else $error("idl_ite_recbuf_chk: more than NW writes in a cycle");
  /* verilator lint_on CMPCONST */

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= CNT_W'(DEPTH))
  else $error("idl_ite_recbuf_chk: count out of range");

  // the flags stage 1 reads, against the count they stand for
  logic [NW:0] free_ge_ref;

  always_comb begin
    for (int unsigned k = 0; k <= NW; k++) begin
      free_ge_ref[k] = (32'(count_o) + k <= DEPTH);
    end
  end

  a_free_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_ge_o == free_ge_ref)
  else $error("idl_ite_recbuf_chk: free-space flags %b, count %0d", free_ge_o, count_o);

  a_rec_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rec_valid_o && !rec_take_i) |=> (rec_valid_o && $stable(
    rec_o
  )))
  else $error("idl_ite_recbuf_chk: record changed before taken");

endmodule
