// tb_pktz: unit test of the packetizer idl_pktz at W = FUNNEL_W, from doc/stream.rst (Packets,
// Word link) and doc/pktz.rst (write rule, flush with nbytes 0, throughput).
// Stimulus: random messages (every packet type, 0 to 32 payload bytes with random bytes past
//   the length, timestamps with a random number of changed low bytes, SYNC, flush, flush with
//   nbytes 0), random idle gaps, and a FIFO model behind the word link: random reads, a free
//   count fifo_free_i that is registered and conservative (built from a read count that
//   trails the true one), and out.ready = not full as the FIFO's write side sees it.
// Expected words: the shared reference model pktz_model (dv/model) and a reference function
//   in this file, both from the specification; the two are compared on every message and
//   every disagreement is printed. +REF=tb makes this file's function the one the words are
//   checked against (the model is then only compared), default +REF=model.
// Checks: every word (valid bytes, nbytes, eop, marker) against the expected queue; a packet
//   started only when fifo_free_i covers its words; words of a packet and its marker on
//   consecutive cycles; words held stable until taken; no word with nothing expected; idle_o.
// Tests (+TEST=): random, tput (back-to-back 32-byte SYNC messages, FIGURE
//   pktz_words_per_cycle), reset (reset under traffic), all. +seed=N, +MSGS=N, +DEPTH=N,
//   +FLUSH0=0|1 (flush messages with nbytes 0).
module tb_pktz #(
  parameter int unsigned NUM_CORES       = 4,      // configuration of idl_dts (unused here)
  parameter int unsigned RETIRE_WIDTH    = 2,
  parameter int unsigned NUM_TAPS        = 4,
  parameter int unsigned MAX_OUTSTANDING = 16,
  parameter int unsigned DICT_ENTRIES    = 16,
  parameter int unsigned FUNNEL_W        = 64,     // word width of the packetizer
  parameter int unsigned SINK_BYTES      = 32768,
  parameter int unsigned HIST_BINS       = 16
);
  timeunit 1ps; timeprecision 1ps;
  import idl_pkg::*;
  import idl_model_pkg::*;

  localparam int unsigned W = FUNNEL_W;
  localparam int unsigned BPW = W / 8;
  localparam int unsigned NB_W = $clog2(BPW) + 1;
  localparam int T_HALF = 1111;  // 450 MHz core clock
  localparam int MAX_CYCLES = 4_000_000;  // watchdog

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

  task automatic fail(string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, "tb_pktz: %s", why);
  endtask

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
  int        n_model_skipped = 0;
  bit        ref_is_tb;

  function automatic void model_ref(mdl_msg_t m, int msg_no, ref exp_word_t q[$]);
    pktz_model::word_t mw[$];
    exp_word_t w;
    int        k;
    model.msg_to_words(m, mw);
    k = 0;
    foreach (mw[i]) begin
      w = '{default: 0};
      w.data = mw[i].data[W-1:0];
      w.nbytes = mw[i].nbytes;
      w.eop = mw[i].eop;
      w.marker = mw[i].marker;
      w.first = (i == 0) || (mw[i].marker && i == 0);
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
  int        n_msgs = 0;
  int        n_words = 0;
  int        n_markers = 0;
  int        n_tight_start = 0;  // packets started with fifo_free_i exactly their words
  int        n_free_blocked = 0; // cycles a packet waited with fifo_free_i too small
  int        n_garbage = 0;      // words with nonzero bytes past nbytes
  int        lat_max = 0;
  longint    accept_cycle[$];    // cycle each accepted message was taken
  int        n_tsn [7];
  int        tb_tsn_last;

  // message source state
  bit [47:0] src_ts;
  bit        msg_hold;           // offered and not yet taken
  int        gap;
  bit        allow_flush0;
  bit        tput_mode;
  longint    tput_first_cycle;
  longint    tput_last_cycle;
  int        tput_words;

  // ---------------------------------------------------------------------------------------
  // Message generation
  // ---------------------------------------------------------------------------------------
  function automatic mdl_msg_t rand_msg();
    mdl_msg_t m;
    int       hi;
    int       r;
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
    // timestamp: 0..6 low bytes changed
    hi = $urandom_range(0, 6);
    if ($urandom_range(0, 3) == 0) hi = 0;
    if (hi > 0) begin
      for (int b = 0; b < hi - 1; b++) src_ts[8*b+:8] = 8'($urandom);
      src_ts[8*(hi-1)+:8] = src_ts[8*(hi-1)+:8] + 8'($urandom_range(1, 255));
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
    bit        skip_model;
    tb_ref(m, n_msgs, qa);
    skip_model = ref_is_tb && m.flush && m.nbytes == 0;
    if (skip_model) n_model_skipped++;
    else model_ref(m, n_msgs, qb);
    if (!skip_model) begin
      bit differ;
      differ = (qa.size() != qb.size());
      for (int i = 0; !differ && i < qa.size(); i++) differ = !same_word(qa[i], qb[i]);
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
    end
    if (ref_is_tb || skip_model) begin
      foreach (qa[i]) exp_q.push_back(qa[i]);
    end else begin
      foreach (qb[i]) exp_q.push_back(qb[i]);
    end
    if (!(m.flush && m.nbytes == 0)) n_tsn[tb_tsn_last]++;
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
    exp_word_t got;
    @(negedge clk);
    cycle++;
    if (cycle > MAX_CYCLES) fail("watchdog: cycle limit reached");
    // reset request
    if (rst_cycles > 0) begin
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
      if (gap == 0 && may_offer && pend_q.size() > 0) begin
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
    if (msg.valid === 1'b1 && msg.ready === 1'bx) fail("msg.ready unknown");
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
      // start of a packet (or lone marker) when not already inside one
      if (!in_pkt && !(prev_valid && !prev_ready)) begin
        if (!exp_q[0].first) fail("packet continues after a gap");
        if (int'(fifo_free) < exp_q[0].pkt_words) begin
          fail($sformatf(
               "packet of %0d words started with fifo_free_i = %0d", exp_q[0].pkt_words, fifo_free
               ));
        end
        if (int'(fifo_free) == exp_q[0].pkt_words) n_tight_start++;
        // the marker follows on the next cycle, so it needs its place too (doc/pktz.rst)
        if (exp_q[0].with_marker && int'(fifo_free) < exp_q[0].pkt_words + 1) begin
          fail($sformatf(
               "packet of %0d words with a flush marker started with fifo_free_i = %0d",
               exp_q[0].pkt_words,
               fifo_free
               ));
        end
        if (tput_mode && tput_words == 0 && accept_cycle.size() > 0) begin
          lat_max = int'(cycle - accept_cycle[0]);
        end
      end
    end else begin
      if (in_pkt)
        fail($sformatf(
             "gap inside packet of message %0d (words on consecutive cycles)",
             exp_q.size() > 0 ? exp_q[0].msg_no : -1
             ));
      if (exp_q.size() > 0 && exp_q[0].first && int'(fifo_free) < exp_q[0].pkt_words) begin
        n_free_blocked++;
      end
    end
    // idle_o (before this sample's transfers): never with a word offered or a message held
    if (idle && out.valid) fail("idle_o with a word offered");
    if (idle && exp_q.size() > 0) fail("idle_o while a message or packet is held");
    if (exp_q.size() == 0 && !msg_hold) empty_cycles++;
    else empty_cycles = 0;
    if (empty_cycles > 4 && !idle) fail("idle_o low with no message or packet held");
    if (w_taken) begin
      for (int b = got.nbytes; b < int'(BPW); b++) begin
        if (got.data[8*b+:8] != 0) begin
          n_garbage++;
          break;
        end
      end
      // one first word (packet or lone marker) per message
      if (exp_q[0].first && accept_cycle.size() > 0) void'(accept_cycle.pop_front());
      // inside a packet until eop; a marker that follows an eop is also consecutive
      if (got.marker) n_markers++;
      in_pkt = !got.eop || (exp_q.size() > 1 && exp_q[1].marker && !exp_q[1].first && !got.marker);
      void'(exp_q.pop_front());
      n_words++;
      occ++;
      wr_total++;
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
      tb_tsn_last = tb_tsn(m.mtype, m.ts);
      accept(m);
      msg_hold = 0;
      gap = tput_mode ? 0 : ($urandom_range(0, 3) == 0 ? $urandom_range(1, 12) : 0);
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

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  task automatic test_random(int msgs, bool_t with_reset);
    int phase_left;
    $display("tb_pktz: test random (%0d messages, reset %0b)", msgs, with_reset);
    phase_left = 0;
    for (int i = 0; i < msgs; i++) pend_q.push_back(rand_msg());
    while (pend_q.size() > 0 || exp_q.size() > 0 || msg_hold) begin
      if (phase_left == 0) begin
        // read rate phases: stalled, slow, fast, always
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
      if (with_reset && $urandom_range(0, 1999) == 0) begin
        rst_cycles = $urandom_range(1, 4);
        // lost messages are not offered again; new ones follow
      end
      cycle_once(1);
      if (cycle > MAX_CYCLES) break;
    end
    rd_permille = 1000;
    drain(2000);
  endtask

  task automatic test_tput(int msgs);
    mdl_msg_t m;
    real wpc;
    $display("tb_pktz: test tput (%0d back-to-back 32-byte SYNC messages)", msgs);
    tput_mode = 1;
    rd_permille = 1000;
    tput_words = 0;
    for (int i = 0; i < msgs; i++) begin
      m = rand_msg();
      m.mtype = PKT_SYNC;
      m.nbytes = MSG_BYTES;
      m.flush = 0;
      pend_q.push_back(m);
    end
    drain(msgs * 40 + 100);
    wpc = real'(tput_words) / real'(tput_last_cycle - tput_first_cycle + 1);
    $display("tb_pktz: %0d words in %0d cycles from first to last word", tput_words,
             tput_last_cycle - tput_first_cycle + 1);
    $display("FIGURE pktz_words_per_cycle %.3f", wpc);
    if (tput_words != msgs * ((MAX_PKT_BYTES + BPW - 1) / BPW)) fail("tput: word count");
    if (wpc < 0.999) fail($sformatf("throughput %.3f words per cycle, below one", wpc));
    tput_mode = 0;
  endtask

  // ---------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------
  string test;
  string refsel;
  int    seed;
  int    msgs;
  int    flush0;
  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("MSGS=%d", msgs)) msgs = 3000;
    if (!$value$plusargs("DEPTH=%d", depth)) depth = 16;
    if (!$value$plusargs("FLUSH0=%d", flush0)) flush0 = 1;
    if (!$value$plusargs("REF=%s", refsel)) refsel = "model";
    void'($urandom(seed));
    ref_is_tb = (refsel == "tb");
    allow_flush0 = (flush0 != 0);
    // the FIFO holds a longest packet and its marker (doc/pktz.rst, Write rule)
    if (depth < int'(MAX_PKT_BYTES / BPW) + 1 || depth > 255) fail("bad +DEPTH");
    model = new(W);
    src_ts = {16'($urandom), 32'($urandom)};
    gap = 0;
    tput_mode = 0;
    rd_permille = 1000;
    foreach (n_tsn[i]) n_tsn[i] = 0;
    msg.valid = 1'b0;
    out.ready = 1'b0;
    fifo_free = '0;
    rst_n = 1'b0;
    do_reset_state();
    rst_cycles = 5;
    repeat (8) cycle_once(0);

    if (test == "random" || test == "all") test_random(msgs, 0);
    if (test == "tput" || test == "all") test_tput(200);
    if (test == "reset" || test == "all") test_random(msgs, 1);
    if (!(test inside {"random", "tput", "reset", "all"})) fail({"unknown +TEST=", test});
    repeat (10) cycle_once(0);

    $display("tb_pktz: W=%0d depth %0d: %0d messages, %0d words, %0d markers", W, depth, n_msgs,
             n_words, n_markers);
    $display("tb_pktz: tsn histogram 0..6: %0d %0d %0d %0d %0d %0d %0d", n_tsn[0], n_tsn[1],
             n_tsn[2], n_tsn[3], n_tsn[4], n_tsn[5], n_tsn[6]);
    $display("tb_pktz: packets started with fifo_free_i equal to their words: %0d", n_tight_start);
    $display("tb_pktz: cycles a packet waited for space: %0d", n_free_blocked);
    if (test == "tput" || test == "all") begin
      $display("tb_pktz: tput: first message taken at edge n, its first word at edge n+%0d",
               lat_max);
    end
    $display("tb_pktz: words with nonzero bytes past nbytes: %0d", n_garbage);
    $display("tb_pktz: reference %s; disagreements tb/pktz_model: %0d", refsel, n_disagree);
    $display("tb_pktz: flush-only messages not given to pktz_model: %0d", n_model_skipped);
    if (n_disagree != 0) begin
      fail($sformatf(
           "%0d disagreements between this testbench's reference and pktz_model", n_disagree));
    end
    if (test != "tput" && n_msgs < msgs / 2) fail("too few messages");
    $display("TEST PASSED");
    $finish;
  end
endmodule
