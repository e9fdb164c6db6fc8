// idl_repl: replicator behind the funnel (trace domain, doc/sink_mem.rst, Replicator).
// Function: forks every funnel word to the on-chip sink and, while mem_en_i is high, to the
//   memory-sink FIFO; merges the two sinks' stop-flush requests into one funnel flush and
//   returns its completion to every requester (a request during a pending flush joins it);
//   the memory sink's completion is a marker word written into its FIFO behind the flushed
//   words.
// Latency: combinational fork (a word leaves the funnel in the cycle both branches hold it);
//   fun_flush_req_o one cycle after a request; sram_flush_done_o in the cycle of
//   fun_flush_done_i; the marker offered from the next cycle.
// Handshakes: each output is valid/ready and holds valid and payload until taken; in.ready
//   depends on the outputs' ready and on registers only, never on in.valid. The memory
//   branch's enable and its choice between marker and data change only in a cycle in which
//   that branch holds no offered word.
module idl_repl
  import idl_pkg::*;
#(
  parameter int unsigned W = 64  // funnel word width, 32 or 64
) (
  // clock and reset (trace domain)
  input  logic   clk_i,              // trace clock
  input  logic   rst_ni,             // synchronous reset, active low
  // funnel output, NUM_LINKS = 1
  idl_word_if.rx in,                 // full words
  // to the on-chip sink and to the memory-sink FIFO, NUM_LINKS = 1 each
  idl_word_if.tx sram_out,           // every word
  idl_word_if.tx mem_out,            // words while enabled, and the flush marker
  input  logic   mem_en_i,           // level: the memory sink captures (synchronized)
  // stop flushes
  input  logic   sram_flush_req_i,   // pulse: on-chip sink stop
  output logic   sram_flush_done_o,  // pulse: its flush completed
  input  logic   mem_flush_req_i,    // pulse: memory-sink stop (synchronized)
  output logic   fun_flush_req_o,    // pulse to the funnel: flush every source with SYNC
  input  logic   fun_flush_done_i    // pulse from the funnel: that flush has left it
);

  logic sram_sent_q;    // the on-chip branch holds the current word
  logic sram_sent_d;
  logic mem_sent_q;     // the memory branch holds the current word
  logic mem_sent_d;
  logic mem_hold_q;     // the memory branch offered a word last cycle that was not taken
  logic mem_en_q;       // enable used while the memory branch holds a word
  logic mem_en_eff;     // enable of the memory branch this cycle
  logic sel_marker_q;   // choice made while the memory branch holds a word
  logic sel_marker;     // the memory branch offers the marker this cycle
  logic marker_pend_q;  // the memory sink's flush completed, marker not yet written
  logic marker_pend_d;
  logic sram_take;      // the on-chip branch holds the word after this cycle
  logic mem_take;       // the memory branch holds (or skips) the word after this cycle
  logic pend_sram_q;    // flush pending for the on-chip sink
  logic pend_sram_d;
  logic pend_mem_q;     // flush pending for the memory sink
  logic pend_mem_d;
  logic flush_start;    // a new funnel flush starts
  logic flush_req_q;

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_repl: W must be 32 or 64");
  end

  // ---- memory-branch selection ---------------------------------------------------------
  assign mem_en_eff = mem_hold_q ? mem_en_q : mem_en_i;
  assign sel_marker = mem_hold_q ? sel_marker_q : marker_pend_q;

  // ---- fork ----------------------------------------------------------------------------
  assign sram_take = sram_sent_q || sram_out.ready[0];
  assign mem_take  = mem_sent_q || !mem_en_eff || (!sel_marker && mem_out.ready[0]);
  assign in.ready  = sram_take && mem_take;

  assign sram_out.valid  = in.valid & ~sram_sent_q;
  assign sram_out.data   = in.data;
  assign sram_out.nbytes = in.nbytes;
  assign sram_out.eop    = in.eop;
  assign sram_out.marker = in.marker;

  always_comb begin
    mem_out.valid[0]  = sel_marker || (in.valid[0] && mem_en_eff && !mem_sent_q);
    mem_out.data[0]   = sel_marker ? '0 : in.data[0];
    mem_out.nbytes[0] = sel_marker ? '0 : in.nbytes[0];
    mem_out.eop[0]    = sel_marker || in.eop[0];
    mem_out.marker[0] = sel_marker;
  end

  always_comb begin
    sram_sent_d = 1'b0;
    mem_sent_d  = 1'b0;
    if (in.valid[0] && !in.ready[0]) begin
      sram_sent_d = sram_take;
      mem_sent_d  = mem_sent_q || (mem_en_eff && !sel_marker && mem_out.ready[0]);
    end
  end

  // ---- flush merge ---------------------------------------------------------------------
  assign flush_start = (sram_flush_req_i || mem_flush_req_i) &&
                       (!(pend_sram_q || pend_mem_q) || fun_flush_done_i);

  always_comb begin
    pend_sram_d = pend_sram_q;
    pend_mem_d  = pend_mem_q;
    if (fun_flush_done_i) begin
      pend_sram_d = 1'b0;
      pend_mem_d  = 1'b0;
    end
    if (sram_flush_req_i) begin
      pend_sram_d = 1'b1;
    end
    if (mem_flush_req_i) begin
      pend_mem_d = 1'b1;
    end
  end

  always_comb begin
    marker_pend_d = marker_pend_q;
    if (sel_marker && mem_out.ready[0]) begin
      marker_pend_d = 1'b0;
    end
    if (fun_flush_done_i && pend_mem_q) begin
      marker_pend_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sram_sent_q   <= 1'b0;
      mem_sent_q    <= 1'b0;
      mem_hold_q    <= 1'b0;
      mem_en_q      <= 1'b0;
      sel_marker_q  <= 1'b0;
      marker_pend_q <= 1'b0;
      pend_sram_q   <= 1'b0;
      pend_mem_q    <= 1'b0;
      flush_req_q   <= 1'b0;
    end else begin
      sram_sent_q   <= sram_sent_d;
      mem_sent_q    <= mem_sent_d;
      mem_hold_q    <= mem_out.valid[0] && !mem_out.ready[0];
      mem_en_q      <= mem_en_eff;
      sel_marker_q  <= sel_marker;
      marker_pend_q <= marker_pend_d;
      pend_sram_q   <= pend_sram_d;
      pend_mem_q    <= pend_mem_d;
      flush_req_q   <= flush_start;
    end
  end

  // ---- outputs -------------------------------------------------------------------------
  assign fun_flush_req_o   = flush_req_q;
  assign sram_flush_done_o = fun_flush_done_i && pend_sram_q;

endmodule
