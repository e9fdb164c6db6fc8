// idl_repl: replicator behind the funnel (trace domain, doc/sink_mem.rst and doc/tport.rst,
//   Replicator).
// Function: forks every funnel word to three outputs (on-chip sink, memory-sink FIFO while
//   mem_en_i, port FIFO while tp_en_i), each through its source filter (idl_repl_parse:
//   bytes of dropped chunks replaced by FUN_PAD, a word of only such bytes and pads left out);
//   merges the stop-flush requests of the two sinks and the port into one funnel flush and
//   returns its completion to every requester (a request during a pending flush joins it);
//   the completion for the memory sink and the port is a marker word written into their FIFO
//   behind the flushed words.
// Latency: combinational fork (a word leaves the funnel in the cycle every branch holds,
//   skips or drops it); fun_flush_req_o one cycle after a request; sram_flush_done_o in the
//   cycle of fun_flush_done_i; the markers offered from the next cycle.
// Handshakes: each output is valid/ready and holds valid and payload until taken; in.ready
//   depends on the outputs' ready and on registers only, never on in.valid or the data (a
//   branch that drops the word still waits for its ready). A branch's enable and its choice
//   between marker and data change only in a cycle in which that branch holds no offered word.
module idl_repl
  import idl_pkg::*;
  import idl_tport_pkg::*;
#(
  parameter int unsigned W = 64,  // funnel word width, 32 or 64
  localparam int unsigned NOUT = REPL_OUTS
) (
  // clock and reset (trace domain)
  input  logic                             clk_i,              // trace clock
  input  logic                             rst_ni,             // synchronous reset, active low
  // funnel output, NUM_LINKS = 1
  idl_word_if.rx                           in,                 // full words
  // outputs, NUM_LINKS = 1 each
  idl_word_if.tx                           sram_out,           // words to the on-chip sink
  idl_word_if.tx                           mem_out,            // words while enabled, marker
  idl_word_if.tx                           tp_out,             // words while enabled, marker
  input  logic                             mem_en_i,           // level: memory sink captures
  input  logic                             tp_en_i,            // level: the port takes words
  input  logic [NOUT-1:0][NUM_SRC_IDS-1:0] filter_i,           // sources passed, per output
  // stop flushes
  input  logic                             sram_flush_req_i,   // pulse: on-chip sink stop
  output logic                             sram_flush_done_o,  // pulse: its flush completed
  input  logic                             mem_flush_req_i,    // pulse: memory-sink stop
  input  logic                             tp_flush_req_i,     // pulse: port stop with flush
  output logic                             fun_flush_req_o,    // pulse to the funnel
  input  logic                             fun_flush_done_i    // pulse from the funnel
);

  localparam int unsigned NB_W = $clog2(W / 8) + 1;

  logic [NOUT-1:0]         en_i_all;      // enables of the branches (on-chip: always)
  logic [NOUT-1:0]         has_marker;    // the branch takes a flush marker
  logic [NOUT-1:0]         o_ready;
  logic [NOUT-1:0]         o_valid;
  logic [NOUT-1:0][W-1:0]  o_data;
  logic [NOUT-1:0][NB_W-1:0] o_nbytes;
  logic [NOUT-1:0]         o_eop;
  logic [NOUT-1:0]         o_marker;
  logic [NOUT-1:0][W-1:0]  f_word;        // filtered word per output
  logic [NOUT-1:0]         f_omit;        // the word is left out of that output
  logic [NOUT-1:0]         sent_q;        // the branch holds (or skipped) the current word
  logic [NOUT-1:0]         sent_d;
  logic [NOUT-1:0]         hold_q;        // the branch offered a word last cycle, not taken
  logic [NOUT-1:0]         en_q;          // enable used while the branch holds a word
  logic [NOUT-1:0]         en_eff;
  logic [NOUT-1:0]         sel_marker_q;
  logic [NOUT-1:0]         sel_marker;
  logic [NOUT-1:0]         marker_pend_q; // the requester's flush completed, marker not written
  logic [NOUT-1:0]         marker_pend_d;
  logic [NOUT-1:0]         take;          // the branch is done with the word after this cycle
  logic [NOUT-1:0]         freq;          // flush requests per requester
  logic [NOUT-1:0]         pend_q;        // flush pending per requester
  logic [NOUT-1:0]         pend_d;
  logic                    flush_start;
  logic                    flush_req_q;

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_repl: W must be 32 or 64");
  end

  // ---- parser and filters ------------------------------------------------------------------
  idl_repl_parse #(
    .W(W)
  ) u_parse (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .word_i  (in.data[0]),
    .adv_i   (in.valid[0] && in.ready[0]),
    .filter_i(filter_i),
    .word_o  (f_word),
    .omit_o  (f_omit)
  );

  // ---- branch selection --------------------------------------------------------------------
  assign en_i_all   = {tp_en_i, mem_en_i, 1'b1};
  assign has_marker = {1'b1, 1'b1, 1'b0};
  assign freq       = {tp_flush_req_i, mem_flush_req_i, sram_flush_req_i};
  assign en_eff     = (hold_q & en_q) | (~hold_q & en_i_all);
  assign sel_marker = (hold_q & sel_marker_q) | (~hold_q & marker_pend_q & has_marker);

  // ---- fork --------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned o = 0; o < NOUT; o++) begin
      take[o]     = sent_q[o] || !en_eff[o] || (!sel_marker[o] && o_ready[o]);
      o_valid[o]  = sel_marker[o] ||
                    (in.valid[0] && en_eff[o] && !sent_q[o] && !f_omit[o]);
      o_data[o]   = sel_marker[o] ? '0 : f_word[o];
      o_nbytes[o] = sel_marker[o] ? '0 : in.nbytes[0];
      o_eop[o]    = sel_marker[o] || in.eop[0];
      o_marker[o] = sel_marker[o] || in.marker[0];
    end
  end

  assign in.ready[0] = &take;

  always_comb begin
    sent_d = '0;
    if (in.valid[0] && !in.ready[0]) begin
      for (int unsigned o = 0; o < NOUT; o++) begin
        sent_d[o] = sent_q[o] || (en_eff[o] && !sel_marker[o] && o_ready[o]);
      end
    end
  end

  // ---- flush merge -------------------------------------------------------------------------
  assign flush_start = (|freq) && (!(|pend_q) || fun_flush_done_i);

  always_comb begin
    pend_d = pend_q;
    if (fun_flush_done_i) begin
      pend_d = '0;
    end
    pend_d = pend_d | freq;
  end

  always_comb begin
    marker_pend_d = marker_pend_q;
    for (int unsigned o = 0; o < NOUT; o++) begin
      if (sel_marker[o] && o_ready[o]) begin
        marker_pend_d[o] = 1'b0;
      end
      if (fun_flush_done_i && pend_q[o] && has_marker[o]) begin
        marker_pend_d[o] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sent_q        <= '0;
      hold_q        <= '0;
      en_q          <= '0;
      sel_marker_q  <= '0;
      marker_pend_q <= '0;
      pend_q        <= '0;
      flush_req_q   <= 1'b0;
    end else begin
      sent_q        <= sent_d;
      hold_q        <= o_valid & ~o_ready;
      en_q          <= en_eff;
      sel_marker_q  <= sel_marker;
      marker_pend_q <= marker_pend_d;
      pend_q        <= pend_d;
      flush_req_q   <= flush_start;
    end
  end

  // ---- outputs -------------------------------------------------------------------------
  assign sram_out.valid[0]  = o_valid[REPL_OUT_SRAM];
  assign sram_out.data[0]   = o_data[REPL_OUT_SRAM];
  assign sram_out.nbytes[0] = o_nbytes[REPL_OUT_SRAM];
  assign sram_out.eop[0]    = o_eop[REPL_OUT_SRAM];
  assign sram_out.marker[0] = o_marker[REPL_OUT_SRAM];
  assign o_ready[REPL_OUT_SRAM] = sram_out.ready[0];

  assign mem_out.valid[0]  = o_valid[REPL_OUT_MEM];
  assign mem_out.data[0]   = o_data[REPL_OUT_MEM];
  assign mem_out.nbytes[0] = o_nbytes[REPL_OUT_MEM];
  assign mem_out.eop[0]    = o_eop[REPL_OUT_MEM];
  assign mem_out.marker[0] = o_marker[REPL_OUT_MEM];
  assign o_ready[REPL_OUT_MEM] = mem_out.ready[0];

  assign tp_out.valid[0]  = o_valid[REPL_OUT_TPORT];
  assign tp_out.data[0]   = o_data[REPL_OUT_TPORT];
  assign tp_out.nbytes[0] = o_nbytes[REPL_OUT_TPORT];
  assign tp_out.eop[0]    = o_eop[REPL_OUT_TPORT];
  assign tp_out.marker[0] = o_marker[REPL_OUT_TPORT];
  assign o_ready[REPL_OUT_TPORT] = tp_out.ready[0];

  assign fun_flush_req_o   = flush_req_q;
  assign sram_flush_done_o = fun_flush_done_i && pend_q[REPL_OUT_SRAM];

endmodule
