// idl_repl: replicator behind the funnel (trace domain, doc/sink_mem.rst and doc/tport.rst,
//   Replicator).
// Function: parses every funnel word (idl_repl_parse: per output, the bytes of dropped chunks
//   and whether the word is left out) into a registered stage (idl_skid), then forks the
//   stage's word to three outputs (on-chip sink, memory-sink FIFO while mem_en_i, port FIFO
//   while tp_en_i), dropped bytes replaced by FUN_PAD, a word of only such bytes and pads left
//   out; merges the stop-flush requests of the two sinks and the port into one funnel flush;
//   a completion passes through the stage behind the words that left the funnel up to it and
//   reaches each requester at the fork (sram_flush_done_o; a marker word for the memory sink
//   and the port, written into their FIFO behind those words).
// Latency: 1 cycle from the funnel to the outputs (the stage), one word per cycle;
//   fun_flush_req_o one cycle after a request; sram_flush_done_o in the cycle in which the
//   last word that left the funnel up to fun_flush_done_i leaves the stage (1 cycle after it
//   with the stage empty); the markers offered from the cycle after that.
// Handshakes: each output is valid/ready and holds valid and payload until taken; in.ready is
//   a register term (the stage's registered ready), never a function of in.valid or the data;
//   a branch that drops the word still waits for its ready. A branch's enable and its choice
//   between marker and data change only in a cycle in which that branch holds no offered
//   word. empty_o: the stage holds nothing and no completion waits to enter it.
module idl_repl
  import idl_pkg::*;
  import idl_tport_pkg::*;
#(
  parameter int unsigned W = 64,  // funnel word width, 32 or 64
  localparam int unsigned NOUT = REPL_OUTS,
  localparam int unsigned NB   = W / 8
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
  output logic                             empty_o,            // nothing held (quiesce)
  // stop flushes
  input  logic                             sram_flush_req_i,   // pulse: on-chip sink stop
  output logic                             sram_flush_done_o,  // pulse: its flush completed
  input  logic                             mem_flush_req_i,    // pulse: memory-sink stop
  input  logic                             tp_flush_req_i,     // pulse: port stop with flush
  output logic                             fun_flush_req_o,    // pulse to the funnel
  input  logic                             fun_flush_done_i    // pulse from the funnel
);

  localparam int unsigned NB_W = $clog2(NB) + 1;

  // One stage entry: a parsed funnel word, or a completion alone (word 0), with the
  // requesters whose flush completes behind it.
  typedef struct packed {
    logic [NOUT-1:0]         cpl;     // flush completions behind this entry, per requester
    logic                    word;    // the entry carries a funnel word
    logic [NOUT-1:0]         omit;    // the word is left out of output o
    logic [NOUT-1:0][NB-1:0] repl;    // bytes replaced by FUN_PAD, per output
    logic                    marker;  // the funnel word's fields
    logic                    eop;
    logic [NB_W-1:0]         nbytes;
    logic [W-1:0]            data;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // funnel side: parser and stage input
  logic [NOUT-1:0][NB-1:0] p_repl;        // parser: bytes replaced, per output
  logic [NOUT-1:0]         p_omit;        // parser: the word is left out, per output
  logic                    fun_take;      // the funnel word enters the stage
  logic [NOUT-1:0]         cpl_now;       // requesters completing at fun_flush_done_i
  logic                    cpl_pend_q;    // a completion waits for room in the stage
  logic                    cpl_pend_d;
  logic [NOUT-1:0]         cpl_who_q;     // its requesters
  logic [NOUT-1:0]         cpl_who_d;
  logic                    tok;           // a completion enters the stage without a word
  entry_t                  st_in;
  logic                    st_in_valid;
  logic                    st_in_ready;
  // stage output
  entry_t                  st;
  logic                    st_valid;
  logic                    st_ready;      // every branch is done with the entry
  logic                    st_word;       // the entry offers a funnel word
  logic [NOUT-1:0]         cpl;           // completions reaching the requesters now
  // fork
  logic [NOUT-1:0]         en_i_all;      // enables of the branches (on-chip: always)
  logic [NOUT-1:0]         has_marker;    // the branch takes a flush marker
  logic [NOUT-1:0]         o_ready;
  logic [NOUT-1:0]         o_valid;
  logic [NOUT-1:0][W-1:0]  o_data;
  logic [NOUT-1:0][NB_W-1:0] o_nbytes;
  logic [NOUT-1:0]         o_eop;
  logic [NOUT-1:0]         o_marker;
  logic [NOUT-1:0][W-1:0]  f_word;        // the stage's word as output o sees it
  logic [NOUT-1:0]         sent_q;        // the branch holds (or skipped) the current word
  logic [NOUT-1:0]         sent_d;
  logic [NOUT-1:0]         hold_q;        // the branch offered a word last cycle, not taken
  logic [NOUT-1:0]         en_q;          // enable used while the branch holds a word
  logic [NOUT-1:0]         en_eff;
  logic [NOUT-1:0]         sel_marker_q;
  logic [NOUT-1:0]         sel_marker;
  logic [NOUT-1:0]         marker_pend_q; // the requester's flush completed, marker not written
  logic [NOUT-1:0]         marker_pend_d;
  logic [NOUT-1:0]         take;          // the branch is done with the entry after this cycle
  // flush merge
  logic [NOUT-1:0]         freq;          // flush requests per requester
  logic [NOUT-1:0]         pend_q;        // flush pending per requester
  logic [NOUT-1:0]         pend_d;
  logic                    flush_start;
  logic                    flush_req_q;

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_repl: W must be 32 or 64");
  end

  // ---- parser and filters (on the funnel's output word) ------------------------------------
  idl_repl_parse #(
    .W(W)
  ) u_parse (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .word_i  (in.data[0]),
    .adv_i   (fun_take),
    .filter_i(filter_i),
    .repl_o  (p_repl),
    .omit_o  (p_omit)
  );

  // ---- stage input -------------------------------------------------------------------------
  // The funnel's completion belongs behind the words that left the funnel up to its cycle: on
  // the word that enters in that cycle, else on an entry of its own; with the stage full it
  // waits (and holds the funnel) until the stage has room, so no later word overtakes it.
  assign in.ready[0] = st_in_ready && !cpl_pend_q;
  assign fun_take    = in.valid[0] && in.ready[0];
  assign cpl_now     = fun_flush_done_i ? pend_q : '0;
  assign tok         = st_in_ready && (cpl_pend_q || (!fun_take && (|cpl_now)));
  assign st_in_valid = fun_take || tok;

  always_comb begin
    st_in.cpl    = cpl_now | (cpl_pend_q ? cpl_who_q : '0);
    st_in.word   = fun_take;
    st_in.omit   = p_omit;
    st_in.repl   = p_repl;
    st_in.marker = in.marker[0];
    st_in.eop    = in.eop[0];
    st_in.nbytes = in.nbytes[0];
    st_in.data   = in.data[0];
  end

  always_comb begin
    cpl_pend_d = cpl_pend_q;
    cpl_who_d  = cpl_who_q;
    if (st_in_ready) begin
      cpl_pend_d = 1'b0;
      cpl_who_d  = '0;
    end else if (|cpl_now) begin
      cpl_pend_d = 1'b1;
      cpl_who_d  = cpl_who_q | cpl_now;
    end
  end

  // The stage's input valid is high only with its ready, so the skid's input rule (valid
  // held until taken) holds while the entry's content follows the funnel.
  idl_skid #(
    .W(ENTRY_W)
  ) u_stage (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (st_in_valid),
    .in_ready_o (st_in_ready),
    .in_data_i  (st_in),
    .out_valid_o(st_valid),
    .out_ready_i(st_ready),
    .out_data_o (st)
  );

  assign empty_o = !st_valid && st_in_ready && !cpl_pend_q;

  // ---- branch selection --------------------------------------------------------------------
  assign en_i_all   = {tp_en_i, mem_en_i, 1'b1};
  assign has_marker = {1'b1, 1'b1, 1'b0};
  assign freq       = {tp_flush_req_i, mem_flush_req_i, sram_flush_req_i};
  assign en_eff     = (hold_q & en_q) | (~hold_q & en_i_all);
  assign sel_marker = (hold_q & sel_marker_q) | (~hold_q & marker_pend_q & has_marker);
  assign st_word    = st_valid && st.word;

  // ---- fork (from the stage's registers) ---------------------------------------------------
  always_comb begin
    for (int unsigned o = 0; o < NOUT; o++) begin
      for (int unsigned q = 0; q < NB; q++) begin
        f_word[o][8*q+:8] = st.repl[o][q] ? FUN_PAD : st.data[8*q+:8];
      end
    end
  end

  // An entry without a word (a completion) is treated as a word every output leaves out: it
  // leaves once every enabled branch could take a word, so a marker still being written for
  // an earlier completion goes first.
  always_comb begin
    for (int unsigned o = 0; o < NOUT; o++) begin
      take[o]     = sent_q[o] || !en_eff[o] || (!sel_marker[o] && o_ready[o]);
      o_valid[o]  = sel_marker[o] ||
                    (st_word && en_eff[o] && !sent_q[o] && !st.omit[o]);
      o_data[o]   = sel_marker[o] ? '0 : f_word[o];
      o_nbytes[o] = sel_marker[o] ? '0 : st.nbytes;
      o_eop[o]    = sel_marker[o] || st.eop;
      o_marker[o] = sel_marker[o] || st.marker;
    end
  end

  assign st_ready = &take;
  assign cpl      = (st_valid && st_ready) ? st.cpl : '0;

  always_comb begin
    sent_d = '0;
    if (st_valid && !st_ready) begin
      for (int unsigned o = 0; o < NOUT; o++) begin
        sent_d[o] = sent_q[o] || (en_eff[o] && !sel_marker[o] && o_ready[o]);
      end
    end
  end

  // ---- flush merge -------------------------------------------------------------------------
  // A request joins a pending flush; the funnel's completion clears the pending bits (a
  // request in that cycle starts a new flush), and reaches the requesters through the stage.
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
      if (cpl[o] && has_marker[o]) begin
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
      cpl_pend_q    <= 1'b0;
      cpl_who_q     <= '0;
    end else begin
      sent_q        <= sent_d;
      hold_q        <= o_valid & ~o_ready;
      en_q          <= en_eff;
      sel_marker_q  <= sel_marker;
      marker_pend_q <= marker_pend_d;
      pend_q        <= pend_d;
      flush_req_q   <= flush_start;
      cpl_pend_q    <= cpl_pend_d;
      cpl_who_q     <= cpl_who_d;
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
  assign sram_flush_done_o = cpl[REPL_OUT_SRAM];

endmodule
