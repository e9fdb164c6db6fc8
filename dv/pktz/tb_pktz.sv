// tb_pktz: unit test of the packetizer idl_pktz at W = FUNNEL_W, from doc/stream.rst (Packets,
// Word link) and doc/pktz.rst (packet building, flush with nbytes 0, pipeline, write rule,
// latency and throughput).
// Stimulus: random messages (every packet type, 0 to 32 payload bytes with random bytes past
//   the length, timestamps with a random number of changed low bytes, SYNC, flush, flush with
//   nbytes 0), random idle gaps, and a FIFO model behind the word link: random reads, a free
//   count fifo_free_i that is registered and conservative (built from a read count that
//   trails the true one), and out.ready = not full as the FIFO's write side sees it.
// Expected words: the shared reference model pktz_model (dv/model) and a reference function
//   in this file, both from the specification; the two are compared on every message and
//   every disagreement fails the test. +REF=tb makes this file's function the one the words
//   are checked against, default +REF=model.
// Checks: every word (valid bytes, nbytes, eop, marker) against the expected queue; bytes past
//   nbytes of a packet word are zero; a packet started only when fifo_free_i covers its words
//   and its marker; words of a packet and its marker on consecutive cycles; words held stable
//   until taken; no word with nothing expected; a packet offered as soon as the pipeline has
//   it (1 cycle after acceptance, or the cycle after the previous packet's last word) and
//   fifo_free_i covers it; an empty packetizer takes a message at once; idle_o.
// Tests, one per file (dv/pktz/pktz_test_*.svh), selected by +TEST=: random, reset (reset
//   under traffic), tput (back-to-back 32-byte SYNC messages), mix (back-to-back random
//   messages), latency (isolated messages), all. +seed=N, +MSGS=N, +DEPTH=N, +FLUSH0=0|1
//   (flush messages with nbytes 0). Coverage: dv/pktz/pktz_cov.svh.
module tb_pktz #(
  parameter int unsigned NUM_CORES       = 4,      // configuration of idl_dts (unused here)
  parameter int unsigned RETIRE_WIDTH    = 2,
  parameter int unsigned NUM_TAPS        = 4,
  parameter int unsigned MAX_OUTSTANDING = 16,
  parameter int unsigned DICT_ENTRIES    = 16,
  parameter int unsigned FUNNEL_W        = 64,     // word width of the packetizer
  parameter int unsigned SINK_BYTES      = 32768,
  parameter int unsigned HIST_BINS       = 16,
  parameter int unsigned TP_MAX_W        = 16,     // release 2 (unused here)
  parameter int unsigned DTRACE          = 1,      // release 2 (unused here)
  parameter int unsigned TS_LINK         = 1,      // release 2 (unused here)
  parameter int unsigned AUTH            = 1       // release 2 (unused here)
);
  timeunit 1ps; timeprecision 1ps;
  import idl_pkg::*;
  import idl_model_pkg::*;

  localparam int unsigned W = FUNNEL_W;
  localparam int unsigned BPW = W / 8;
  localparam int unsigned NB_W = $clog2(BPW) + 1;
  localparam int unsigned PKT_WORDS = (MAX_PKT_BYTES + BPW - 1) / BPW;  // longest packet
  localparam int T_HALF = 1111;  // 450 MHz core clock
  localparam int MAX_CYCLES = 4_000_000;  // watchdog
  // Cycles from the sample at which a message is taken to the sample at which its first word
  // is offered, with the pipeline empty and room in the FIFO (doc/pktz.rst, Latency).
  localparam int PKTZ_LATENCY = 1;

  typedef struct {
    bit [W-1:0]    data;
    int            nbytes;
    bit            eop;
    bit            marker;
    bit            first;    // first word of a packet (or a lone marker)
    int            pkt_words;  // words of its packet (first word only)
    bit            with_marker;  // a flush marker follows the packet (first word only)
    int            msg_no;
  } exp_word_t;

  // ---------------------------------------------------------------------------------------
  // Clock, reset, interfaces, DUT
  // ---------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic [7:0] fifo_free;
  logic idle;

  idl_msg_if msg ();
  idl_word_if #(
    .W(W),
    .NUM_LINKS(1)
  ) out ();

  initial begin
    clk = 1'b0;
    forever #(T_HALF) clk = ~clk;
  end

  idl_pktz #(
    .W(W)
  ) u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .msg        (msg),
    .out        (out),
    .fifo_free_i(fifo_free),
    .idle_o     (idle)
  );

  // ---------------------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------------------
  longint cycle = 0;  // clock cycles since the start
  string  test_name;

  task automatic fail(string why);
    $display("TEST FAILED: [%s] %s (cycle %0d)", test_name, why, cycle);
    $fatal(1, "tb_pktz: %s", why);
  endtask

  // ---------------------------------------------------------------------------------------
  // Functional coverage (cover points of doc/testplan.rst for the packetizer)
  // ---------------------------------------------------------------------------------------
  `include "pktz_cov.svh"

  // ---------------------------------------------------------------------------------------
  // Reference function of this testbench (second reading of the specification)
  // ---------------------------------------------------------------------------------------
  bit        tb_first;     // next packet is the first after reset
  bit [47:0] tb_prev_ts;   // timestamp of the previous packet

  function automatic int tb_tsn(bit [3:0] mtype, bit [47:0] ts);
    if (tb_first || mtype == PKT_SYNC) return TS_BYTES;
    for (int b = TS_BYTES - 1; b >= 0; b--) begin
      if (ts[8*b+:8] != tb_prev_ts[8*b+:8]) return b + 1;
    end
    return 0;
  endfunction

  // Message -> words. A flush message with nbytes 0 carries no packet, only the marker, and
  // leaves the reference timestamp (doc/pktz.rst, Packet building).
  function automatic void tb_ref(mdl_msg_t m, int msg_no, ref exp_word_t q[$]);
    bit [7:0]  bytes[$];
    int        tsn;
    int        nw;
    exp_word_t w;
    if (!(m.flush && m.nbytes == 0)) begin
      tsn = tb_tsn(m.mtype, m.ts);
      bytes.push_back({m.mtype, 1'b0, 3'(tsn)});
      bytes.push_back(8'(m.nbytes));
      for (int b = 0; b < tsn; b++) bytes.push_back(m.ts[8*b+:8]);
      for (int b = 0; b < int'(m.nbytes); b++) bytes.push_back(m.payload[b]);
      tb_first = 0;
      tb_prev_ts = m.ts;
      nw = (bytes.size() + BPW - 1) / BPW;
      for (int i = 0; i < nw; i++) begin
        w = '{default: 0};
        w.first = (i == 0);
        w.pkt_words = nw;
        w.with_marker = m.flush;
        w.msg_no = msg_no;
        for (int b = 0; b < int'(BPW) && i * BPW + b < bytes.size(); b++) begin
          w.data[8*b+:8] = bytes[i*BPW+b];
          w.nbytes++;
        end
        w.eop = (i == nw - 1);
        q.push_back(w);
      end
    end
    if (m.flush) begin
      w = '{default: 0};
      w.eop = 1;
      w.marker = 1;
      w.first = (m.nbytes == 0);
      w.pkt_words = 1;
      w.msg_no = msg_no;
      q.push_back(w);
    end
  endfunction

  // The shared model's words for the same message
  pktz_model model;
  int        n_disagree = 0;
  bit        ref_is_tb;

  function automatic void model_ref(mdl_msg_t m, int msg_no, ref exp_word_t q[$]);
    pktz_model::word_t mw[$];
    exp_word_t w;
    int        k;
    model.msg_to_words(m, mw);
    foreach (mw[i]) begin
      w = '{default: 0};
      w.data = mw[i].data[W-1:0];
      w.nbytes = mw[i].nbytes;
      w.eop = mw[i].eop;
      w.marker = mw[i].marker;
      w.first = (i == 0);
      w.msg_no = msg_no;
      q.push_back(w);
    end
    // words of the packet (all but a trailing marker)
    k = mw.size();
    if (m.flush && k > 0) k--;
    foreach (q[i]) begin
      if (q[i].first) begin
        q[i].pkt_words = (k == 0) ? 1 : k;
        q[i].with_marker = m.flush && k > 0;
      end
    end
  endfunction

  function automatic string word_str(exp_word_t w);
    return $sformatf("{data %h nbytes %0d eop %0b marker %0b}", w.data, w.nbytes, w.eop, w.marker);
  endfunction

  function automatic bit same_word(exp_word_t a, exp_word_t b);
    if (a.nbytes != b.nbytes || a.eop != b.eop || a.marker != b.marker) return 0;
    for (int i = 0; i < a.nbytes && i < int'(BPW); i++) begin
      if (a.data[8*i+:8] != b.data[8*i+:8]) return 0;
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // State of the test
  // ---------------------------------------------------------------------------------------
  exp_word_t exp_q[$];       // words expected on the link, in order
  mdl_msg_t  pend_q[$];      // messages still to offer
  int        depth;          // FIFO depth of the model
  int        occ;            // true FIFO fill
  longint    wr_total;       // words written (through the last edge)
  longint    rd_total;       // words read by the far side
  longint    rd_seen_free;   // read count behind fifo_free_i (trails rd_total)
  longint    rd_seen_full;   // read count behind out.ready (trails rd_total, fresher)
  int        rd_permille;    // read probability per cycle
  bit        in_pkt;         // inside a packet (or before its marker) on the link
  bit        prev_valid;
  bit        prev_ready;
  exp_word_t prev_word;
  logic [W-1:0] prev_data;
  int        empty_cycles;
  longint    last_wr_cycle;      // sample cycle of the last word written
  int        n_msgs = 0;
  int        n_words = 0;
  int        n_markers = 0;
  int        n_tight_start = 0;  // packets started with fifo_free_i exactly their need
  int        n_free_blocked = 0; // cycles a packet waited with fifo_free_i too small
  int        n_backpressure = 0; // cycles a message was offered and not taken
  int        n_b2b = 0;          // first words offered in the cycle after a last word
  int        n_rst_busy = 0;     // reset cycles with a message or packet in the packetizer
  int        n_rst_in_pkt = 0;   // reset cycles inside a packet on the link
  int        n_lone_marker = 0;  // flush-only messages accepted
  int        n_pkt_marker = 0;   // packets accepted with a marker after them
  int        lat_min = 1 << 30;  // acceptance to first word, over packets started at once
  int        lat_max = 0;
  int        n_lat = 0;
  longint    accept_cycle[$];    // cycle each accepted message was taken
  int        n_tsn [TS_BYTES+1];
  int        n_pkt_words [PKT_WORDS+1];
  int        n_last_nb [BPW+1];

  // message source state
  bit [47:0] src_ts;
  bit        msg_hold;           // offered and not yet taken
  int        gap;
  bit        allow_flush0;
  bit        tput_mode;          // far side reads every cycle, counts are fresh, no gaps
  bit        lat_mode;           // offer a message only when the packetizer is empty
  longint    tput_first_cycle;
  longint    tput_last_cycle;
  int        tput_words;

  // ---------------------------------------------------------------------------------------
  // Message generation
  // ---------------------------------------------------------------------------------------
  function automatic mdl_msg_t rand_msg();
    mdl_msg_t  m;
    int        hi;
    int        r;
    bit [47:0] ts_step;
    m = '{default: 0};
    r = $urandom_range(0, 99);
    if (r < 15) m.mtype = PKT_SYNC;
    else if (r < 70) m.mtype = PKT_INST;
    else m.mtype = 4'($urandom_range(3, 9));
    r = $urandom_range(0, 9);
    if (r < 2) m.nbytes = MSG_BYTES;
    else if (r < 3) m.nbytes = 0;
    else m.nbytes = $urandom_range(0, MSG_BYTES);
    for (int b = 0; b < MSG_BYTES; b++) m.payload[b] = 8'($urandom);
    // timestamp: a step forward (a source's timestamps never decrease, doc/stream.rst,
    // Timestamps) whose highest byte is byte hi - 1, so 0 to 6 low bytes change (more where
    // the addition carries; the 48-bit counter wraps, which is a step forward too)
    hi = $urandom_range(0, 6);
    if ($urandom_range(0, 3) == 0) hi = 0;
    if (hi > 0) begin
      ts_step = '0;
      for (int b = 0; b < hi - 1; b++) ts_step[8*b+:8] = 8'($urandom);
      ts_step[8*(hi-1)+:8] = 8'($urandom_range(1, 255));
      src_ts = src_ts + ts_step;
    end
    m.ts = src_ts;
    m.flush = ($urandom_range(0, 9) == 0);
    if (allow_flush0 && $urandom_range(0, 19) == 0) begin
      m.flush = 1;
      m.nbytes = 0;
    end
    if (!allow_flush0 && m.flush && m.nbytes == 0) m.nbytes = 1;
    return m;
  endfunction

  task automatic msg_to_bus(mdl_msg_t m);
    logic [MSG_BYTES*8-1:0] p;
    for (int b = 0; b < MSG_BYTES; b++) p[8*b+:8] = m.payload[b];
    msg.mtype = pkt_type_e'(m.mtype);
    msg.nbytes = MSG_LEN_W'(m.nbytes);
    msg.payload = p;
    msg.ts = m.ts;
    msg.flush = m.flush;
  endtask

  function automatic mdl_msg_t bus_to_msg();
    mdl_msg_t m;
    m.mtype = msg.mtype;
    m.nbytes = msg.nbytes;
    for (int b = 0; b < MSG_BYTES; b++) m.payload[b] = msg.payload[8*b+:8];
    m.ts = msg.ts;
    m.flush = msg.flush;
    return m;
  endfunction

  // A message taken at the last edge: expected words from both readings, compared.
  task automatic accept(mdl_msg_t m);
    exp_word_t qa[$];
    exp_word_t qb[$];
    bit        differ;
    int        tsn;
    int        nbytes;
    int        nw;
    tsn = tb_tsn(m.mtype, m.ts);
    tb_ref(m, n_msgs, qa);
    model_ref(m, n_msgs, qb);
    differ = (qa.size() != qb.size());
    for (int i = 0; !differ && i < qa.size(); i++) begin
      differ = !same_word(qa[i], qb[i]) || qa[i].first != qb[i].first ||
        (qa[i].first &&
         (qa[i].pkt_words != qb[i].pkt_words || qa[i].with_marker != qb[i].with_marker));
    end
    if (differ) begin
      n_disagree++;
      if (n_disagree <= 5) begin
        $write("tb_pktz: MODEL DISAGREEMENT message %0d type %h nbytes %0d flush %0b ", n_msgs,
               m.mtype, m.nbytes, m.flush);
        $display("ts %h: tb %0d words, pktz_model %0d words", m.ts, qa.size(), qb.size());
        foreach (qa[i]) $display("tb_pktz:   tb    %s", word_str(qa[i]));
        foreach (qb[i]) $display("tb_pktz:   model %s", word_str(qb[i]));
      end
    end
    if (ref_is_tb) begin
      foreach (qa[i]) exp_q.push_back(qa[i]);
    end else begin
      foreach (qb[i]) exp_q.push_back(qb[i]);
    end
    if (!(m.flush && m.nbytes == 0)) begin
      nbytes = PKT_HDR_BYTES + tsn + int'(m.nbytes);
      nw = (nbytes + BPW - 1) / BPW;
      n_tsn[tsn]++;
      n_pkt_words[nw]++;
      n_last_nb[nbytes-(nw-1)*BPW]++;
      if (m.flush) n_pkt_marker++;
      cg_pkt_i.sample(tsn, nw, nbytes - (nw - 1) * BPW, int'(m.mtype), m.flush);
      if (m.flush) cg_marker_i.sample(1'b0);
    end else begin
      n_lone_marker++;
      cg_marker_i.sample(1'b1);
    end
    accept_cycle.push_back(cycle);
    n_msgs++;
  endtask

  // ---------------------------------------------------------------------------------------
  // Reset of the DUT, the models and the FIFO (the FIFO's write side shares the reset)
  // ---------------------------------------------------------------------------------------
  task automatic do_reset_state();
    exp_q.delete();
    accept_cycle.delete();
    model.reset();
    tb_first = 1;
    tb_prev_ts = '0;
    occ = 0;
    wr_total = 0;
    rd_total = 0;
    rd_seen_free = 0;
    rd_seen_full = 0;
    in_pkt = 0;
    prev_valid = 0;
    msg_hold = 0;
    empty_cycles = 0;
    last_wr_cycle = -100;
  endtask

  // ---------------------------------------------------------------------------------------
  // One clock cycle: inputs are driven at the negedge, outputs sampled 1 ps later; the
  // transfers sampled here happen at the next posedge.
  // ---------------------------------------------------------------------------------------
  int rst_cycles = 0;  // reset requested for this many cycles

  typedef bit bool_t;

  task automatic cycle_once(bit may_offer);
    int  free_v;
    bit  w_taken;
    bit  m_taken;
    bit  f_backpressure;
    bit  f_blocked;
    bit  f_tight;
    bit  f_b2b;
    exp_word_t got;
    @(negedge clk);
    cycle++;
    if (cycle > MAX_CYCLES) fail("watchdog: cycle limit reached");
    // reset request
    if (rst_cycles > 0) begin
      if (exp_q.size() > 0 || msg_hold) n_rst_busy++;
      if (in_pkt) n_rst_in_pkt++;
      cg_flow_i.sample(1'b0, 1'b0, 1'b0, 1'b0, exp_q.size() > 0, in_pkt);
      rst_n = 1'b0;
      rst_cycles--;
      msg.valid = 1'b0;
      do_reset_state();
      fifo_free = 8'($urandom);
      out.ready = 1'($urandom);
      return;
    end
    rst_n = 1'b1;
    // FIFO far side: random reads, conservative counts trailing the true one
    if (occ > 0 && $urandom_range(0, 999) < rd_permille) begin
      occ--;
      rd_total++;
    end
    if (rd_seen_full < rd_total && $urandom_range(0, 3) != 0) begin
      rd_seen_full = rd_seen_full + $urandom_range(1, int'(rd_total - rd_seen_full));
    end
    if (rd_seen_free < rd_seen_full && $urandom_range(0, 2) != 0) begin
      rd_seen_free = rd_seen_free + $urandom_range(1, int'(rd_seen_full - rd_seen_free));
    end
    if (tput_mode) begin
      rd_seen_full = rd_total;
      rd_seen_free = rd_total;
    end
    free_v = depth - int'(wr_total - rd_seen_free);
    if (free_v < 0 || free_v > 255) fail("testbench: free count out of range");
    fifo_free = 8'(free_v);
    out.ready = (wr_total - rd_seen_full) < depth;
    // message source
    if (!msg_hold) begin
      if (gap > 0) begin
        gap--;
      end
      if (gap == 0 && may_offer && pend_q.size() > 0 &&
          (!lat_mode || (exp_q.size() == 0 && empty_cycles > 0))) begin
        msg_to_bus(pend_q.pop_front());
        msg.valid = 1'b1;
        msg_hold = 1;
      end else begin
        msg.valid = 1'b0;
        msg_to_bus(rand_msg());  // garbage while not valid
        msg.flush = 1'($urandom);
      end
    end
    #1;
    // ---- sample
    w_taken = out.valid && out.ready;
    m_taken = msg.valid && msg.ready;
    f_backpressure = 0;
    f_blocked = 0;
    f_tight = 0;
    f_b2b = 0;
    if (msg.valid === 1'b1 && msg.ready === 1'bx) fail("msg.ready unknown");
    if (msg.valid && !msg.ready) begin
      f_backpressure = 1;
      n_backpressure++;
    end
    // an empty stage 1 takes the message (doc/pktz.rst, Pipeline)
    if (idle && msg.valid && !msg.ready) fail("message not taken by an idle packetizer");
    // held word must be stable
    if (prev_valid && !prev_ready) begin
      if (!out.valid) fail("word withdrawn before it was taken");
      if (out.data != prev_data || out.nbytes != NB_W'(prev_word.nbytes) ||
          out.eop != prev_word.eop || out.marker != prev_word.marker) begin
        fail("word changed while not taken");
      end
    end
    if (out.valid) begin
      if (exp_q.size() == 0) begin
        fail($sformatf(
             "word offered with nothing expected: data %h nbytes %0d eop %0b marker %0b",
             out.data,
             out.nbytes,
             out.eop,
             out.marker
             ));
      end
      got = '{default: 0};
      got.data = out.data;
      got.nbytes = int'(out.nbytes);
      got.eop = out.eop;
      got.marker = out.marker;
      if (!same_word(got, exp_q[0])) begin
        fail($sformatf(
             "message %0d: word %s, expected %s", exp_q[0].msg_no, word_str(got), word_str(exp_q[0])
             ));
      end
      // bytes beyond the length are cleared (doc/pktz.rst, Pipeline, stage 2)
      if (!got.marker) begin
        for (int b = got.nbytes; b < int'(BPW); b++) begin
          if (got.data[8*b+:8] != 0) begin
            fail($sformatf(
                 "message %0d: byte %0d past nbytes %0d is %02h, not cleared",
                 exp_q[0].msg_no,
                 b,
                 got.nbytes,
                 got.data[8*b+:8]
                 ));
          end
        end
      end
      // start of a packet (or lone marker) when not already inside one
      if (!in_pkt && !(prev_valid && !prev_ready)) begin
        int lat;
        if (!exp_q[0].first) fail("packet continues after a gap");
        if (int'(fifo_free) < exp_q[0].pkt_words) begin
          fail($sformatf(
               "packet of %0d words started with fifo_free_i = %0d", exp_q[0].pkt_words, fifo_free
               ));
        end
        // the marker follows on the next cycle, so it needs its place too (doc/pktz.rst)
        if (exp_q[0].with_marker && int'(fifo_free) < exp_q[0].pkt_words + 1) begin
          fail($sformatf(
               "packet of %0d words with a flush marker started with fifo_free_i = %0d",
               exp_q[0].pkt_words,
               fifo_free
               ));
        end
        if (int'(fifo_free) == exp_q[0].pkt_words + int'(exp_q[0].with_marker)) begin
          f_tight = 1;
          n_tight_start++;
        end
        if (last_wr_cycle == cycle - 1) begin
          f_b2b = 1;
          n_b2b++;
        end
        lat = (accept_cycle.size() > 0) ? int'(cycle - accept_cycle[0]) : -1;
        if (lat >= 0 && accept_cycle[0] + PKTZ_LATENCY > last_wr_cycle + 1) begin
          // started with the pipeline empty ahead of it: the stated latency applies
          if (lat < lat_min) lat_min = lat;
          if (lat > lat_max) lat_max = lat;
          n_lat++;
          if (lat_mode && lat != PKTZ_LATENCY) begin
            fail($sformatf(
                 "message %0d: first word offered %0d cycles after the message was taken, not %0d",
                 exp_q[0].msg_no,
                 lat,
                 PKTZ_LATENCY
                 ));
          end
        end
      end
    end else begin
      if (in_pkt)
        fail($sformatf(
             "gap inside packet of message %0d (words on consecutive cycles)",
             exp_q.size() > 0 ? exp_q[0].msg_no : -1
             ));
      if (exp_q.size() > 0 && exp_q[0].first) begin
        if (int'(fifo_free) < exp_q[0].pkt_words + int'(exp_q[0].with_marker)) begin
          f_blocked = 1;
          n_free_blocked++;
        end else if (accept_cycle.size() > 0 && cycle >= accept_cycle[0] + PKTZ_LATENCY &&
                     cycle >= last_wr_cycle + 1) begin
          // The packet has reached stage 2 (1 cycle after acceptance, and not before the
          // cycle after the previous packet's last word) and the FIFO has room: the first
          // word is offered in this cycle (doc/pktz.rst, Write rule; Latency and throughput).
          fail($sformatf(
               "message %0d: packet of %0d words not offered with fifo_free_i = %0d, %0d %s",
               exp_q[0].msg_no,
               exp_q[0].pkt_words,
               fifo_free,
               cycle - accept_cycle[0],
               "cycles after it was taken"
               ));
        end
      end
    end
    // idle_o (before this sample's transfers): never with a word offered or a message held
    if (idle && out.valid) fail("idle_o with a word offered");
    if (idle && exp_q.size() > 0) fail("idle_o while a message or packet is held");
    if (exp_q.size() == 0 && !msg_hold) empty_cycles++;
    else empty_cycles = 0;
    if (empty_cycles > 4 && !idle) fail("idle_o low with no message or packet held");
    cg_flow_i.sample(f_backpressure, f_blocked, f_tight, f_b2b, 1'b0, 1'b0);
    if (w_taken) begin
      // one first word (packet or lone marker) per message
      if (exp_q[0].first && accept_cycle.size() > 0) void'(accept_cycle.pop_front());
      // inside a packet until eop; a marker that follows an eop is also consecutive
      if (got.marker) n_markers++;
      in_pkt = !got.eop || (exp_q.size() > 1 && exp_q[1].marker && !exp_q[1].first && !got.marker);
      void'(exp_q.pop_front());
      n_words++;
      occ++;
      wr_total++;
      last_wr_cycle = cycle;
      if (occ > depth) fail("testbench: FIFO model overflow (word written while full)");
      if (tput_mode) begin
        if (tput_words == 0) tput_first_cycle = cycle;
        tput_last_cycle = cycle;
        tput_words++;
      end
    end
    if (m_taken) begin
      mdl_msg_t m;
      m = bus_to_msg();
      accept(m);
      msg_hold = 0;
      gap = (tput_mode || lat_mode) ? 0 : ($urandom_range(0, 3) == 0 ? $urandom_range(1, 12) : 0);
    end
    prev_valid = out.valid;
    prev_ready = out.ready;
    prev_word = got;
    prev_data = out.data;
  endtask

  task automatic drain(int max_cycles);
    int n;
    n = 0;
    while ((exp_q.size() > 0 || pend_q.size() > 0 || msg_hold) && n < max_cycles) begin
      cycle_once(1);
      n++;
    end
    if (exp_q.size() > 0 || pend_q.size() > 0 || msg_hold) begin
      fail($sformatf(
           "not drained: %0d words expected, %0d messages pending", exp_q.size(), pend_q.size()));
    end
  endtask

  // Random traffic with read-rate phases (stalled, slow, fast, always); with_reset asserts
  // reset for 1 to 4 cycles at random points. Messages lost in a reset are not offered again.
  task automatic run_traffic(int msgs, bool_t with_reset);
    int phase_left;
    phase_left = 0;
    for (int i = 0; i < msgs; i++) pend_q.push_back(rand_msg());
    while (pend_q.size() > 0 || exp_q.size() > 0 || msg_hold) begin
      if (phase_left == 0) begin
        case ($urandom_range(
          0, 3
        ))
          0: rd_permille = 0;
          1: rd_permille = $urandom_range(50, 300);
          2: rd_permille = $urandom_range(500, 900);
          default: rd_permille = 1000;
        endcase
        phase_left = $urandom_range(10, 300);
      end
      phase_left--;
      if (with_reset && $urandom_range(0, 1999) == 0) rst_cycles = $urandom_range(1, 4);
      cycle_once(1);
      if (cycle > MAX_CYCLES) break;
    end
    rd_permille = 1000;
    drain(2000);
  endtask

  // Back-to-back words: one word per cycle from the first word to the last (doc/pktz.rst,
  // Latency and throughput). The far side reads every cycle and the counts are fresh.
  task automatic run_back_to_back(string figure);
    real wpc;
    longint span;
    tput_mode = 1;
    rd_permille = 1000;
    tput_words = 0;
    drain(pend_q.size() * (PKT_WORDS + 2) + 100);
    span = tput_last_cycle - tput_first_cycle + 1;
    wpc = real'(tput_words) / real'(span);
    $display("tb_pktz: %0d words in %0d cycles from first to last word", tput_words, span);
    $display("FIGURE %s %.3f", figure, wpc);
    if (span != tput_words) begin
      fail($sformatf(
           "%0d words took %0d cycles: below one word per cycle (%.3f)", tput_words, span, wpc));
    end
    tput_mode = 0;
  endtask

  // Each test also demands the cover points it exists for: a test that did not reach them
  // has not checked what it claims.
  task automatic require(bit cond, string what);
    if (!cond) fail({"cover point not reached: ", what});
  endtask

  task automatic require_packet_shapes();
    for (int t = 0; t <= TS_BYTES; t++) require(n_tsn[t] > 0, $sformatf("tsn %0d", t));
    for (int n = 1; n <= PKT_WORDS; n++) require(n_pkt_words[n] > 0, $sformatf("%0d words", n));
    for (int n = 1; n <= BPW; n++) require(n_last_nb[n] > 0, $sformatf("last word %0d bytes", n));
    require(n_pkt_marker > 0, "flush marker after a packet");
    if (allow_flush0) require(n_lone_marker > 0, "flush marker alone (flush with nbytes 0)");
  endtask

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  `include "pktz_test_random.svh"
  `include "pktz_test_reset.svh"
  `include "pktz_test_tput.svh"
  `include "pktz_test_mix.svh"
  `include "pktz_test_latency.svh"

  // ---------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------
  string refsel;
  int    seed;
  int    msgs;
  int    flush0;
  int    n_tests;
  initial begin
    string t;
    if (!$value$plusargs("TEST=%s", t)) t = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("MSGS=%d", msgs)) msgs = 3000;
    if (!$value$plusargs("DEPTH=%d", depth)) depth = 16;
    if (!$value$plusargs("FLUSH0=%d", flush0)) flush0 = 1;
    if (!$value$plusargs("REF=%s", refsel)) refsel = "model";
    test_name = t;
    void'($urandom(seed));
    ref_is_tb = (refsel == "tb");
    allow_flush0 = (flush0 != 0);
    // the FIFO holds a longest packet and its marker (doc/pktz.rst, Write rule)
    if (depth < int'(PKT_WORDS) + 1 || depth > 255) fail("bad +DEPTH");
    model = new(W);
    src_ts = {16'($urandom), 32'($urandom)};
    gap = 0;
    tput_mode = 0;
    lat_mode = 0;
    rd_permille = 1000;
    foreach (n_tsn[i]) n_tsn[i] = 0;
    foreach (n_pkt_words[i]) n_pkt_words[i] = 0;
    foreach (n_last_nb[i]) n_last_nb[i] = 0;
    msg.valid = 1'b0;
    out.ready = 1'b0;
    fifo_free = '0;
    rst_n = 1'b0;
    do_reset_state();
    rst_cycles = 5;
    repeat (8) cycle_once(0);

    n_tests = 0;
    if (t == "random" || t == "all") begin
      test_name = "random";
      test_random(msgs);
      n_tests++;
    end
    if (t == "tput" || t == "all") begin
      test_name = "tput";
      test_tput(200);
      n_tests++;
    end
    if (t == "mix" || t == "all") begin
      test_name = "mix";
      test_mix(msgs);
      n_tests++;
    end
    if (t == "latency" || t == "all") begin
      test_name = "latency";
      test_latency(msgs / 10 + 100);
      n_tests++;
    end
    if (t == "reset" || t == "all") begin
      test_name = "reset";
      test_reset(msgs);
      n_tests++;
    end
    test_name = t;
    if (n_tests == 0) fail({"unknown +TEST=", t});
    repeat (10) cycle_once(0);

    $display("tb_pktz: W=%0d depth %0d: %0d messages, %0d words, %0d markers", W, depth, n_msgs,
             n_words, n_markers);
    $display("tb_pktz: tsn histogram 0..6: %0d %0d %0d %0d %0d %0d %0d", n_tsn[0], n_tsn[1],
             n_tsn[2], n_tsn[3], n_tsn[4], n_tsn[5], n_tsn[6]);
    $display("tb_pktz: markers after a packet %0d, alone %0d", n_pkt_marker, n_lone_marker);
    $display("tb_pktz: packets started with fifo_free_i equal to their need: %0d", n_tight_start);
    $display("tb_pktz: cycles a packet waited for space: %0d", n_free_blocked);
    $display("tb_pktz: cycles a message waited for ready: %0d", n_backpressure);
    $display("tb_pktz: first words in the cycle after a last word: %0d", n_b2b);
    $display("tb_pktz: reset cycles with work held %0d, inside a packet %0d", n_rst_busy,
             n_rst_in_pkt);
    if (n_lat > 0) begin
      $display("tb_pktz: acceptance to first word with the pipeline empty: %0d..%0d cycles",
               lat_min, lat_max);
    end
    $display("tb_pktz: reference %s; disagreements tb/pktz_model: %0d", refsel, n_disagree);
    if (n_disagree != 0) begin
      fail($sformatf(
           "%0d disagreements between this testbench's reference and pktz_model", n_disagree));
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule
