// idl_repl_chk: bound checker of idl_repl (trace domain).
// Checks: both outputs hold valid and payload stable until taken; the on-chip branch takes
//   every funnel word exactly once, and the memory branch at most once (exactly once while
//   enabled); in.ready is high only when each branch holds the word or takes it now; the
//   marker word carries marker, eop and nbytes 0; fun_flush_req_o is a one-cycle pulse,
//   never while a funnel flush is open; sram_flush_done_o only with fun_flush_done_i; the
//   memory branch offers the marker only after a flush completion for the memory sink.
module idl_repl_chk #(
  parameter int unsigned W    = 64,  // word width
  localparam int unsigned NB_W = $clog2(W / 8) + 1
) (
  input logic            clk_i,              // trace clock
  input logic            rst_ni,             // reset
  input logic            in_valid,           // funnel word offered
  input logic            in_ready,           // funnel word taken
  input logic            sram_valid,         // on-chip branch
  input logic            sram_ready,
  input logic [W-1:0]    sram_data,
  input logic            mem_valid,          // memory branch
  input logic            mem_ready,
  input logic [W-1:0]    mem_data,
  input logic [NB_W-1:0] mem_nbytes,
  input logic            mem_eop,
  input logic            mem_marker,
  input logic            mem_en_eff,         // memory branch enabled this cycle
  input logic            fun_flush_req_o,    // flush pulse to the funnel
  input logic            fun_flush_done_i,   // its completion
  input logic            sram_flush_done_o,  // completion to the on-chip sink
  input logic            marker_pend_q       // marker waiting to be written
);

  logic sram_got_q;   // the on-chip branch took the current funnel word
  logic mem_got_q;    // the memory branch took the current funnel word
  logic flush_open_q; // a funnel flush was requested and has not completed
  logic sram_hs;
  logic mem_data_hs;
  logic in_hs;

  assign sram_hs     = sram_valid && sram_ready;
  assign mem_data_hs = mem_valid && mem_ready && !mem_marker;
  assign in_hs       = in_valid && in_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || in_hs) begin
      sram_got_q <= 1'b0;
      mem_got_q  <= 1'b0;
    end else begin
      sram_got_q <= sram_got_q || sram_hs;
      mem_got_q  <= mem_got_q || mem_data_hs;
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

  // verilog_format: off
  a_sram_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sram_valid && !sram_ready) |=> (sram_valid && $stable(sram_data)))
    else $error("idl_repl_chk: on-chip branch dropped valid or changed data before taken");

  a_mem_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mem_valid && !mem_ready) |=> (mem_valid && $stable({mem_data, mem_marker, mem_eop,
                                                          mem_nbytes})))
    else $error("idl_repl_chk: memory branch dropped valid or changed its word before taken");

  a_sram_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
    sram_hs |-> !sram_got_q)
    else $error("idl_repl_chk: on-chip branch took one funnel word twice");

  a_mem_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_data_hs |-> !mem_got_q)
    else $error("idl_repl_chk: memory branch took one funnel word twice");

  a_sram_all: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_hs |-> (sram_got_q || sram_hs))
    else $error("idl_repl_chk: a funnel word left without the on-chip branch taking it");

  a_mem_all: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_hs && mem_en_eff) |-> (mem_got_q || mem_data_hs))
    else $error("idl_repl_chk: a funnel word left without the enabled memory branch");

  a_marker_word: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mem_valid && mem_marker) |-> (mem_eop && mem_nbytes == '0 && mem_data == '0))
    else $error("idl_repl_chk: marker word with eop low, bytes or data");

  a_marker_after_done: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(mem_valid && mem_marker) |-> marker_pend_q)
    else $error("idl_repl_chk: marker offered without a completed memory-sink flush");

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
    fun_flush_done_i && sram_flush_done_o && !marker_pend_q ##1 marker_pend_q);
  c_mem_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_valid && sram_got_q && !in_ready);

endmodule
