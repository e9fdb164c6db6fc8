// idl_repl_chk: bound checker of idl_repl (trace domain).
// Checks, at the funnel side: the parser's replaced bytes and left-out words equal those of
//   a reference parse of the funnel stream kept here (doc/tport.rst, Replicator: each chunk's
//   decision taken from the filter at its ID byte and held to the chunk's end), and no byte
//   is replaced whose chunk's ID byte came with the output's filter at its reset value. At the
//   fork (from the registered stage), per output (on-chip sink, memory sink, port): valid and
//   payload held stable until taken; each stage word taken at most once, and exactly once
//   while the branch is enabled and the filter does not leave the word out; a word left out,
//   and a stage entry without a word, is not offered; an offered data word is the stage's word
//   with the replaced bytes at FUN_PAD (computed here); the marker word carries marker, eop,
//   nbytes 0 and data 0 and is offered only after a completed flush for that requester.
//   Completions: each reaches a requester once per funnel completion it was pending for,
//   exactly behind the funnel words taken up to that completion (counted here).
//   fun_flush_req_o is a one-cycle pulse, never while a funnel flush is open.
module idl_repl_chk
  import idl_pkg::*;
  import idl_tport_pkg::*;
#(
  parameter int unsigned W    = 64,  // word width
  localparam int unsigned NB   = W / 8,
  localparam int unsigned NB_W = $clog2(NB) + 1,
  localparam int unsigned NOUT = REPL_OUTS
) (
  input logic                             clk_i,              // trace clock
  input logic                             rst_ni,             // reset
  // funnel side
  input logic                             fun_valid,          // funnel word offered
  input logic                             fun_ready,          // funnel word taken
  input logic [W-1:0]                     fun_data,           // funnel word
  input logic [NOUT-1:0][NB-1:0]          p_repl,             // parser: bytes replaced
  input logic [NOUT-1:0]                  p_omit,             // parser: word left out
  input logic [NOUT-1:0][NUM_SRC_IDS-1:0] filter,
  // stage output
  input logic                             st_valid,           // entry held
  input logic                             st_ready,           // every branch done with it
  input logic                             st_word,            // the entry carries a word
  input logic [W-1:0]                     st_data,
  input logic [NOUT-1:0][NB-1:0]          st_repl,
  input logic [NOUT-1:0]                  st_omit,
  input logic [NOUT-1:0]                  cpl,                // completions at the fork
  // outputs
  input logic [NOUT-1:0]                  o_valid,
  input logic [NOUT-1:0]                  o_ready,
  input logic [NOUT-1:0][W-1:0]           o_data,
  input logic [NOUT-1:0][NB_W-1:0]        o_nbytes,
  input logic [NOUT-1:0]                  o_eop,
  input logic [NOUT-1:0]                  o_marker,
  input logic [NOUT-1:0]                  en_eff,             // branch enabled this cycle
  // flushes
  input logic [NOUT-1:0]                  pend_q,             // requesters pending
  input logic                             fun_flush_req_o,    // flush pulse to the funnel
  input logic                             fun_flush_done_i,   // its completion
  input logic                             sram_flush_done_o,  // completion to the on-chip sink
  input logic [NOUT-1:0]                  marker_pend_q       // marker waiting to be written
);

  logic [NOUT-1:0]        got_q;     // the branch took the current stage word
  logic [NOUT-1:0]        data_hs;
  logic                   flush_open_q;
  logic                   st_leave;  // the stage entry leaves in this cycle
  logic [NOUT-1:0][W-1:0] exp_word;  // the stage's word as output o must see it
  longint unsigned        taken_q;   // funnel words taken into the stage
  longint unsigned        left_q;    // stage words that left through the fork
  longint unsigned        mark_q[NOUT][$];  // per requester: words taken up to its completion
  logic [NOUT-1:0]        cpl_ok;    // a completion is owed and sits behind the right word

  // Reference parse of the funnel stream (doc/stream.rst, Funnel stream and Packets): the
  // state after the words taken so far; the offered word is classified byte by byte with the
  // filters of this cycle, as the word's ID bytes take their decision when it leaves.
  localparam int unsigned SKIP_W = 10;  // 7 timestamp bytes and 255 payload bytes at most

  logic [SKIP_W-1:0]       r_skip_q;     // bytes of the open packet still to come
  logic [SKIP_W-1:0]       r_skip_d;
  logic                    r_lenpend_q;  // the open packet's length byte comes next
  logic                    r_lenpend_d;
  logic [PKT_TSN_W-1:0]    r_tsn_q;      // the open packet's timestamp byte count
  logic [PKT_TSN_W-1:0]    r_tsn_d;
  logic                    r_chunk_q;    // a chunk is open (an ID byte, no pad or sync since)
  logic                    r_chunk_d;
  logic [NOUT-1:0]         r_keep_q;     // the open chunk's decision per output
  logic [NOUT-1:0]         r_keep_d;
  logic [NOUT-1:0]         r_allp_q;     // the filter passed all at the open chunk's ID byte
  logic [NOUT-1:0]         r_allp_d;
  logic [NOUT-1:0][NB-1:0] r_repl;       // bytes the page replaces
  logic [NOUT-1:0][NB-1:0] r_allp_byte;  // bytes of no chunk, or of one opened passing all
  logic [NB-1:0]           r_pad;        // pad bytes at a chunk boundary
  logic [NOUT-1:0]         r_omit;       // the page leaves the word out

  always_comb begin
    logic [7:0] v;
    logic       owned;  // the byte is an ID byte or a packet byte
    logic [3:0] src;
    r_skip_d    = r_skip_q;
    r_lenpend_d = r_lenpend_q;
    r_tsn_d     = r_tsn_q;
    r_chunk_d   = r_chunk_q;
    r_keep_d    = r_keep_q;
    r_allp_d    = r_allp_q;
    r_repl      = '0;
    r_allp_byte = '1;
    r_pad       = '0;
    for (int unsigned q = 0; q < NB; q++) begin
      v     = fun_data[8*q+:8];
      owned = 1'b1;
      if (r_lenpend_d) begin
        r_lenpend_d = 1'b0;
        r_skip_d    = SKIP_W'(r_tsn_d) + SKIP_W'(v);
      end else if (r_skip_d != '0) begin
        r_skip_d = r_skip_d - SKIP_W'(1);
      end else if (v == FUN_PAD) begin
        owned     = 1'b0;
        r_chunk_d = 1'b0;
        r_pad[q]  = 1'b1;
      end else if (v == FUN_SYNC_BYTE) begin
        owned     = 1'b0;
        r_chunk_d = 1'b0;
      end else if (v[7:4] == FUN_ID_BASE[7:4]) begin
        src       = v[3:0];
        r_chunk_d = 1'b1;
        for (int unsigned o = 0; o < NOUT; o++) begin
          r_allp_d[o] = filter[o] == FILTER_RESET;
          r_keep_d[o] = (32'(src) < NUM_SRC_IDS) ? filter[o][src] : r_allp_d[o];
        end
      end else begin
        r_lenpend_d = 1'b1;
        r_tsn_d     = v[PKT_TSN_W-1:0];
      end
      for (int unsigned o = 0; o < NOUT; o++) begin
        if (owned && r_chunk_d) begin
          r_repl[o][q]      = !r_keep_d[o];
          r_allp_byte[o][q] = r_allp_d[o];
        end
      end
    end
    for (int unsigned o = 0; o < NOUT; o++) begin
      r_omit[o] = (r_repl[o] != '0) && ((r_repl[o] | r_pad) == '1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_skip_q    <= '0;
      r_lenpend_q <= 1'b0;
      r_tsn_q     <= '0;
      r_chunk_q   <= 1'b0;
      r_keep_q    <= '1;
      r_allp_q    <= '1;
    end else if (fun_valid && fun_ready) begin
      r_skip_q    <= r_skip_d;
      r_lenpend_q <= r_lenpend_d;
      r_tsn_q     <= r_tsn_d;
      r_chunk_q   <= r_chunk_d;
      r_keep_q    <= r_keep_d;
      r_allp_q    <= r_allp_d;
    end
  end

  assign st_leave = st_valid && st_ready;
  assign data_hs  = o_valid & o_ready & ~o_marker;

  always_comb begin
    for (int unsigned o = 0; o < NOUT; o++) begin
      for (int unsigned q = 0; q < NB; q++) begin
        exp_word[o][8*q+:8] = st_repl[o][q] ? 8'h00 : st_data[8*q+:8];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || st_leave) begin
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

  // Completion order: a requester pending at the funnel's completion is owed one completion,
  // in the cycle in which the last funnel word taken up to it (this cycle's included) leaves
  // the stage, or later with no word left in between.
  always_comb begin
    for (int unsigned o = 0; o < NOUT; o++) begin
      cpl_ok[o] = mark_q[o].size() != 0 && mark_q[o][0] == left_q + longint'(st_leave && st_word);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q <= 0;
      left_q  <= 0;
      for (int unsigned o = 0; o < NOUT; o++) mark_q[o].delete();
    end else begin
      taken_q <= taken_q + longint'(fun_valid && fun_ready);
      left_q  <= left_q + longint'(st_leave && st_word);
      for (int unsigned o = 0; o < NOUT; o++) begin
        if (cpl[o] && mark_q[o].size() != 0) void'(mark_q[o].pop_front());
        if (fun_flush_done_i && pend_q[o])
          mark_q[o].push_back(taken_q + longint'(fun_valid && fun_ready));
      end
    end
  end

  for (genvar o = 0; o < NOUT; o++) begin : g_out
    // verilog_format: off
    // A filter may be written at any time: the rest of a chunk opened under the old filter
    // keeps the old decision, so only the chunk's ID byte decides.
    a_all_pass: assert property (@(posedge clk_i) disable iff (!rst_ni)
      fun_valid |-> ((p_repl[o] & r_allp_byte[o]) == '0))
      else $error("idl_repl_chk: output %0d: a byte replaced in a chunk opened passing all", o);

    a_repl_ref: assert property (@(posedge clk_i) disable iff (!rst_ni)
      fun_valid |-> (p_repl[o] == r_repl[o] && p_omit[o] == r_omit[o]))
      else $error("idl_repl_chk: output %0d: replaced %h omit %b, the page's %h omit %b", o,
                  p_repl[o], p_omit[o], r_repl[o], r_omit[o]);

    a_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (o_valid[o] && !o_ready[o]) |=>
        (o_valid[o] && $stable({o_data[o], o_marker[o], o_eop[o], o_nbytes[o]})))
      else $error("idl_repl_chk: output %0d dropped valid or changed its word before taken", o);

    a_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_hs[o] |-> !got_q[o])
      else $error("idl_repl_chk: output %0d took one stage word twice", o);

    a_all: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (st_leave && st_word && en_eff[o] && !st_omit[o]) |-> (got_q[o] || data_hs[o]))
      else $error("idl_repl_chk: a stage word left without enabled output %0d", o);

    a_omitted_not_offered: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (st_valid && (st_omit[o] || !st_word) && o_valid[o]) |-> o_marker[o])
      else $error("idl_repl_chk: output %0d offered a word its filter leaves out, or none", o);

    a_filtered_data: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (o_valid[o] && !o_marker[o]) |-> (st_word && o_data[o] == exp_word[o]))
      else $error("idl_repl_chk: output %0d data is not the stage's filtered word", o);

    a_marker_word: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (o_valid[o] && o_marker[o]) |-> (o_eop[o] && o_nbytes[o] == '0 && o_data[o] == '0))
      else $error("idl_repl_chk: output %0d marker word with eop low, bytes or data", o);

    a_marker_after_done: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(o_valid[o] && o_marker[o]) |-> marker_pend_q[o])
      else $error("idl_repl_chk: output %0d marker without a completed flush", o);

    a_cpl_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl[o] |-> cpl_ok[o])
      else $error("idl_repl_chk: requester %0d completed without a funnel completion %s", o,
                  "owed or not behind the funnel words taken up to it");

    a_cpl_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_q[o].size() <= 2)
      else $error("idl_repl_chk: requester %0d owed more than two completions", o);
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
    sram_flush_done_o |-> cpl_ok[REPL_OUT_SRAM])
    else $error("idl_repl_chk: on-chip flush done without a completion owed behind its words");
  // verilog_format: on

  c_both_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sram_flush_done_o && cpl[REPL_OUT_MEM] && !marker_pend_q[REPL_OUT_MEM]
    ##1 marker_pend_q[REPL_OUT_MEM]);
  c_mem_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    st_word && got_q[REPL_OUT_SRAM] && !st_ready);
  c_omit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) st_leave && st_word && |st_omit);
  c_cpl_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fun_flush_done_i && |pend_q && !fun_ready && fun_valid);

endmodule
