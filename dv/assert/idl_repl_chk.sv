// idl_repl_chk: bound checker of idl_repl (trace domain).
// Checks, per output (on-chip sink, memory sink, port): valid and payload held stable until
//   taken; each funnel word taken at most once, and exactly once while the branch is enabled
//   and the filter does not leave the word out; a word left out is not offered; an offered
//   data word equals the filtered word; the marker word carries marker, eop,
//   nbytes 0 and data 0 and is offered only after a completed flush for that requester;
//   fun_flush_req_o is a one-cycle pulse, never while a funnel flush is open;
//   sram_flush_done_o only with fun_flush_done_i. With every filter at its reset value the
//   filtered word equals the funnel word and no word is left out.
module idl_repl_chk
  import idl_tport_pkg::*;
#(
  parameter int unsigned W    = 64,  // word width
  localparam int unsigned NB_W = $clog2(W / 8) + 1,
  localparam int unsigned NOUT = REPL_OUTS
) (
  input logic                             clk_i,              // trace clock
  input logic                             rst_ni,             // reset
  input logic                             in_valid,           // funnel word offered
  input logic                             in_ready,           // funnel word taken
  input logic [W-1:0]                     in_data,
  input logic [NOUT-1:0]                  o_valid,            // outputs
  input logic [NOUT-1:0]                  o_ready,
  input logic [NOUT-1:0][W-1:0]           o_data,
  input logic [NOUT-1:0][NB_W-1:0]        o_nbytes,
  input logic [NOUT-1:0]                  o_eop,
  input logic [NOUT-1:0]                  o_marker,
  input logic [NOUT-1:0]                  en_eff,             // branch enabled this cycle
  input logic [NOUT-1:0][W-1:0]           f_word,             // filtered word
  input logic [NOUT-1:0]                  f_omit,             // left out of the output
  input logic [NOUT-1:0][NUM_SRC_IDS-1:0] filter,
  input logic                             fun_flush_req_o,    // flush pulse to the funnel
  input logic                             fun_flush_done_i,   // its completion
  input logic                             sram_flush_done_o,  // completion to the on-chip sink
  input logic [NOUT-1:0]                  marker_pend_q       // marker waiting to be written
);

  logic [NOUT-1:0] got_q;     // the branch took the current funnel word
  logic [NOUT-1:0] data_hs;
  logic            flush_open_q;
  logic            in_hs;

  assign in_hs   = in_valid && in_ready;
  assign data_hs = o_valid & o_ready & ~o_marker;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || in_hs) begin
      got_q <= '0;
    end else begin
      got_q <= got_q | data_hs;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_open_q <= 1'b0;
    end else if (fun_flush_req_o) begin
      flush_open_q <= 1'b1;
    end else if (fun_flush_done_i) begin
      flush_open_q <= 1'b0;
    end
  end

  for (genvar o = 0; o < NOUT; o++) begin : g_out
    // verilog_format: off
    a_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (o_valid[o] && !o_ready[o]) |=>
        (o_valid[o] && $stable({o_data[o], o_marker[o], o_eop[o], o_nbytes[o]})))
      else $error("idl_repl_chk: output %0d dropped valid or changed its word before taken", o);

    a_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_hs[o] |-> !got_q[o])
      else $error("idl_repl_chk: output %0d took one funnel word twice", o);

    a_all: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (in_hs && en_eff[o] && !f_omit[o]) |-> (got_q[o] || data_hs[o]))
      else $error("idl_repl_chk: a funnel word left without enabled output %0d", o);

    a_omitted_not_offered: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (in_valid && f_omit[o] && o_valid[o]) |-> o_marker[o])
      else $error("idl_repl_chk: output %0d offered a word its filter leaves out", o);

    a_filtered_data: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (o_valid[o] && !o_marker[o]) |-> (o_data[o] == f_word[o]))
      else $error("idl_repl_chk: output %0d data is not the filtered word", o);

    a_all_pass: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (in_valid && filter[o] == FILTER_RESET) |-> (!f_omit[o] && f_word[o] == in_data))
      else $error("idl_repl_chk: output %0d changed a word with its filter passing all", o);

    a_marker_word: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (o_valid[o] && o_marker[o]) |-> (o_eop[o] && o_nbytes[o] == '0 && o_data[o] == '0))
      else $error("idl_repl_chk: output %0d marker word with eop low, bytes or data", o);

    a_marker_after_done: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(o_valid[o] && o_marker[o]) |-> marker_pend_q[o])
      else $error("idl_repl_chk: output %0d marker without a completed flush", o);
    // verilog_format: on
  end

  // verilog_format: off
  a_flush_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
    fun_flush_req_o |=> !fun_flush_req_o)
    else $error("idl_repl_chk: fun_flush_req_o longer than one cycle");

  a_flush_single: assert property (@(posedge clk_i) disable iff (!rst_ni)
    fun_flush_req_o |-> !flush_open_q)
    else $error("idl_repl_chk: second funnel flush request while one is open");

  a_sram_done: assert property (@(posedge clk_i) disable iff (!rst_ni)
    sram_flush_done_o |-> fun_flush_done_i)
    else $error("idl_repl_chk: on-chip flush done without the funnel's done");
  // verilog_format: on

  c_both_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fun_flush_done_i && sram_flush_done_o && !marker_pend_q[REPL_OUT_MEM]
    ##1 marker_pend_q[REPL_OUT_MEM]);
  c_mem_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid && got_q[REPL_OUT_SRAM] && !in_ready);
  c_omit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_hs && |f_omit);

endmodule
