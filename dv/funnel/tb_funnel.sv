// tb_funnel: unit test of the trace funnel idl_funnel, written from the trace stream
//   specification, register frame 2, the funnel page and the architecture. It plays every
//   source (random packets of legal form, gaps between and, in some phases, inside packets,
//   a flush marker after the current packet on src_flush_req_o) and the sink (random
//   out.ready). funnel_stream_chk decodes the output and compares each source's packets;
//   funnel_arb_model checks every grant against the arbitration rules (so the chunks, and
//   the ID bytes, follow from them); funnel_starve_chk bounds every input's wait;
//   funnel_pwr_model checks pwr_tail_o exactly and pwr_empty_o by exact implications, the
//   open packet and the bytes held derived from the words taken and the packets decoded
//   from out, and exactly once the funnel is at rest (its header says which);
//   funnel_cov samples the coverage. The models take the enables, weights and flush-busy
//   flags in force from the DUT's register outputs, and the bench checks those against
//   what it wrote and requested, except in the cycles a write or request takes to land.
// Tests (+test=NAME): random (+period=N fixes FUN_SYNC_PERIOD), flush (directed, per input,
//   all, sink, power), overlap (a second request while a flush is open: joined or queued),
//   wrr (long-run shares against funnel_wrr_model), starve (weight 1 among large weights),
//   srcen (FUN_SRC_EN, flushes of a disabled input), flushoff (flushes of a core marked off
//   by pwr_core_off_i, and of it marked on again), tput[_rand][_w16] (output words per
//   cycle at full load: 40-byte or random packets, reset weights or weights 16; ID-byte
//   share of the stream, and for 40-byte packets its bound from the order rule), chunk (a
//   lone requester continues its chunk; pairs of inputs), reset (reset under traffic),
//   pwrstat (pwr_tail_o, pwr_empty_o and pwr_usable_o in the cases of the subsystem quiesce,
//   pwr_core_off_i included, then random pwr_core_off_i changes under traffic and flushes).
//   Each test checks the register reset values first and ends with a flush of every input,
//   after which every packet sent must have left, funnel empty.
// Flush checks: done only once the marker was taken and every packet taken before it has
//   left, and within FLUSH_ACK_MAX cycles of that; inputs in flush win at packet
//   boundaries, lowest index first. A request for an input not usable in its cycle (disabled,
//   or a core with pwr_core_off_i high) and not in flush completes at once: no pulse, power
//   done in the next cycle; a sink flush covers the inputs usable in its cycle (on_requests).
// Handshakes: word links and out are valid/ready; regs holds req until a one-cycle ack.
// Seeds: +verilator+seed+N and +seed=N; a cycle watchdog ends a hung run. +sync_slack=N
//   relaxes the sync-frame placement bound by N bytes, +chk_trace prints chunk boundaries,
//   +pwr_trace the power status per cycle; +pwr_tail_strict is accepted and changes nothing:
//   pwr_tail_o is checked against the enables of its own cycle in every run. pwr_core_off_i is
//   0 except in pwrstat's own steps, or with +core_off_pm=N: a random core's bit flips with a
//   chance of N per 1000 cycles in every test (and in pwrstat's random phase, default 20).
//   +arb_same_strict is accepted and changes nothing: funnel_arb_model checks the held grant
//   of an input that won its own slot-1 pick in every run.
module tb_funnel #(
  parameter int unsigned NUM_CORES       = 4,      // configuration of idl_dts
  parameter int unsigned RETIRE_WIDTH    = 2,      // unused here
  parameter int unsigned NUM_TAPS        = 4,
  parameter int unsigned MAX_OUTSTANDING = 16,     // unused here
  parameter int unsigned DICT_ENTRIES    = 16,     // unused here
  parameter int unsigned FUNNEL_W        = 64,     // funnel word width
  parameter int unsigned SINK_BYTES      = 32768,  // unused here
  parameter int unsigned HIST_BINS       = 16,     // unused here
  parameter int unsigned TP_MAX_W        = 16,     // release 2 (unused here)
  parameter int unsigned DTRACE          = 1,      // release 2 (unused here)
  parameter int unsigned TS_LINK         = 1,      // release 2 (unused here)
  parameter int unsigned AUTH            = 1       // release 2 (unused here)
);

  localparam int unsigned W = FUNNEL_W;
  localparam int unsigned WB = W / 8;
  localparam int unsigned NS = NUM_CORES + NUM_TAPS + 1;
  localparam int unsigned MAX_SRC = 9;
  localparam int unsigned GRP_MAX = (NUM_CORES > NUM_TAPS) ? NUM_CORES : NUM_TAPS;
  localparam int unsigned NB_W = $clog2(WB) + 1;
  localparam int unsigned MAX_PKT_BYTES = 40;
  localparam int unsigned MAX_PKT_WORDS = (MAX_PKT_BYTES + WB - 1) / WB;
  localparam int unsigned CLK_HALF = 1250;  // 400 MHz trace clock
  localparam longint WATCHDOG = 3000000;  // cycles before a run is a hang
  localparam int unsigned REG_TIMEOUT = 200;  // cycles for a register ack
  localparam int unsigned FLUSH_TIMEOUT = 20000;  // cycles for a flush to complete
  // Cycles from the last word before a marker having left (marker taken) to the power or
  // sink done: the marker's pad through the formatter 3, the sink done register 1 (funnel
  // page, Flush protocol), margin.
  localparam int unsigned FLUSH_ACK_MAX = 8;
  // Cycles an input in flush offers a word, and since its flush pulse, before a packet
  // start of another input counts as passing it over (arbitration pipeline).
  localparam int unsigned PRIO_SETTLE = 3;
  // Cycles a power flush holds the intake at most, counted from its pulse (funnel page, Flush
  // protocol: 63).
  localparam int unsigned HOLD_CYCLES = 63;
  localparam real TPUT_MIN = 0.99;  // "one word per trace cycle at full load"
  // Cycles after a register write's ack before its value is in force in the DUT, and after
  // the bench closed a flush before the DUT's flush-busy flag must be low.
  localparam int unsigned CFG_SETTLE = 3;
  // Packets that can be inside the funnel between the intake and out (skid pair, vector and
  // accumulator: at most 2 W/8 + 1 + ACC_B bytes), for counts taken at both ends.
  localparam int unsigned PIPE_PKTS = 3;
  // Frame 2 offsets (register map)
  localparam logic [11:0] R_CTRL = 12'h000;
  localparam logic [11:0] R_SRC_EN = 12'h004;
  localparam logic [11:0] R_SYNC_PERIOD = 12'h008;
  localparam logic [11:0] R_FLUSH = 12'h00C;
  localparam logic [11:0] R_STATUS = 12'h010;
  localparam logic [11:0] R_WEIGHT0 = 12'h020;
  localparam logic [11:0] R_GROUP = 12'h030;
  localparam logic [11:0] R_UNMAPPED = 12'h040;
  localparam int unsigned FLUSH_SYNC_BIT = 31;

  typedef enum int {
    FK_NONE,  // no flush open
    FK_REG,   // FUN_FLUSH
    FK_SINK,  // sink_flush_req_i
    FK_PWR    // pwr_flush_req_i
  } fkind_e;

  // ---- clock, reset, DUT ----------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  idl_word_if #(
    .W(W),
    .NUM_LINKS(NS)
  ) in_if ();
  idl_word_if #(
    .W(W),
    .NUM_LINKS(1)
  ) out_if ();
  idl_reg_if #(.AW(12)) reg_if ();

  logic [NS-1:0] src_flush_req;
  logic [NS-1:0] src_flush_sync;
  logic          sink_flush_req = 1'b0;
  logic          sink_flush_done;
  logic [NS-1:0] pwr_flush_req = '0;
  logic [NS-1:0] pwr_flush_done;
  logic          empty;
  logic          pwr_empty;
  logic [NS-1:0] pwr_tail;
  logic [NS-1:0] pwr_usable;
  logic [NUM_CORES-1:0] core_off = '0;  // pwr_core_off_i: core channels marked quiesced

  idl_funnel #(
    .NUM_CORES(NUM_CORES),
    .NUM_TAPS (NUM_TAPS),
    .W        (W)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .in               (in_if),
    .out              (out_if),
    .regs             (reg_if),
    .src_flush_req_o  (src_flush_req),
    .src_flush_sync_o (src_flush_sync),
    .sink_flush_req_i (sink_flush_req),
    .sink_flush_done_o(sink_flush_done),
    .pwr_flush_req_i  (pwr_flush_req),
    .pwr_flush_done_o (pwr_flush_done),
    .empty_o          (empty),
    .pwr_core_off_i   (core_off),
    .pwr_empty_o      (pwr_empty),
    .pwr_tail_o       (pwr_tail),
    .pwr_usable_o     (pwr_usable)
  );

  // ---- testbench state --------------------------------------------------------------------
  funnel_stream_chk       chk;
  funnel_wrr_model        wrr;
  funnel_starve_chk       starve;
  funnel_arb_model        arb;
  funnel_pwr_model        pwrm;
  funnel_cov #(NS, WB, GRP_MAX) cov;
  string                  test_name;
  longint                 cycle = 0;

  // sources
  funnel_pkt   cur_pkt[NS];
  bit          busy[NS];          // packet in flight on the link
  int unsigned cur_word[NS];
  int unsigned gap[NS];
  int unsigned bubble[NS];        // idle cycles left inside the packet
  bit          gen_on[NS];        // start new packets
  bit          loaded[NS];        // inputs kept loaded by measure_shares with idle inputs
  int unsigned gap_max = 4;       // idle cycles between packets, 0..gap_max
  int unsigned load_pct = 100;    // chance per idle cycle to start a packet
  int unsigned word_gap_pct = 0;  // chance of idle cycles before a packet's next word
  bit          full_words = 1'b0; // 40-byte packets only
  int unsigned out_ready_pct = 100;
  int unsigned stall_rate = 0;    // chance per 10000 cycles of a long out.ready stall
  int unsigned stall_left = 0;
  int unsigned seq[NS];
  longint      sent_bytes[NS];
  longint      acc_words[NS];     // input words taken (packets and markers)
  longint      out_words = 0;
  bit          ctrl_en = 1'b0;    // FUN_CTRL.EN as the testbench wrote it
  bit          en_mask[NS];       // FUN_SRC_EN as the testbench wrote it
  bit          accepted[NS];
  bit          acc_first[NS];     // the word taken this cycle started a packet or was a marker
  bit          acc_marker[NS];    // the word taken this cycle was a marker
  bit          acc_eop[NS];       // it was a packet's last word or a marker
  bit          acc_partial[NS];   // it was a last word of fewer than W/8 bytes
  bit          offer_first[NS];   // a packet's first word or a marker is offered
  int unsigned offer_run[NS];     // cycles the current word has been offered
  longint      last_acc_cycle[NS];
  longint      max_gap_cycles[NS];
  bit          valid_q[NS];       // valid in the previous cycle, for the empty check
  // flush state per input
  fkind_e      fl_kind[NS];
  bit          fl_sync[NS];
  bit          fl_pulsed[NS];
  longint      fl_pulse_cycle[NS];
  int unsigned fl_delay[NS];
  bit          marker_out[NS];    // marker offered on the link
  bit          fl_mk_sent[NS];
  bit          fl_mk_taken[NS];
  longint      fl_point[NS];      // bytes of the input sent before its marker
  longint      fl_gpoint[NS];     // packets of all inputs taken before its marker
  bit          fl_join_pwr[NS];   // a power flush joined the open flush
  fkind_e      fl_q_kind[NS];     // flush queued behind the open one
  bit          fl_q_sync[NS];
  bit          fl_at_once[NS];    // flush of an input not usable: completes with no marker
  bit          fl_req_taken[NS];  // the request that opened the flush was taken (its edge seen)
  int          fl_expect[NS];     // what a directed step expects: 1 at once, 0 pulsed, -1 either
  longint      fl_req_cycle[NS];  // cycle of the request that opened the flush
  int unsigned fl_ack_wait[NS];   // cycles since the flush could complete
  int unsigned max_ack_wait = 0;
  bit          sink_at_once = 1'b0; // open sink flush with no usable input
  bit          sink_req_seen = 1'b0; // the edge that takes the open sink request was seen
  int          sink_expect = -1;  // what a directed step expects: 1 no usable input, 0 some
  longint      sink_req_cycle;
  // flushes of a core marked off in the cycle of the request (completed at once, no pulse)
  longint      n_off_reg = 0;     // FUN_FLUSH
  longint      n_off_pwr = 0;     // power requests
  longint      n_off_sink = 0;    // cores left out of a sink flush
  longint      n_off_edge = 0;    // of those, pwr_core_off_i changed at the request's edge
  longint      n_sink_once = 0;   // sink flushes with no usable input
  int unsigned fl_delay_min = 0;
  int unsigned fl_delay_max = 8;
  int unsigned n_flush_done = 0;
  bit          reg_busy = 1'b0;   // a register access is in progress
  int unsigned cfg_settle = 0;    // cycles left until the last written value is in force
  longint      en_from = 0;       // cycle from which the enables written last are in force
  int unsigned fl_none_run[NS];   // cycles since the bench closed the input's flush
  bit          check_empty = 1'b1;
  bit          pwr_trace = 1'b0;  // +pwr_trace: the power status inputs, per cycle
  int unsigned core_off_pm = 0;   // +core_off_pm: chance per 1000 cycles of a core_off flip
  bit          core_off_auto = 1'b0;  // core_off flipped at random (core_off_pm)
  bit          core_off_load = 1'b0;  // core_off takes core_off_w at the next edge
  logic [NUM_CORES-1:0] core_off_w = '0;
  logic [NUM_CORES-1:0] core_off_seen = '0;  // pwr_core_off_i in the cycle before
  longint      pst_behind[NS];    // first data word taken behind the input's open marker, or -1
  bit          pst_done_behind[NS]; // at the last power done: a word was taken behind the marker
  bit          pst_done_tail[NS]; // at the last power done: pwr_tail_o of the input
  bit          out_stall_q = 1'b0;
  logic [W-1:0] out_data_q;
  // coverage state
  int          last_grant = -1;
  int          last_in_grp[3];
  int          last_grp = -1;
  int unsigned stall_len = 0;
  longint      n_prio_grants = 0;   // grants to an input in flush over a waiting input

  function automatic void fail(string msg);
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $fatal(1, "tb_funnel");
  endfunction

  function automatic void clear_flush(int k);
    fl_kind[k] = FK_NONE;
    fl_pulsed[k] = 0;
    fl_mk_sent[k] = 0;
    fl_mk_taken[k] = 0;
    fl_delay[k] = 0;
    fl_join_pwr[k] = 0;
    fl_q_kind[k] = FK_NONE;
    fl_at_once[k] = 0;
    fl_req_taken[k] = 0;
    fl_expect[k] = -1;
    fl_ack_wait[k] = 0;
  endfunction

  function automatic void tb_reset_state();
    for (int k = 0; k < NS; k++) begin
      busy[k] = 0;
      gap[k] = 0;
      bubble[k] = 0;
      marker_out[k] = 0;
      sent_bytes[k] = 0;
      accepted[k] = 0;
      valid_q[k] = 0;
      offer_run[k] = 0;
      fl_none_run[k] = 0;
      pst_behind[k] = -1;
      clear_flush(k);
    end
    for (int g = 0; g < 3; g++) last_in_grp[g] = -1;
    last_grant = -1;
    last_grp = -1;
    sink_at_once = 0;
    sink_req_seen = 0;
    sink_expect = -1;
    out_stall_q = 0;
    stall_len = 0;
    chk.reset();
    arb.reset();
    pwrm.reset(cycle);
    cfg_settle = CFG_SETTLE;
  endfunction

  // ---- word-link driver -----------------------------------------------------------------
  function automatic void drive_word(int k);
    logic [W-1:0] d;
    int unsigned i = cur_word[k];
    for (int unsigned j = 0; j < WB; j++) d[8*j+:8] = cur_pkt[k].word_byte(i, j, WB);
    in_if.valid[k] <= 1'b1;
    in_if.data[k] <= d;
    in_if.nbytes[k] <= NB_W'(cur_pkt[k].word_nbytes(i, WB));
    in_if.eop[k] <= (i == cur_pkt[k].nwords(WB) - 1);
    in_if.marker[k] <= 1'b0;
  endfunction

  function automatic void drive_marker(int k);
    logic [W-1:0] d;
    for (int unsigned j = 0; j < WB; j++) d[8*j+:8] = 8'($urandom_range(0, 255));
    in_if.valid[k] <= 1'b1;
    in_if.data[k] <= d;
    in_if.nbytes[k] <= '0;
    in_if.eop[k] <= 1'b1;
    in_if.marker[k] <= 1'b1;
  endfunction

  function automatic void accept(int k);
    if (!(ctrl_en && en_mask[k]) && (fl_kind[k] == FK_NONE || fl_at_once[k])) begin
      fail($sformatf(
           {
             "input %0d word taken while disabled (FUN_CTRL.EN %0d, FUN_SRC_EN %0d) ",
             "and not in flush"
           },
           k,
           ctrl_en,
           en_mask[k]
           ));
    end
    accepted[k] = 1;
    acc_words[k]++;
    if (last_grant != k && last_acc_cycle[k] >= 0 &&
        cycle - last_acc_cycle[k] > max_gap_cycles[k]) begin
      max_gap_cycles[k] = cycle - last_acc_cycle[k];
    end
    last_acc_cycle[k] = cycle;
    if (marker_out[k]) begin
      acc_first[k] = 1;
      acc_marker[k] = 1;
      acc_eop[k] = 1;
      marker_out[k] = 0;
      fl_mk_taken[k] = 1;
      pst_behind[k] = -1;
      fl_point[k] = sent_bytes[k];
      fl_gpoint[k] = chk.n_acc_pkts;
      chk.note_marker();
    end else begin
      if (!busy[k] || bubble[k] != 0) begin
        fail($sformatf("input %0d: word taken while valid was low", k));
      end
      if (fl_mk_taken[k] && fl_kind[k] != FK_NONE && pst_behind[k] < 0) pst_behind[k] = cycle;
      if (cur_word[k] == 0) begin
        acc_first[k] = 1;
        chk.note_pkt_accept();
      end
      if (cur_word[k] == cur_pkt[k].nwords(WB) - 1) begin
        acc_eop[k] = 1;
        acc_partial[k] = cur_pkt[k].word_nbytes(cur_word[k], WB) < WB;
      end
      cur_word[k]++;
      if (cur_word[k] == cur_pkt[k].nwords(WB)) begin
        busy[k] = 0;
        sent_bytes[k] += cur_pkt[k].nbytes_total();
        gap[k] = $urandom_range(0, gap_max);
      end
    end
  endfunction

  function automatic void drive(int k);
    if (busy[k]) begin
      if (accepted[k]) begin
        if (word_gap_pct != 0 && $urandom_range(1, 100) <= word_gap_pct) begin
          bubble[k] = $urandom_range(1, 3);
          in_if.valid[k] <= 1'b0;
        end else begin
          drive_word(k);
        end
      end else if (bubble[k] != 0) begin
        bubble[k]--;
        if (bubble[k] == 0) drive_word(k);
      end
      return;
    end
    if (marker_out[k]) return;  // held until taken
    if (fl_pulsed[k] && !fl_mk_sent[k]) begin
      if (fl_delay[k] > 0) fl_delay[k]--;
      else begin
        marker_out[k] = 1;
        fl_mk_sent[k] = 1;
        drive_marker(k);
        return;
      end
    end
    if (gap[k] > 0) begin
      gap[k]--;
      in_if.valid[k] <= 1'b0;
    end else if (gen_on[k] && $urandom_range(1, 100) <= load_pct) begin
      cur_pkt[k] = new();
      cur_pkt[k].make_random(full_words);
      cur_pkt[k].seq = seq[k]++;
      chk.push_exp(k, cur_pkt[k]);
      busy[k] = 1;
      cur_word[k] = 0;
      drive_word(k);
    end else begin
      in_if.valid[k] <= 1'b0;
    end
  endfunction

  // ---- flush protocol monitor -------------------------------------------------------------
  // The funnel page: the flush completes once the marker has reached the formatter and the
  // accumulator is empty, so every packet taken before the marker has left on out.
  function automatic bit flush_complete(int k, output string why);
    if (!fl_mk_taken[k]) begin
      why = $sformatf("input %0d: marker %0s", k,
                      fl_mk_sent[k] ? "offered, not yet taken" : "not yet sent");
      return 0;
    end
    if (chk.rx_bytes[k] < fl_point[k]) begin
      why = $sformatf(
        "input %0d: %0d of the %0d bytes sent before the marker left on out",
        k,
        chk.rx_bytes[k],
        fl_point[k]
      );
      return 0;
    end
    if (chk.n_out_pkts < fl_gpoint[k]) begin
      why = $sformatf(
        "input %0d: %0d of the %0d packets taken before its marker (all inputs) left on out",
        k,
        chk.n_out_pkts,
        fl_gpoint[k]
      );
      return 0;
    end
    why = "";
    return 1;
  endfunction

  function automatic void on_flush_pulse(int k);
    if (fl_kind[k] == FK_NONE) begin
      fail($sformatf("src_flush_req_o[%0d] pulse with no flush requested", k));
    end
    if (fl_at_once[k]) begin
      fail($sformatf(
           {
             "src_flush_req_o[%0d] pulse for a flush of an input not usable in its request's ",
             "cycle (Funnel, Flush protocol: completes at once)"
           },
           k
           ));
    end
    if (fl_pulsed[k]) begin
      string why;
      if (fl_q_kind[k] == FK_NONE) begin
        fail($sformatf("src_flush_req_o[%0d]: second pulse for one flush", k));
      end
      if (!flush_complete(k, why)) begin
        fail({"queued flush started before the open one completed: ", why});
      end
      // the open flush (a register flush without SYNC) is complete; the queued one starts
      fl_kind[k] = fl_q_kind[k];
      fl_sync[k] = fl_q_sync[k];
      fl_q_kind[k] = FK_NONE;
      fl_mk_sent[k] = 0;
      fl_mk_taken[k] = 0;
      fl_ack_wait[k] = 0;
      n_flush_done++;
    end
    if (src_flush_sync[k] !== fl_sync[k]) begin
      fail($sformatf(
           "src_flush_sync_o[%0d]: expected %0d with the pulse, got %0d",
           k,
           fl_sync[k],
           src_flush_sync[k]
           ));
    end
    fl_pulsed[k] = 1;
    fl_pulse_cycle[k] = cycle;
    fl_delay[k] = $urandom_range(fl_delay_min, fl_delay_max);
  endfunction

  function automatic void note_ack_wait(int k);
    if (fl_ack_wait[k] > max_ack_wait) max_ack_wait = fl_ack_wait[k];
  endfunction

  function automatic void on_pwr_done(int k);
    string why;
    if (fl_kind[k] != FK_PWR && !fl_join_pwr[k]) begin
      fail($sformatf("pwr_flush_done_o[%0d] with no power flush open", k));
    end
    if (fl_at_once[k]) begin
      // Funnel, Flush protocol: completes at once, power done in the next cycle.
      if (cycle - fl_req_cycle[k] != 1) begin
        fail($sformatf(
             {
               "power flush of input %0d, not usable in the cycle of its request: done %0d ",
               "cycles after the request (completes at once: done in the next cycle)"
             },
             k,
             cycle - fl_req_cycle[k]
             ));
      end
      clear_flush(k);
      n_flush_done++;
      return;
    end
    if (!flush_complete(k, why)) fail({"pwr_flush_done_o before the flush completed: ", why});
    pst_done_behind[k] = pst_behind[k] >= 0 && pst_behind[k] < cycle;
    pst_done_tail[k] = pwr_tail[k];
    note_ack_wait(k);
    if (fl_join_pwr[k]) fl_join_pwr[k] = 0;  // the open flush stays open for its own done
    else clear_flush(k);
    n_flush_done++;
  endfunction

  function automatic void on_sink_done();
    string why;
    int n = 0;
    for (int k = 0; k < NS; k++) begin
      if (fl_kind[k] == FK_SINK) begin
        if (!flush_complete(k, why)) fail({"sink_flush_done_o before the flush completed: ", why});
        note_ack_wait(k);
        clear_flush(k);
        n++;
      end
    end
    if (n == 0 && !sink_at_once) fail("sink_flush_done_o with no sink flush open");
    if (sink_at_once && cycle - sink_req_cycle > FLUSH_ACK_MAX) begin
      fail($sformatf(
           "sink flush, no usable input: done %0d cycles after the request", cycle - sink_req_cycle
           ));
    end
    sink_at_once = 0;
    sink_req_seen = 0;
    n_flush_done++;
  endfunction

  // Usable in the cycle (Funnel, Flush protocol; Power-controller status): FUN_CTRL.EN and
  // FUN_SRC_EN[k] in force and, for a core's input, pwr_core_off_i low; every input is built.
  function automatic bit usable_now(int k);
    return u_dut.en && u_dut.src_en[k] && !(k < NUM_CORES && core_off[k]);
  endfunction

  // A request taken at this edge opens a flush of input k that the bench had not started: it
  // completes at once when k is not usable in the cycle of the request (Funnel, Flush
  // protocol), and is pulsed otherwise. A directed step's expectation is checked here.
  function automatic void open_request(int k, string what);
    fl_req_taken[k] = 1;
    fl_req_cycle[k] = cycle;
    fl_at_once[k] = !usable_now(k);
    if (fl_expect[k] >= 0 && fl_at_once[k] != 1'(fl_expect[k])) begin
      fail($sformatf(
           "%0s of input %0d: the step expects %0s, but in the request's cycle the input is %0s",
           what,
           k,
           (fl_expect[k] != 0) ? "completion at once" : "a pulse",
           fl_at_once[k] ? "not usable" : "usable"
           ));
    end
    fl_expect[k] = -1;
    if (k < NUM_CORES && core_off[k] && u_dut.en && u_dut.src_en[k]) begin
      if (core_off[k] != core_off_seen[k]) n_off_edge++;
      if (fl_kind[k] == FK_PWR) n_off_pwr++;
      else n_off_reg++;
    end
  endfunction

  // The flush requests that the DUT takes at this edge, read as it sees them in their cycle:
  // pwr_flush_req_i and sink_flush_req_i as driven, and the FUN_FLUSH write from the register
  // block's request to the flush unit (it must come with a write access of the bench, checked
  // here, with the inputs the bench named). A sink flush covers the inputs usable in its cycle
  // and, with none, completes at once.
  function automatic void on_requests();
    if (sink_flush_req) begin
      sink_req_cycle = cycle;
      sink_req_seen = 1;
      sink_at_once = 1;
      for (int k = 0; k < NS; k++) begin
        if (usable_now(k)) begin
          if (fl_kind[k] != FK_NONE) begin
            fail($sformatf("bench: sink flush requested while input %0d has a flush open", k));
          end
          fl_kind[k] = FK_SINK;
          fl_sync[k] = 1'b1;
          fl_req_taken[k] = 1;
          fl_req_cycle[k] = cycle;
          sink_at_once = 0;
        end else if (k < NUM_CORES && core_off[k] && u_dut.en && u_dut.src_en[k]) begin
          n_off_sink++;
          if (core_off[k] != core_off_seen[k]) n_off_edge++;
        end
      end
      if (sink_at_once) n_sink_once++;
      if (sink_expect >= 0 && sink_at_once != 1'(sink_expect)) begin
        fail($sformatf(
             "sink flush: the step expects %0s, but %0s usable in the request's cycle",
             (sink_expect != 0) ? "no usable input" : "a usable input",
             sink_at_once ? "no input is" : "some input is"
             ));
      end
      sink_expect = -1;
    end
    for (int k = 0; k < NS; k++) begin
      if (pwr_flush_req[k] && fl_kind[k] == FK_PWR && !fl_pulsed[k] && !fl_req_taken[k]) begin
        open_request(k, "power flush");
      end
    end
    if (u_dut.reg_flush_req) begin
      if (!reg_busy && cfg_settle == 0) fail("FUN_FLUSH request with no register write");
      for (int k = 0; k < NS; k++) begin
        if (!u_dut.reg_flush_mask[k]) continue;
        if (fl_kind[k] == FK_NONE) begin
          fail($sformatf("FUN_FLUSH request names input %0d, which the bench did not write", k));
        end
        if (fl_kind[k] == FK_REG && !fl_pulsed[k] && !fl_req_taken[k]) begin
          open_request(k, "FUN_FLUSH");
        end
      end
    end
  endfunction

  // Power and sink dones come within FLUSH_ACK_MAX cycles once the flush could complete; a
  // power flush that completes at once has its done in the cycle after its request.
  function automatic void check_ack_latency();
    string why;
    bit sink_ready = 1;
    for (int k = 0; k < NS; k++) begin
      if (fl_kind[k] == FK_SINK && !flush_complete(k, why)) sink_ready = 0;
    end
    for (int k = 0; k < NS; k++) begin
      if (fl_at_once[k] && fl_kind[k] == FK_PWR && cycle > fl_req_cycle[k]) begin
        fail($sformatf(
             {
               "power flush of input %0d, not usable in the cycle of its request: no done in ",
               "the cycle after it (Funnel, Flush protocol: completes at once)"
             },
             k
             ));
      end
    end
    for (int k = 0; k < NS; k++) begin
      bit owed;
      if (fl_at_once[k] || fl_q_kind[k] != FK_NONE) continue;
      owed = fl_kind[k] == FK_PWR || fl_join_pwr[k] || (fl_kind[k] == FK_SINK && sink_ready);
      if (owed && flush_complete(k, why)) begin
        fl_ack_wait[k]++;
        if (fl_ack_wait[k] > FLUSH_ACK_MAX) begin
          fail($sformatf(
               {
                 "%0s flush of input %0d: no done %0d cycles after its marker and ",
                 "every word before it had left (Funnel, Flush protocol)"
               },
               (fl_kind[k] == FK_SINK) ? "sink" : "power",
               k,
               fl_ack_wait[k]
               ));
        end
      end
    end
  endfunction

  // ---- arbitration monitor: flush priority, starvation, coverage ---------------------------
  function automatic bit prio_waiting(int k);
    return fl_pulsed[k] && !fl_mk_taken[k] && cycle - fl_pulse_cycle[k] >= PRIO_SETTLE &&
      offer_run[k] >= PRIO_SETTLE && !accepted[k];
  endfunction

  // Input j started a packet (or sent its marker) this cycle.
  function automatic void on_grant(int j);
    int unsigned g = wrr.group_of(j);
    int unsigned in_empty = 0;
    int unsigned in_waiting = 0;
    int unsigned grp_empty = 0;
    bit overtook = 0;
    for (int k = 0; k < NS; k++) begin
      if (k == j || !prio_waiting(k)) continue;
      if (fl_kind[j] == FK_NONE || k < j) begin
        fail($sformatf(
             {
               "input %0d (%0s) started a packet while input %0d in flush had offered ",
               "a word for %0d cycles (Funnel, Arbitration: flush priority, lowest ",
               "index first)"
             },
             j,
             (fl_kind[j] == FK_NONE) ? "not in flush" : "in flush",
             k,
             offer_run[k]
             ));
      end
    end
    if (fl_kind[j] != FK_NONE) begin
      for (int k = 0; k < NS; k++) begin
        if (k != j && fl_kind[k] == FK_NONE && offer_run[k] != 0) overtook = 1;
      end
      if (overtook) n_prio_grants++;
      cov.cg_flush.sample(int'(fl_kind[j]), acc_marker[j], overtook);
    end
    // passed over in cyclic order: members of j's group since its last grant, then groups
    if (last_in_grp[g] >= 0 && last_in_grp[g] != j) begin
      int m = last_in_grp[g];
      for (int s = 0; s < NS; s++) begin
        m = (m + 1) % NS;
        if (m == j) break;
        if (wrr.group_of(m) != g) continue;
        if (offer_run[m] == 0) in_empty++;
        else in_waiting++;
      end
    end
    if (last_grp >= 0 && last_grp != int'(g)) begin
      int h = last_grp;
      for (int s = 0; s < 3; s++) begin
        bit req = 0;
        h = (h + 1) % 3;
        if (h == int'(g)) break;
        for (int m = 0; m < NS; m++) if (wrr.group_of(m) == h && offer_run[m] != 0) req = 1;
        if (!req) grp_empty++;
      end
    end
    if (last_grp >= 0) cov.sample_skip(in_empty, in_waiting, grp_empty);
    if (last_grant >= 0) cov.sample_grant(last_grant, j, last_grp, g);
    last_grant = j;
    last_grp = g;
    last_in_grp[g] = j;
  endfunction

  // The enables, weights and flush-busy flags that the arbitration model takes from the DUT
  // agree with what the bench wrote and requested once a write has landed, and a flush is
  // busy from its pulse until its marker is taken and idle once the bench closed it.
  function automatic void check_cfg_in_force();
    if (reg_busy || cfg_settle != 0) return;
    if (u_dut.en !== ctrl_en)
      fail($sformatf("FUN_CTRL.EN in force %0d, written %0d", u_dut.en, ctrl_en));
    for (int k = 0; k < NS; k++) begin
      if (u_dut.src_en[k] !== en_mask[k]) begin
        fail($sformatf("FUN_SRC_EN[%0d] in force %0d, written %0d", k, u_dut.src_en[k], en_mask[k]
             ));
      end
      if (u_dut.weight[k] !== 8'(wrr.w[k])) begin
        fail($sformatf("weight of input %0d in force %0d, written %0d", k, u_dut.weight[k], wrr.w[k]
             ));
      end
    end
    for (int g = 0; g < 3; g++) begin
      if (u_dut.gweight[g] !== 8'(wrr.gw[g])) begin
        fail($sformatf(
             "weight of group %0d in force %0d, written %0d", g, u_dut.gweight[g], wrr.gw[g]));
      end
    end
  endfunction

  function automatic void check_flush_busy();
    for (int k = 0; k < NS; k++) begin
      fl_none_run[k] = (fl_kind[k] == FK_NONE) ? fl_none_run[k] + 1 : 0;
      if (fl_pulsed[k] && !fl_mk_taken[k] && !fl_at_once[k] && u_dut.flush_busy[k] !== 1'b1) begin
        fail($sformatf(
             {
               "input %0d: no arbitration priority (flush busy) after its flush pulse ",
               "(Funnel, Flush protocol)"
             },
             k
             ));
      end
      if (fl_none_run[k] > CFG_SETTLE && u_dut.flush_busy[k] !== 1'b0) begin
        fail($sformatf("input %0d: flush busy with no flush open", k));
      end
      // A power flush holds the intake from its pulse until its marker is taken (for at most
      // HOLD_CYCLES cycles).
      if (fl_kind[k] == FK_PWR && fl_pulsed[k] && !fl_mk_taken[k] && !fl_at_once[k] &&
          cycle - fl_pulse_cycle[k] < HOLD_CYCLES && u_dut.flush_hold !== 1'b1) begin
        fail($sformatf("input %0d: power flush open, intake not held (Funnel, Flush protocol)", k));
      end
    end
  endfunction

  function automatic void arb_monitor();
    bit take[MAX_SRC];
    bit take_first[MAX_SRC];
    bit take_eop[MAX_SRC];
    bit take_partial[MAX_SRC];
    bit offer[MAX_SRC];
    bit valid[MAX_SRC];
    bit marker[MAX_SRC];
    bit in_flush[MAX_SRC];
    bit en[MAX_SRC];
    bit en_dut[MAX_SRC];
    bit busy_dut[MAX_SRC];
    int unsigned w_dut[MAX_SRC];
    int unsigned gw_dut[3];
    for (int k = 0; k < MAX_SRC; k++) begin
      take[k] = 0;
      take_first[k] = 0;
      take_eop[k] = 0;
      take_partial[k] = 0;
      offer[k] = 0;
      valid[k] = 0;
      marker[k] = 0;
      in_flush[k] = 0;
      en[k] = 0;
      en_dut[k] = 0;
      busy_dut[k] = 0;
      w_dut[k] = 0;
    end
    for (int k = 0; k < NS; k++) if (acc_first[k]) on_grant(k);
    for (int k = 0; k < NS; k++) begin
      take[k] = accepted[k];
      take_first[k] = acc_first[k];
      take_eop[k] = acc_eop[k];
      take_partial[k] = acc_partial[k];
      offer[k] = offer_first[k];
      valid[k] = in_if.valid[k];
      marker[k] = in_if.valid[k] && in_if.marker[k];
      in_flush[k] = fl_kind[k] != FK_NONE;
      en[k] = ctrl_en && en_mask[k] && cycle >= en_from;
      en_dut[k] = u_dut.en && u_dut.src_en[k];
      busy_dut[k] = u_dut.flush_busy[k];
      w_dut[k] = u_dut.weight[k];
    end
    for (int g = 0; g < 3; g++) gw_dut[g] = u_dut.gweight[g];
    check_cfg_in_force();
    check_flush_busy();
    arb.step(cycle, valid, marker, en_dut, busy_dut, u_dut.flush_hold, w_dut, gw_dut, take,
             take_first, take_eop, take_partial);
    for (int k = 0; k < NS; k++) if (acc_first[k]) cov.cg_order.sample(arb.last_kind);
    starve.step(cycle, offer, take, take_first, in_flush, en, take_eop, take_partial);
  endfunction

  // A packet of some input is open at the arbiter: its first word taken, not yet its eop.
  function automatic bit pkt_open();
    for (int k = 0; k < NS; k++) if (busy[k] && cur_word[k] != 0) return 1;
    return 0;
  endfunction

  // pwr_tail_o, pwr_empty_o and pwr_usable_o against funnel_pwr_model. open_pkt and pending
  // are the states at the start of the cycle (before its output word and takes are counted).
  // Usable is FUN_CTRL.EN and FUN_SRC_EN[k] in force and, for a core, pwr_core_off_i low in the
  // cycle; a packet may start for an input enabled (whatever pwr_core_off_i) or in flush, flush
  // busy in the DUT (as for funnel_arb_model; both checked against what the bench wrote and
  // requested).
  function automatic void pwr_monitor(bit open_pkt, bit pending);
    bit usable[MAX_SRC] = '{default: 0};
    bit off[MAX_SRC] = '{default: 0};
    bit may_start[MAX_SRC] = '{default: 0};
    bit offered[MAX_SRC] = '{default: 0};
    bit take[MAX_SRC] = '{default: 0};
    bit marker[MAX_SRC] = '{default: 0};
    logic [MAX_SRC-1:0] tail_dut = '0;
    logic [MAX_SRC-1:0] usable_dut = '0;
    string why;
    for (int k = 0; k < NS; k++) begin
      off[k] = (k < NUM_CORES) && core_off[k];
      usable[k] = u_dut.en && u_dut.src_en[k] && !off[k];
      may_start[k] = (u_dut.en && u_dut.src_en[k]) || u_dut.flush_busy[k];
      offered[k] = in_if.valid[k];
      take[k] = in_if.valid[k] && in_if.ready[k];
      marker[k] = in_if.marker[k];
      tail_dut[k] = pwr_tail[k];
      usable_dut[k] = pwr_usable[k];
    end
    if (pwr_trace) begin
      $display("%s", $sformatf({"pwr: cycle %0d en %0b src_en %b core_off %b busy %b valid %b ",
                                "ready %b marker %b tail %b usable %b pwr_empty %0b empty %0b ",
                                "inside %0b pending %0b out.valid %0b"}, cycle, u_dut.en,
                                 u_dut.src_en, core_off, u_dut.flush_busy, in_if.valid,
                                 in_if.ready, in_if.valid & in_if.marker, pwr_tail, pwr_usable,
                                 pwr_empty, empty, open_pkt, pending, out_if.valid[0]));
    end
    why = pwrm.check(
      cycle,
      usable,
      may_start,
      offered,
      open_pkt,
      pending,
      out_if.valid[0],
      empty,
      pwr_empty,
      tail_dut,
      off,
      usable_dut
    );
    if (why != "") fail(why);
    pwrm.step(cycle, take, marker, out_if.valid[0]);
  endfunction

  function automatic void sample_stream_cov();
    while (chk.ev_sync_q.size() != 0) begin
      cov.cg_sync.sample(chk.ev_sync_q.pop_front(), chk.n_sync == 1);
    end
    while (chk.ev_pad_q.size() != 0) begin
      int unsigned e = chk.ev_pad_q.pop_front();
      cov.cg_pad.sample(e % funnel_stream_chk::PAD_AT_FLUSH, e >= funnel_stream_chk::PAD_AT_FLUSH);
    end
    while (chk.ev_chunk_q.size() != 0) cov.cg_chunk.sample(chk.ev_chunk_q.pop_front());
  endfunction

  // ---- per-cycle monitor and driver ---------------------------------------------------------
  bit p_inside;
  bit p_pending;
  int unsigned off_i;  // the core whose core_off bit flips
  always @(posedge clk) begin
    cycle++;
    if (cfg_settle != 0 && !reg_busy) cfg_settle--;
    if (cycle > WATCHDOG) fail($sformatf("watchdog: %0d cycles", WATCHDOG));
    if (!rst_n) begin
      tb_reset_state();
      in_if.valid <= '0;
      out_if.ready <= '0;
    end else begin
      // the arbiter's packet state and the bytes held at the start of the cycle
      p_inside = pkt_open();
      p_pending = chk.n_acc_pkts != chk.n_out_pkts;
      if (out_if.valid[0] && out_if.ready[0]) begin
        if (out_if.nbytes[0] != NB_W'(WB)) begin
          fail($sformatf(
               "out.nbytes %0d: the funnel writes full words (Trace stream, Funnel stream)",
               out_if.nbytes[0]
               ));
        end
        chk.cycle = cycle;
        for (int j = 0; j < WB; j++) chk.put_byte(out_if.data[0][8*j+:8]);
        out_words++;
        sample_stream_cov();
      end
      if (out_stall_q && (!out_if.valid[0] || out_if.data[0] !== out_data_q)) begin
        fail("out: valid dropped or data changed while ready was low");
      end
      if (out_if.valid[0] && !out_if.ready[0]) stall_len++;
      else if (stall_len != 0) begin
        cov.cg_stall.sample(stall_len);
        stall_len = 0;
      end
      out_stall_q = out_if.valid[0] && !out_if.ready[0];
      out_data_q = out_if.data[0];
      for (int k = 0; k < NS; k++) begin
        offer_first[k] = in_if.valid[k] && (marker_out[k] || (busy[k] && cur_word[k] == 0));
        offer_run[k] = in_if.valid[k] ? offer_run[k] + 1 : 0;
      end
      for (int k = 0; k < NS; k++) begin
        accepted[k] = 0;
        acc_first[k] = 0;
        acc_marker[k] = 0;
        acc_eop[k] = 0;
        acc_partial[k] = 0;
        if (in_if.valid[k] && in_if.ready[k]) accept(k);
      end
      arb_monitor();
      pwr_monitor(p_inside, p_pending);
      on_requests();
      for (int k = 0; k < NS; k++) if (accepted[k]) offer_run[k] = 0;
      for (int k = 0; k < NS; k++) begin
        if (fl_pulsed[k] && !fl_mk_taken[k] && src_flush_sync[k] !== fl_sync[k]) begin
          fail($sformatf("src_flush_sync_o[%0d] changed before the marker returned", k));
        end
        if (src_flush_req[k]) on_flush_pulse(k);
      end
      for (int k = 0; k < NS; k++) if (pwr_flush_done[k]) on_pwr_done(k);
      if (sink_flush_done) on_sink_done();
      check_ack_latency();
      if (check_empty && empty) begin
        for (int k = 0; k < NS; k++) begin
          if (valid_q[k] && in_if.valid[k]) begin
            fail($sformatf("empty_o high while input %0d has had a word pending for two cycles", k
                 ));
          end
        end
      end
      for (int k = 0; k < NS; k++) valid_q[k] = in_if.valid[k];
      core_off_seen = core_off;
      for (int k = 0; k < NS; k++) drive(k);
      if (core_off_load) begin
        core_off <= core_off_w;
        core_off_load = 1'b0;
      end else if (core_off_auto && $urandom_range(0, 999) < core_off_pm) begin
        off_i = $urandom_range(0, NUM_CORES - 1);
        core_off[off_i] <= ~core_off[off_i];
      end
      if (stall_left > 0) begin
        stall_left--;
        out_if.ready[0] <= 1'b0;
      end else if (stall_rate != 0 && $urandom_range(0, 9999) < stall_rate) begin
        stall_left = $urandom_range(10, 200);
        out_if.ready[0] <= 1'b0;
      end else begin
        out_if.ready[0] <= ($urandom_range(1, 100) <= out_ready_pct);
      end
    end
  end

  // ---- register access ----------------------------------------------------------------------
  task automatic reg_access(input bit we, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int unsigned n = 0;
    reg_busy = 1;
    @(posedge clk);
    reg_if.req <= 1'b1;
    reg_if.we <= we;
    reg_if.addr <= addr;
    reg_if.wdata <= wdata;
    reg_if.wstrb <= 4'hF;
    do begin
      @(posedge clk);
      n++;
      if (n > REG_TIMEOUT) fail($sformatf("register access to %03h: no ack", addr));
    end while (!reg_if.ack);
    rdata = reg_if.rdata;
    err = reg_if.err;
    reg_if.req <= 1'b0;
    reg_busy = 0;
    cfg_settle = CFG_SETTLE;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rd;
    bit err;
    reg_access(1'b1, addr, wdata, rd, err);
    if (err) fail($sformatf("write %08h to frame 2 offset %03h: err", wdata, addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    reg_access(1'b0, addr, 32'h0, rdata, err);
    if (err) fail($sformatf("read of frame 2 offset %03h: err", addr));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] exp, input string what);
    logic [31:0] rd;
    reg_read(addr, rd);
    if ((rd & mask) !== (exp & mask)) begin
      fail($sformatf(
           "%s: offset %03h expected %08h, got %08h (mask %08h)", what, addr, exp, rd, mask));
    end
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // ---- configuration --------------------------------------------------------------------------
  task automatic write_weights();
    logic [31:0] v;
    starve.set_weights(wrr.w, wrr.gw);
    for (int r = 0; r < 3; r++) begin
      v = '0;
      for (int b = 0; b < 4; b++) if (4 * r + b < NS) v[8*b+:8] = 8'(wrr.w[4*r+b]);
      reg_write(R_WEIGHT0 + 12'(4 * r), v);
    end
    reg_write(R_GROUP, {8'h0, 8'(wrr.gw[2]), 8'(wrr.gw[1]), 8'(wrr.gw[0])});
    for (int r = 0; r < 3; r++) begin
      v = '0;
      for (int b = 0; b < 4; b++) if (4 * r + b < NS) v[8*b+:8] = 8'(wrr.w[4*r+b]);
      reg_expect(R_WEIGHT0 + 12'(4 * r), 32'hFFFF_FFFF, v, "FUN_WEIGHT read-back");
    end
    reg_expect(R_GROUP, 32'h00FF_FFFF, {8'h0, 8'(wrr.gw[2]), 8'(wrr.gw[1]), 8'(wrr.gw[0])},
               "FUN_GROUP_WEIGHT read-back");
    starve.weights_done(cycle);
  endtask

  task automatic default_weights();
    for (int k = 0; k < MAX_SRC; k++) wrr.w[k] = (k < NS) ? 4 : 0;
    wrr.gw[0] = 8;
    wrr.gw[1] = 4;
    wrr.gw[2] = 1;
  endtask

  task automatic random_weights(int unsigned lo, int unsigned hi);
    for (int k = 0; k < NS; k++) wrr.w[k] = $urandom_range(lo, hi);
    for (int g = 0; g < 3; g++) wrr.gw[g] = $urandom_range(lo, hi);
  endtask

  task automatic set_period(int unsigned p);
    reg_write(R_SYNC_PERIOD, 32'(p));
    reg_expect(R_SYNC_PERIOD, 32'h0000_FFFF, 32'(p), "FUN_SYNC_PERIOD read-back");
    chk.set_period(p);
  endtask

  // Reset for n cycles. Sources that were generating stop while reset is held, so that
  // they offer nothing when it ends (the register reset values include FUN_STATUS.empty).
  task automatic do_reset(int unsigned n);
    rst_n <= 1'b0;
    reg_if.req <= 1'b0;
    sink_flush_req <= 1'b0;
    pwr_flush_req <= '0;
    @(posedge clk);
    for (int k = 0; k < NS; k++) gen_on[k] = 0;
    wait_cycles(n);
    ctrl_en = 0;  // while reset is held: the edge before it may still take words
    rst_n <= 1'b1;
    for (int k = 0; k < NS; k++) en_mask[k] = 1;
    chk.set_period(1024);
    default_weights();
    starve.reset(wrr.w, wrr.gw);
    wait_cycles(2);
  endtask

  // Register reset values and read-back (register map, frame 2).
  task automatic check_reset_values();
    logic [31:0] all_src = 32'((64'd1 << NS) - 1);
    logic [31:0] rd;
    bit err;
    logic [31:0] wexp;
    reg_expect(R_CTRL, 32'h1, 32'h0, "FUN_CTRL reset (EN 0)");
    reg_expect(R_SRC_EN, all_src, all_src, "FUN_SRC_EN reset (all ones)");
    reg_expect(R_SYNC_PERIOD, 32'hFFFF, 32'd1024, "FUN_SYNC_PERIOD reset");
    reg_expect(R_FLUSH, all_src, 32'h0, "FUN_FLUSH reset (no flush in progress)");
    reg_expect(R_STATUS, 32'h1, 32'h1, "FUN_STATUS.empty after reset");
    for (int r = 0; r < 3; r++) begin
      wexp = '0;
      for (int b = 0; b < 4; b++) if (4 * r + b < NS) wexp[8*b+:8] = 8'd4;
      reg_expect(R_WEIGHT0 + 12'(4 * r), (r == 2) ? 32'hFF : 32'hFFFF_FFFF, wexp,
                 "FUN_WEIGHT reset (4 each, zero beyond NUM_SOURCES)");
    end
    reg_expect(R_GROUP, 32'h00FF_FFFF, 32'h0001_0408, "FUN_GROUP_WEIGHT reset (8, 4, 1)");
    reg_access(1'b0, R_UNMAPPED, 32'h0, rd, err);
    if (!err) fail("read of unmapped frame 2 offset 040: no err (Registers, Errors)");
    if (out_if.valid[0]) fail("out.valid while FUN_CTRL.EN is 0");
  endtask

  task automatic enable();
    if (!ctrl_en) chk.note_enable();  // FUN_CTRL.EN rises: a sync frame is due
    ctrl_en = 1;  // before the write: words may be taken from the cycle it lands
    reg_write(R_CTRL, 32'h1);
    en_from = cycle + CFG_SETTLE;
    reg_expect(R_CTRL, 32'h1, 32'h1, "FUN_CTRL read-back");
  endtask

  task automatic set_traffic(bit on, int unsigned gmax, int unsigned lpct, int unsigned rpct);
    for (int k = 0; k < NS; k++) gen_on[k] = on;
    gap_max = gmax;
    load_pct = lpct;
    out_ready_pct = rpct;
  endtask

  // ---- flushes ------------------------------------------------------------------------------
  task automatic wait_flush_closed(int k, string what);
    int unsigned n = 0;
    while (fl_kind[k] != FK_NONE) begin
      @(posedge clk);
      n++;
      if (n > FLUSH_TIMEOUT) begin
        fail($sformatf(
             "%s of input %0d: no done after %0d cycles (pulsed %0d, marker taken %0d)",
             what,
             k,
             FLUSH_TIMEOUT,
             fl_pulsed[k],
             fl_mk_taken[k]
             ));
      end
    end
  endtask

  // Polls FUN_FLUSH until the bits of the inputs with an open register flush read clear (once
  // the request was taken). The bit of a flush that completes at once never reads set: the
  // input does not enter flush.
  task automatic reg_flush_wait();
    logic [31:0] rd;
    int unsigned n = 0;
    string why;
    bit open;
    do begin
      reg_read(R_FLUSH, rd);
      @(posedge clk);  // bytes taken in the ack cycle are decoded at this edge
      open = 0;
      for (int k = 0; k < NS; k++) begin
        if (fl_kind[k] == FK_REG && fl_q_kind[k] == FK_NONE) begin
          if (fl_at_once[k] && rd[k]) begin
            fail($sformatf(
                 {
                   "FUN_FLUSH reads input %0d in flush, which was not usable in the cycle of ",
                   "the request (Funnel, Flush protocol: completes at once)"
                 },
                 k
                 ));
          end
          if (!fl_req_taken[k]) begin
            open = 1;  // the write's request has not reached the flush unit yet
          end else if (!rd[k]) begin
            if (!fl_at_once[k] && !flush_complete(k, why)) begin
              fail({"FUN_FLUSH shows the flush done early: ", why});
            end
            clear_flush(k);
            n_flush_done++;
          end else open = 1;
        end
      end
      n++;
      if (n > FLUSH_TIMEOUT / 8) fail($sformatf("FUN_FLUSH %08h: flush does not complete", rd));
    end while (open);
  endtask

  task automatic reg_flush(logic [NS-1:0] mask, bit with_sync);
    for (int k = 0; k < NS; k++) begin
      if (mask[k]) begin
        fl_kind[k] = FK_REG;
        fl_sync[k] = with_sync;
      end
    end
    reg_write(R_FLUSH, 32'(mask) | (32'(with_sync) << FLUSH_SYNC_BIT));
    reg_flush_wait();
  endtask

  // Flushes every input usable in the cycle of the request (on_requests decides which); with
  // none usable (FUN_CTRL.EN low, every FUN_SRC_EN low, or the cores among them marked off)
  // the sink flush completes at once.
  task automatic sink_flush();
    int unsigned n = 0;
    bit open;
    @(posedge clk);
    sink_flush_req <= 1'b1;
    @(posedge clk);
    sink_flush_req <= 1'b0;
    do begin
      @(posedge clk);
      open = sink_req_seen;
      for (int k = 0; k < NS; k++) if (fl_kind[k] == FK_SINK) open = 1;
      n++;
      if (n > FLUSH_TIMEOUT) fail("sink flush: no sink_flush_done_o");
    end while (open);
  endtask

  task automatic pwr_pulse(int k);
    @(posedge clk);
    pwr_flush_req[k] <= 1'b1;
    @(posedge clk);
    pwr_flush_req[k] <= 1'b0;
  endtask

  // A power flush of input k, waited for; off >= 0 sets pwr_core_off_i[k] to off in the
  // request's cycle (pwr_pulse_off). fl_expect[k] is the caller's.
  task automatic pwr_flush(int k, string what = "power flush", int off = -1);
    fl_kind[k] = FK_PWR;
    fl_sync[k] = 1'b1;
    if (off < 0) pwr_pulse(k);
    else pwr_pulse_off(k, 1'(off));
    wait_flush_closed(k, what);
  endtask

  task automatic random_flush();
    int unsigned kind = $urandom_range(0, 4);
    int k = $urandom_range(0, NS - 1);
    logic [NS-1:0] others = ~(NS'(1) << k);
    case (kind)
      0: reg_flush(NS'(1) << k, 1'($urandom_range(0, 1)));
      1: reg_flush('1, 1'($urandom_range(0, 1)));
      2: sink_flush();
      3: pwr_flush(k);
      default: begin  // a power flush of k while a register flush of the others is open
        fork
          pwr_flush(k);
          reg_flush(others, 1'($urandom_range(0, 1)));
        join
      end
    endcase
  endtask

  // Stops every source and waits until none is inside a packet or a marker (but input skip,
  // which may hold a word it cannot send); who names the caller in the failure message.
  task automatic stop_sources(string who, int skip = -1);
    int unsigned n = 0;
    bit idle;
    for (int k = 0; k < NS; k++) gen_on[k] = 0;
    do begin
      @(posedge clk);
      idle = 1;
      for (int k = 0; k < NS; k++) if (k != skip && (busy[k] || marker_out[k])) idle = 0;
      n++;
      if (n > FLUSH_TIMEOUT) fail({who, ": sources do not finish their packets"});
    end while (!idle);
  endtask

  // Stops the sources, flushes every input and checks that everything sent has left.
  task automatic drain_and_check();
    stop_sources("drain");
    reg_flush('1, 1'b0);
    for (int k = 0; k < NS; k++) begin
      if (chk.exp_q[k].size() != 0) begin
        fail($sformatf(
             {
               "after a flush of every input, input %0d still has %0d packets ",
               "not seen on out (first: %s)"
             },
             k,
             chk.exp_q[k].size(),
             chk.exp_q[k][0].sprint()
             ));
      end
    end
    wait_cycles(8);
    if (!empty) fail("empty_o low after every input was flushed and drained");
    reg_expect(R_STATUS, 32'h1, 32'h1, "FUN_STATUS.empty after drain");
  endtask

  task automatic run_with_flushes(int unsigned ncyc, int unsigned flush_every);
    longint stop = cycle + ncyc;
    while (cycle < stop) begin
      wait_cycles($urandom_range(flush_every / 2, flush_every));
      if (flush_every != 0) random_flush();
    end
  endtask

  // ---- tests ------------------------------------------------------------------------------
  task automatic test_random();
    int unsigned periods[5] = '{20, 64, 100, 300, 1024};
    int unsigned p = periods[$urandom_range(0, 4)];
    void'($value$plusargs("period=%d", p));
    set_period(p);
    random_weights(1, 8);
    write_weights();
    enable();
    for (int ph = 0; ph < 10; ph++) begin
      set_traffic(1, $urandom_range(0, 12), $urandom_range(20, 100), $urandom_range(20, 100));
      fl_delay_max = $urandom_range(0, 20);
      full_words = ($urandom_range(0, 3) == 0);
      word_gap_pct = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 20) : 0;
      stall_rate = ($urandom_range(0, 1) != 0) ? 20 : 0;
      run_with_flushes(20000, 600);
    end
    word_gap_pct = 0;
  endtask

  task automatic test_flush();
    set_period(256);
    enable();
    for (int ph = 0; ph < 4; ph++) begin
      // ph 0: idle sources; 1: light; 2: heavy with backpressure; 3: full load
      case (ph)
        0: set_traffic(0, 0, 100, 100);
        1: set_traffic(1, 12, 30, 100);
        2: set_traffic(1, 2, 90, 40);
        default: set_traffic(1, 0, 100, 100);
      endcase
      wait_cycles(300);
      for (int k = 0; k < NS; k++) begin
        reg_flush(NS'(1) << k, 1'b0);
        wait_cycles($urandom_range(0, 50));
        reg_flush(NS'(1) << k, 1'b1);
        wait_cycles($urandom_range(0, 50));
        pwr_flush(k);
        wait_cycles($urandom_range(0, 50));
      end
      reg_flush('1, 1'b1);
      wait_cycles($urandom_range(0, 50));
      sink_flush();
      wait_cycles($urandom_range(0, 50));
    end
  endtask

  // Waits until the open flush of k has pulsed its source.
  task automatic wait_pulsed(int k, string what);
    int unsigned n = 0;
    while (!fl_pulsed[k]) begin
      @(posedge clk);
      n++;
      if (n > REG_TIMEOUT) fail($sformatf("%s: no src_flush_req_o[%0d] pulse", what, k));
    end
  endtask

  // A second flush request for an input whose flush is open, before its marker returns
  // (funnel page, Flush protocol): it joins the open flush when it needs no SYNC or the
  // open flush has one, and is queued (a second pulse, with SYNC, after the first marker
  // has come back) otherwise.
  task automatic test_overlap();
    int unsigned n;
    set_period(256);
    enable();
    fl_delay_min = 30;  // the marker comes back well after the second request
    fl_delay_max = 40;
    for (int ph = 0; ph < 2; ph++) begin
      if (ph == 0) set_traffic(1, 6, 60, 100);
      else set_traffic(1, 1, 100, 50);
      wait_cycles(200);
      for (int k = 0; k < NS; k++) begin
        // register flush with SYNC, then a power flush: joins, one pulse, one marker
        fl_kind[k] = FK_REG;
        fl_sync[k] = 1'b1;
        reg_write(R_FLUSH, 32'(NS'(1) << k) | (32'h1 << FLUSH_SYNC_BIT));
        wait_pulsed(k, "register flush with SYNC");
        fl_join_pwr[k] = 1;
        pwr_pulse(k);
        n = 0;
        while (fl_join_pwr[k]) begin
          @(posedge clk);
          if (++n > FLUSH_TIMEOUT) fail($sformatf("joined power flush of input %0d: no done", k));
        end
        reg_flush_wait();
        wait_cycles($urandom_range(0, 30));
        // power flush, then a register flush without SYNC: joins
        fl_kind[k] = FK_PWR;
        fl_sync[k] = 1'b1;
        pwr_pulse(k);
        wait_pulsed(k, "power flush");
        reg_write(R_FLUSH, 32'(NS'(1) << k));
        wait_flush_closed(k, "power flush joined by a register flush");
        reg_expect(R_FLUSH, 32'(NS'(1) << k), 32'h0, "FUN_FLUSH after the joined flush");
        wait_cycles($urandom_range(0, 30));
        // register flush without SYNC, then a power flush: queued behind it
        fl_kind[k] = FK_REG;
        fl_sync[k] = 1'b0;
        reg_write(R_FLUSH, 32'(NS'(1) << k));
        wait_pulsed(k, "register flush without SYNC");
        fl_q_kind[k] = FK_PWR;
        fl_q_sync[k] = 1'b1;
        pwr_pulse(k);
        wait_flush_closed(k, "power flush queued behind a register flush");
        reg_expect(R_FLUSH, 32'(NS'(1) << k), 32'h0, "FUN_FLUSH after the queued flush");
        wait_cycles($urandom_range(0, 30));
      end
    end
    fl_delay_min = 0;
    fl_delay_max = 8;
  endtask

  // Measures input words per source and per group over a window with every input loaded.
  task automatic measure_shares(string what, int unsigned window, int unsigned rpct,
                                bit idle_ok = 0);
    longint w0[NS];
    longint total = 0;
    longint gwords[3];
    bit     req[MAX_SRC];
    real    got;
    real    exp;
    real    tol;
    string  first_bad;
    set_traffic(1, 0, 100, rpct);
    for (int k = 0; k < NS; k++) gen_on[k] = !idle_ok || loaded[k];
    full_words = 0;
    word_gap_pct = 0;
    wait_cycles(3000);
    for (int k = 0; k < MAX_SRC; k++) req[k] = (k < NS) && gen_on[k];
    for (int k = 0; k < NS; k++) begin
      w0[k] = acc_words[k];
      max_gap_cycles[k] = 0;
      last_acc_cycle[k] = -1;
    end
    wait_cycles(window);
    for (int g = 0; g < 3; g++) gwords[g] = 0;
    for (int k = 0; k < NS; k++) begin
      total += acc_words[k] - w0[k];
      gwords[wrr.group_of(k)] += acc_words[k] - w0[k];
    end
    first_bad = "";
    for (int g = 0; g < 3; g++) begin
      got = real'(gwords[g]) / real'(total);
      exp = wrr.group_share(g, req);
      tol = wrr.group_words_tol(g, MAX_PKT_WORDS, req) / real'(total);
      $display("%s", $sformatf("%s: group %0d weight %0d: share %.5f expected %.5f tol %.5f", what,
                               g, wrr.gw[g], got, exp, tol));
      if ((got < exp - tol || got > exp + tol) && first_bad == "") begin
        first_bad = ($sformatf(
          {
            "%s: group %0d share of input words %.5f, expected %.5f +- %.5f over %0d ",
            "words (FUN_GROUP_WEIGHT: words per round, deficit carried over)"
          },
          what,
          g,
          got,
          exp,
          tol,
          total
        ));
      end
    end
    for (int k = 0; k < NS; k++) begin
      got = real'(acc_words[k] - w0[k]) / real'(total);
      exp = wrr.share(k, req);
      tol = wrr.words_tol(k, MAX_PKT_WORDS, req) / real'(total);
      $display("%s", $sformatf({"%s: input %0d weight %0d group weight %0d: share %.5f ",
                                "expected %.5f tol %.5f max gap %0d"}, what, k, wrr.w[k],
                                 wrr.gw[wrr.group_of(k)], got, exp, tol, max_gap_cycles[k]));
      if ((got < exp - tol || got > exp + tol) && first_bad == "") begin
        first_bad = ($sformatf(
          {
            "%s: input %0d share of input words %.5f, expected %.5f +- %.5f over %0d ",
            "words (FUN_WEIGHTn, FUN_GROUP_WEIGHT: words per round, deficit carried over)"
          },
          what,
          k,
          got,
          exp,
          tol,
          total
        ));
      end
    end
    if (first_bad != "") fail(first_bad);
  endtask

  task automatic test_wrr();
    set_period(1024);
    default_weights();
    write_weights();
    enable();
    measure_shares("wrr reset weights", 40000, 100);
    for (int r = 0; r < 2; r++) begin
      random_weights(1, 8);
      write_weights();
      measure_shares($sformatf("wrr random weights %0d", r), 40000, 100);
    end
    random_weights(2, 6);
    write_weights();
    measure_shares("wrr random weights, sink backpressure", 40000, 60);
    // inputs that offer nothing are skipped at no cost: the shares of the loaded inputs
    for (int r = 0; r < 3; r++) begin
      int unsigned n_on = 0;
      random_weights(1, 8);
      write_weights();
      while (n_on < 2) begin
        n_on = 0;
        for (int k = 0; k < NS; k++) begin
          loaded[k] = ($urandom_range(0, 9) < 6);
          n_on += loaded[k];
        end
      end
      measure_shares($sformatf("wrr random weights, some inputs idle %0d", r), 40000, 100, 1);
    end
  endtask

  // Weight 1 among large weights, and a group of weight 1: the shares, and the starvation
  // bound (funnel_starve_chk, checked every cycle in every test) at its largest.
  task automatic test_starve();
    set_period(1024);
    enable();
    for (int k = 0; k < NS; k++) wrr.w[k] = 64;
    wrr.w[0] = 1;
    wrr.gw[0] = 32;
    wrr.gw[1] = 32;
    wrr.gw[2] = 32;
    write_weights();
    measure_shares("starve source weight 1", 150000, 100);
    for (int k = 0; k < NS; k++) wrr.w[k] = 16;
    wrr.gw[0] = 64;
    wrr.gw[1] = 64;
    wrr.gw[2] = 1;
    write_weights();
    measure_shares("starve group weight 1", 150000, 100);
    // the same with sink backpressure and flushes of the other inputs
    set_traffic(1, 0, 100, 60);
    for (int r = 0; r < 20; r++) begin
      wait_cycles($urandom_range(200, 1000));
      reg_flush(NS'($urandom_range(1, (1 << NS) - 1)), 1'($urandom_range(0, 1)));
    end
  endtask

  task automatic test_srcen();
    logic [NS-1:0] m;
    longint a0[NS];
    set_period(512);
    // with FUN_CTRL.EN low every input is disabled: power and sink flushes complete at once
    set_traffic(1, 3, 80, 70);
    wait_cycles(20);
    for (int k = 0; k < NS; k++) begin
      fl_kind[k] = FK_PWR;
      fl_expect[k] = 1;
      pwr_pulse(k);
      wait_flush_closed(k, "power flush while FUN_CTRL.EN is 0");
    end
    sink_expect = 1;
    sink_flush();
    enable();
    for (int r = 0; r < 2 * NS; r++) begin
      int k = r % NS;
      // quiesce input k, then disable it
      gen_on[k] = 0;
      set_traffic(1, 3, 80, 70);
      gen_on[k] = 0;
      while (busy[k] || marker_out[k]) @(posedge clk);
      m = '1;
      m[k] = 1'b0;
      reg_write(R_SRC_EN, 32'(m));
      reg_expect(R_SRC_EN, 32'((64'd1 << NS) - 1), 32'(m), "FUN_SRC_EN read-back");
      en_mask[k] = 0;
      gen_on[k] = 1;
      for (int j = 0; j < NS; j++) a0[j] = acc_words[j];
      wait_cycles(1000);
      // flushes of the disabled input complete at once, with no pulse to its source
      fl_kind[k] = FK_PWR;
      fl_expect[k] = 1;
      pwr_pulse(k);
      wait_flush_closed(k, "power flush of a disabled input");
      fl_expect[k] = 1;
      reg_flush(NS'(1) << k, 1'b1);
      wait_cycles(1000);
      if (r >= NS) sink_flush();  // every enabled input, so not k
      for (int j = 0; j < NS; j++) begin
        if (j != k && acc_words[j] == a0[j]) begin
          fail($sformatf("input %0d made no progress while input %0d was disabled", j, k));
        end
      end
      en_mask[k] = 1;
      reg_write(R_SRC_EN, 32'((64'd1 << NS) - 1));
      en_from = cycle + CFG_SETTLE;
      a0[k] = acc_words[k];
      wait_cycles(1000);
      if (acc_words[k] == a0[k]) begin
        fail($sformatf("input %0d not granted after it was enabled again", k));
      end
    end
  endtask

  // A power request of input k with pwr_core_off_i[k] set to v at the edge that raises the
  // request, so v is the value in the request's cycle, whatever it was in the cycle before
  // (the per-cycle driver loads core_off_w at that edge: it is set half a cycle before).
  task automatic pwr_pulse_off(int k, bit v);
    logic [NUM_CORES-1:0] m;
    @(negedge clk);
    m = core_off;
    m[k] = v;
    core_off_w = m;
    core_off_load = 1'b1;
    @(posedge clk);
    pwr_flush_req[k] <= 1'b1;
    @(posedge clk);
    pwr_flush_req[k] <= 1'b0;
  endtask

  // Flushes of a core marked off (Funnel, Flush protocol: a request for an input that is not
  // usable, here a core with pwr_core_off_i high, and not in flush completes at once, with no
  // pulse to its source and the power done in the next cycle; a sink flush covers the usable
  // inputs only, and with none completes at once). Rounds over the cores with every source
  // sending (the core marked off too: the grants do not depend on pwr_core_off_i), out
  // backpressured in odd rounds. Per round, for core k:
  //   1. k marked off: FUN_FLUSH of k without and with SYNC (no pulse, FUN_FLUSH never reads
  //      k in flush), FUN_FLUSH of every input with SYNC (every input but k pulsed, complete
  //      without k), a power flush of k (done in the next cycle, no pulse), a sink flush (every
  //      input but k pulsed, done once they completed);
  //   2. pwr_core_off_i[k] rising in the cycle of a power request of k (completes at once),
  //      then falling in the cycle of another (pulsed, completes with its marker);
  //   3. every core marked off and FUN_SRC_EN of the other inputs clear: a sink flush with no
  //      usable input and a FUN_FLUSH of every input complete at once;
  //   4. k marked on again: FUN_FLUSH of k with SYNC, a power flush of k and a sink flush
  //      pulse k and complete with its marker.
  // A pulse to an input whose flush completes at once fails in on_flush_pulse; every request's
  // outcome is decided in on_requests from the enables and pwr_core_off_i of its own cycle and
  // checked against the step's expectation (fl_expect, sink_expect).
  task automatic test_flushoff();
    logic [NS-1:0] kb;
    logic [NUM_CORES-1:0] all_cores = '1;
    core_off_auto = 1'b0;
    set_core_off('0);
    set_period(256);
    enable();
    for (int r = 0; r < 2 * NUM_CORES; r++) begin
      int k = r % NUM_CORES;
      kb = NS'(1) << k;
      if (r % 2 == 0) set_traffic(1, 6, 60, 100);
      else set_traffic(1, 2, 90, 50);
      wait_cycles($urandom_range(100, 300));
      // 1
      set_core_off(NUM_CORES'(kb));
      fl_expect[k] = 1;
      reg_flush(kb, 1'b0);
      wait_cycles($urandom_range(0, 20));
      fl_expect[k] = 1;
      reg_flush(kb, 1'b1);
      wait_cycles($urandom_range(0, 20));
      for (int j = 0; j < NS; j++) fl_expect[j] = (j == k) ? 1 : 0;
      reg_flush('1, 1'b1);
      wait_cycles($urandom_range(0, 20));
      fl_expect[k] = 1;
      pwr_flush(k, "power flush of a core marked off");
      wait_cycles($urandom_range(0, 20));
      sink_expect = 0;
      sink_flush();
      wait_cycles($urandom_range(0, 20));
      // 2
      set_core_off('0);
      fl_expect[k] = 1;
      pwr_flush(k, "power flush with the core marked off in the request's cycle", 1);
      wait_cycles($urandom_range(1, 20));
      fl_expect[k] = 0;
      pwr_flush(k, "power flush with the core marked on in the request's cycle", 0);
      wait_cycles($urandom_range(0, 20));
      // 3 (the sources stop first: a packet open at the arbiter runs to its end)
      stop_sources("flushoff");
      set_core_off(all_cores);
      set_src_mask(NS'(all_cores));
      wait_cycles(CFG_SETTLE);
      sink_expect = 1;
      sink_flush();
      for (int j = 0; j < NS; j++) fl_expect[j] = 1;
      reg_flush('1, 1'($urandom_range(0, 1)));
      set_src_mask('1);
      wait_cycles(CFG_SETTLE);
      if (r % 2 == 0) set_traffic(1, 6, 60, 100);
      else set_traffic(1, 2, 90, 50);
      // 4
      set_core_off('0);
      fl_expect[k] = 0;
      reg_flush(kb, 1'b1);
      wait_cycles($urandom_range(0, 20));
      fl_expect[k] = 0;
      pwr_flush(k, "power flush of a core marked on again");
      wait_cycles($urandom_range(0, 20));
      sink_expect = 0;
      sink_flush();
    end
    if (n_off_reg == 0 || n_off_pwr == 0 || n_off_sink == 0 || n_off_edge == 0 || n_sink_once == 0)
    begin
      fail($sformatf(
           {
             "flushoff: a case not reached (core marked off: FUN_FLUSH %0d, power %0d, sink ",
             "%0d, changed at the request's edge %0d; sink flush with no usable input %0d)"
           },
           n_off_reg,
           n_off_pwr,
           n_off_sink,
           n_off_edge,
           n_sink_once
           ));
    end
  endtask

  // Output words per cycle over 20,000 cycles with every input saturated and out.ready high;
  // over the same window the ID bytes on out, their share of the stream bytes, and the most
  // ID bytes the order rule allows for packets of whole words (id_max): behind a full last
  // word the input granted last keeps priority at both levels while it requests with
  // positive credit, so with every input saturated and no flush a chunk ends only where a
  // round of its input or of its group ends, or at a sync frame. A member of weight w that
  // takes n words in the window ends at most floor((w - 1 + n) / w) rounds; PIPE_PKTS
  // covers the packets inside the funnel at either end of the window.
  task automatic measure_tput(output real tp, output longint id_n, output real id_share,
                              output longint id_max);
    longint w0;
    longint c0;
    longint id0;
    longint pos0;
    longint sync0;
    longint a0[NS];
    longint gwords[3];
    wait_cycles(2000);
    w0 = out_words;
    c0 = cycle;
    id0 = chk.n_id;
    pos0 = chk.pos;
    sync0 = chk.n_sync;
    for (int k = 0; k < NS; k++) a0[k] = acc_words[k];
    wait_cycles(20000);
    tp = real'(out_words - w0) / real'(cycle - c0);
    id_n = chk.n_id - id0;
    id_share = real'(id_n) / real'(chk.pos - pos0);
    id_max = (chk.n_sync - sync0) + PIPE_PKTS;
    for (int g = 0; g < 3; g++) gwords[g] = 0;
    for (int k = 0; k < NS; k++) begin
      longint n = acc_words[k] - a0[k];
      gwords[wrr.group_of(k)] += n;
      id_max += (wrr.w[k] - 1 + n) / wrr.w[k];
    end
    for (int g = 0; g < 3; g++) id_max += (wrr.gw[g] - 1 + gwords[g]) / wrr.gw[g];
  endtask

  // Throughput at full load against one output word per trace cycle: 40-byte packets
  // (rnd = 0) or random packet lengths of 2 to 40 bytes (rnd = 1), at the reset weights
  // (w16 = 0) or with every input and group weight at 16 (w16 = 1), where an input keeps
  // its grant for several packets in a row.
  task automatic test_tput(bit rnd, bit w16);
    real    tp;
    real    id_share;
    longint id_n;
    longint id_max;
    string  name = {rnd ? "funnel_throughput_random_pkt" : "funnel_throughput", w16 ? "_w16" : ""};
    string  id_name = {"funnel_id_bytes", rnd ? "_random_pkt" : "", w16 ? "_w16" : ""};
    string what = $sformatf("%0s packets, %0s", rnd ? "random-length" : "40-byte",
                            w16 ? "weights 16" : "reset weights");
    set_period(1024);
    if (w16) begin
      for (int k = 0; k < NS; k++) wrr.w[k] = 16;
      for (int g = 0; g < 3; g++) wrr.gw[g] = 16;
      write_weights();
    end
    enable();
    set_traffic(1, 0, 100, 100);
    full_words = !rnd;
    measure_tput(tp, id_n, id_share, id_max);
    $display("FIGURE %s %.4f", name, tp);
    $display("throughput at W = %0d with %0s: %.4f words/cycle", W, what, tp);
    $display("FIGURE %s %.4f", id_name, id_share);
    $display("ID bytes at W = %0d with %0s: %0d, %.4f of the stream bytes (order-rule bound %0s)",
             W, what, id_n, id_share, rnd ? "not applicable" : $sformatf("%0d", id_max));
    if (!rnd && id_n > id_max) begin
      fail($sformatf(
           {
             "%0d ID bytes on out with %0s, at most %0d allowed (Funnel, Arbitration, Order: ",
             "the input granted last keeps priority while it requests with positive credit, ",
             "so a chunk ends only at a round end of its input or group or a sync frame)"
           },
           id_n,
           what,
           id_max
           ));
    end
    if (tp < TPUT_MIN) begin
      fail($sformatf(
           {
             "output throughput %.4f words/cycle at full load with %0s, required %.2f ",
             "(architecture: one output word per trace cycle at full load)"
           },
           tp,
           what,
           TPUT_MIN
           ));
    end
  endtask

  // Stops every source and waits until the words sent have left the funnel.
  task automatic quiesce();
    stop_sources("quiesce");
    wait_cycles(20);
  endtask

  // Chunks (trace stream, Funnel stream; funnel page, Order): a lone requester keeps the
  // grant and continues its chunk without a new ID byte, whatever its credit (weights 1 to
  // 8, then all weights 1, so that every packet ends in debt), with gaps between and inside
  // its packets and out backpressured: over each phase its ID bytes are at most the sync
  // frames plus one. Then pairs of inputs, of one group or of two, with random packet
  // lengths, where the order behind a partial last word and the kept priority are checked
  // grant by grant by funnel_arb_model; in the second half with a third input and weights
  // of 0 to 3 (Weight 0).
  task automatic test_chunk();
    set_period(512);
    enable();
    for (int r = 0; r < 2 * NS; r++) begin
      int k = r % NS;
      longint id0;
      longint sync0;
      longint p0;
      longint ids;
      longint syncs;
      if (r == 0 || r == NS) begin
        quiesce();
        if (r == 0) random_weights(1, 8);
        else for (int j = 0; j < NS; j++) wrr.w[j] = 1;
        if (r == NS) for (int g = 0; g < 3; g++) wrr.gw[g] = 1;
        write_weights();
      end
      quiesce();
      id0 = chk.id_bytes[k];
      sync0 = chk.n_sync;
      p0 = chk.rx_pkts[k];
      set_traffic(0, $urandom_range(0, 6), $urandom_range(50, 100), $urandom_range(30, 100));
      word_gap_pct = ($urandom_range(0, 1) != 0) ? 10 : 0;
      full_words = ($urandom_range(0, 3) == 0);
      gen_on[k] = 1;
      wait_cycles(3000);
      quiesce();
      word_gap_pct = 0;
      ids = chk.id_bytes[k] - id0;
      syncs = chk.n_sync - sync0;
      $display("chunk: input %0d alone: %0d packets, %0d ID bytes, %0d sync frames", k,
               chk.rx_pkts[k] - p0, ids, syncs);
      if (chk.rx_pkts[k] == p0) fail($sformatf("chunk: input %0d alone sent no packet", k));
      if (ids > syncs + 1) begin
        fail($sformatf(
             {
               "input %0d, the only input requesting: %0d ID bytes with %0d sync frames ",
               "(Trace stream, Funnel stream: a chunk continues while the same source is ",
               "granted again with no padding or sync frame between)"
             },
             k,
             ids,
             syncs
             ));
      end
    end
    full_words = 0;
    for (int r = 0; r < 24; r++) begin
      int a = $urandom_range(0, NS - 1);
      int b = $urandom_range(0, NS - 2);
      if (b >= a) b++;
      quiesce();
      // from the thirteenth pair on, weights of 0 too: served only when no member of the
      // level with a nonzero weight requests, taking turns
      if (r % 6 == 0) begin
        random_weights((r < 12) ? 1 : 0, (r < 12) ? 8 : 3);
        write_weights();
      end
      set_traffic(0, $urandom_range(0, 2), 100, $urandom_range(50, 100));
      gen_on[a] = 1;
      gen_on[b] = 1;
      if (r >= 12) gen_on[$urandom_range(0, NS-1)] = 1;
      wait_cycles(2000);
    end
    quiesce();
  endtask

  // Reset while sources offer words, packets are inside the funnel, out is backpressured
  // and (every other round) a power flush is open.
  task automatic test_reset();
    for (int r = 0; r < 8; r++) begin
      int k = $urandom_range(0, NS - 1);
      set_period(($urandom_range(0, 1) != 0) ? 64 : 300);
      random_weights(1, 8);
      write_weights();
      enable();
      set_traffic(1, $urandom_range(0, 6), $urandom_range(50, 100), $urandom_range(30, 100));
      word_gap_pct = (r % 3 == 2) ? 10 : 0;
      run_with_flushes($urandom_range(500, 4000), 900);
      if (r % 2 == 1) begin
        fl_kind[k] = FK_PWR;
        fl_sync[k] = 1'b1;
        pwr_pulse(k);
      end
      wait_cycles($urandom_range(0, 40));
      do_reset($urandom_range(1, 12));
      word_gap_pct = 0;
      check_reset_values();
      // sources offer words while the funnel is disabled: nothing may be taken or come out
      set_traffic(1, 0, 100, 100);
      repeat (30) begin
        @(posedge clk);
        if (out_if.valid[0]) fail("out.valid after reset while FUN_CTRL.EN is 0");
      end
      set_traffic(0, 0, 100, 100);
    end
    enable();
    set_traffic(1, 2, 80, 80);
    run_with_flushes(5000, 700);
  endtask

  // Writes FUN_SRC_EN. Bits set take effect in the bench before the write (words may be
  // taken from the cycle it lands), bits cleared after it.
  task automatic set_src_mask(logic [NS-1:0] m);
    for (int j = 0; j < NS; j++) if (m[j]) en_mask[j] = 1;
    reg_write(R_SRC_EN, 32'(m));
    en_from = cycle + CFG_SETTLE;
    for (int j = 0; j < NS; j++) if (!m[j]) en_mask[j] = 0;
  endtask

  // FUN_SRC_EN with input k's bit set to v and the others as written before.
  task automatic set_src_en(int k, bit v);
    logic [NS-1:0] m;
    for (int j = 0; j < NS; j++) m[j] = (j == k) ? v : en_mask[j];
    set_src_mask(m);
  endtask

  // Waits until funnel_pwr_model predicts pwr_empty_o exactly (nothing taken for a while,
  // out.valid low), and two cycles more.
  task automatic wait_quiet(string what);
    int unsigned n = 0;
    while (cycle - pwrm.last_take < funnel_pwr_model::QUIET_TAKE + 2 ||
           cycle - pwrm.last_outv < funnel_pwr_model::QUIET_OUT + 2) begin
      @(posedge clk);
      if (++n > FLUSH_TIMEOUT) fail({what, ": the funnel does not come to rest"});
    end
  endtask

  // Input k sends one packet, then the funnel comes to rest.
  task automatic send_one(int k);
    int unsigned n = 0;
    gen_on[k] = 1;
    while (!busy[k]) begin
      @(posedge clk);
      if (++n > REG_TIMEOUT) fail($sformatf("pwrstat: input %0d starts no packet", k));
    end
    gen_on[k] = 0;
    while (busy[k]) begin
      @(posedge clk);
      if (++n > FLUSH_TIMEOUT) fail($sformatf("pwrstat: packet of input %0d not taken", k));
    end
    wait_quiet("pwrstat");
  endtask

  // pwr_core_off_i set to m at the next edge (by the per-cycle driver), then one cycle more.
  task automatic set_core_off(logic [NUM_CORES-1:0] m);
    core_off_w = m;
    core_off_load = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  // The usable inputs from what the bench wrote and drives: FUN_CTRL.EN, FUN_SRC_EN[k] and, for
  // a core, pwr_core_off_i low (Funnel, Power-controller status; every input built).
  function automatic logic [NS-1:0] usable_written();
    logic [NS-1:0] u;
    for (int k = 0; k < NS; k++) u[k] = ctrl_en && en_mask[k] && !(k < NUM_CORES && core_off[k]);
    return u;
  endfunction

  // The outputs in this cycle against the values a step of test_pwrstat expects (pe, e: 0, 1,
  // or -1 for either); pwr_usable_o against usable_written().
  function automatic void expect_pwr(string what, logic [NS-1:0] tail_exp, int pe, int e);
    logic [NS-1:0] u_exp = usable_written();
    if (pwr_tail !== tail_exp || (pe >= 0 && pwr_empty !== 1'(pe)) ||
        (e >= 0 && empty !== 1'(e)) || pwr_usable !== u_exp)
    begin
      fail($sformatf(
           {
             "pwrstat, %0s: pwr_tail_o %b pwr_empty_o %b empty_o %b pwr_usable_o %b, expected ",
             "%b %0s %0s %b (Funnel, Power-controller status)"
           },
           what,
           pwr_tail,
           pwr_empty,
           empty,
           pwr_usable,
           tail_exp,
           (pe < 0) ? "-" : $sformatf(
             "%0d", pe
           ),
           (e < 0) ? "-" : $sformatf(
             "%0d", e
           ),
           u_exp
           ));
    end
    $display("pwrstat: cycle %0d, %0s: pwr_tail_o %b pwr_empty_o %b empty_o %b pwr_usable_o %b",
             cycle, what, pwr_tail, pwr_empty, empty, pwr_usable);
  endfunction

  // Input k sends packets until one of them leaves a partial word in the funnel.
  task automatic send_partial(int k);
    int unsigned n = 0;
    do begin
      send_one(k);
      if (++n > 16) fail("pwrstat: no partial word after 16 packets");
    end while (chk.n_acc_pkts == chk.n_out_pkts);
  endtask

  // Power-controller status in the cases the subsystem quiesce meets (Funnel, Power-controller
  // status), one source at a time with out.ready high; funnel_pwr_model checks both outputs in
  // every cycle, and each step checks the values the page gives for it:
  //   1. each input writes while its power flush is pending: its bytes behind the marker set
  //      its tail before the flush completes (pwr_tail_o high at the done);
  //   2. each input flushed with nothing behind its marker: its tail reads 0; at the end every
  //      tail reads 0 and the funnel is empty;
  //   3. FUN_SRC_EN cleared for an input with a word queued: once the others drained and were
  //      flushed, pwr_empty_o high while empty_o low;
  //   4. an input disabled after its bytes were the last taken: every usable input reads 1,
  //      a power flush of one of them pads the word, and the input reads its own tail again
  //      once enabled (only its own marker clears it);
  //   5. FUN_CTRL.EN low (or, in odd rounds, every FUN_SRC_EN bit) with a partial word held:
  //      pwr_empty_o high, empty_o low, no tail; enabled again, the input reads its tail and
  //      a power flush of it pads the word.
  //   Steps 3 to 5 run four rounds with inputs drawn at random, pwr_core_off_i 0. Then, with
  //   pwr_core_off_i (a core marked off: not usable, its grants unchanged), four rounds of:
  //   6. only cores enabled, one of them leaves a partial word, every enabled core marked off
  //      (in odd rounds every core): no input usable, pwr_empty_o high, empty_o low, no tail;
  //      marked on again, the core reads its tail and a power flush of it pads the word;
  //   7. a core sent the last bytes, then marked off: every usable input reads 1, the core 0;
  //      a power flush of another input pads the word; marked on again, the core reads its own
  //      tail (only its marker clears it), cleared by a power flush of it;
  //   8. a core leaves a partial word, marked off (pwr_empty_o low: other inputs usable), sends
  //      a packet while marked off (taken: the grants do not depend on pwr_core_off_i), marked
  //      on again: only its own tail reads 1; a power flush of it pads the word.
  //   9. random pwr_core_off_i flips (+core_off_pm, default 20 per 1000 cycles) under random
  //      traffic and flushes, checked every cycle by funnel_pwr_model; then every core on.
  //   Every step checks pwr_usable_o against the enables and pwr_core_off_i the bench set.
  task automatic test_pwrstat();
    logic [NS-1:0] all = '1;
    logic [NS-1:0] m;
    logic [NUM_CORES-1:0] off;
    logic [NS-1:0] kb;
    int k;
    int j;
    int unsigned n;
    core_off_auto = 1'b0;
    set_core_off('0);
    set_period(1024);
    enable();
    set_traffic(0, 0, 100, 100);
    fl_delay_min = 0;
    fl_delay_max = 4;
    // 1
    for (k = 0; k < NS; k++) begin
      gen_on[k] = 1;
      wait_cycles(40);
      pwr_flush(k);
      if (!pst_done_behind[k]) begin
        fail($sformatf("pwrstat: no word of input %0d taken between its marker and the done", k));
      end
      expect_pwr($sformatf("input %0d sent behind its marker", k), (NS'(1) << (k + 1)) - NS'(1), -1,
                 -1);
      if (!pst_done_tail[k]) begin
        fail($sformatf(
             {
               "pwrstat: pwr_tail_o[%0d] low at its power done with a word taken behind its ",
               "marker before it (Funnel, Power-controller status: set in the cycle after the ",
               "take, before that flush completes)"
             },
             k
             ));
      end
      stop_sources("pwrstat");
    end
    wait_quiet("pwrstat");
    expect_pwr("every input sent behind its marker", all, -1, -1);
    // 2
    for (k = 0; k < NS; k++) begin
      pwr_flush(k);
      wait_cycles(2);
      expect_pwr($sformatf("input %0d flushed with nothing behind", k),
                 all & ~((NS'(1) << (k + 1)) - NS'(1)), -1, -1);
    end
    wait_quiet("pwrstat");
    expect_pwr("every input flushed", '0, 1, 1);
    for (int r = 0; r < 4; r++) begin
      // 3
      k = $urandom_range(0, NS - 1);
      set_src_en(k, 0);
      for (j = 0; j < NS; j++) gen_on[j] = 1;
      wait_cycles(500);
      stop_sources("pwrstat", k);
      sink_flush();
      wait_quiet("pwrstat");
      if (!in_if.valid[k]) fail($sformatf("pwrstat: disabled input %0d offers no word", k));
      expect_pwr($sformatf("input %0d disabled with a word queued, the others flushed", k), '0, 1,
                 0);
      set_src_en(k, 1);
      stop_sources("pwrstat");
      // 4
      sink_flush();
      wait_quiet("pwrstat");
      k = $urandom_range(0, NS - 1);
      send_one(k);
      expect_pwr($sformatf("input %0d sent the last bytes", k), NS'(1) << k, -1, -1);
      set_src_en(k, 0);
      wait_cycles(2);
      expect_pwr($sformatf("input %0d sent the last bytes, then disabled", k), all & ~(NS'(1) << k),
                 -1, -1);
      j = (k + $urandom_range(1, NS - 1)) % NS;
      pwr_flush(j);
      wait_quiet("pwrstat");
      if (chk.exp_q[k].size() != 0) fail($sformatf("pwrstat: packet of input %0d not out", k));
      expect_pwr($sformatf("input %0d disabled, input %0d flushed", k, j), '0, 1, 1);
      set_src_en(k, 1);
      wait_cycles(2);
      expect_pwr($sformatf("input %0d enabled again", k), NS'(1) << k, 1, 1);
      // 5: no usable input through FUN_CTRL.EN, in odd rounds through FUN_SRC_EN all clear
      sink_flush();
      wait_quiet("pwrstat");
      k = $urandom_range(0, NS - 1);
      n = 0;
      do begin
        send_one(k);
        if (++n > 16) fail("pwrstat: no partial word after 16 packets");
      end while (chk.n_acc_pkts == chk.n_out_pkts);
      expect_pwr($sformatf("input %0d left a partial word", k), NS'(1) << k, 0, 0);
      if (r % 2 == 0) begin
        reg_write(R_CTRL, 32'h0);
        ctrl_en = 0;
      end else set_src_mask('0);
      wait_cycles(CFG_SETTLE);
      expect_pwr({r % 2 == 0 ? "FUN_CTRL.EN" : "FUN_SRC_EN", " low with a partial word"}, '0, 1, 0);
      if (r % 2 == 0) enable();
      else set_src_mask('1);
      wait_cycles(2);
      expect_pwr("enabled again with the partial word", NS'(1) << k, 0, 0);
      pwr_flush(k);
      wait_quiet("pwrstat");
      expect_pwr($sformatf("input %0d flushed", k), '0, 1, 1);
    end
    for (int r = 0; r < 4; r++) begin
      // 6
      sink_flush();
      wait_quiet("pwrstat");
      k = $urandom_range(0, NUM_CORES - 1);
      kb = NS'(1) << k;
      m = kb;
      for (j = 0; j < NUM_CORES; j++) if ($urandom_range(0, 1) != 0) m[j] = 1'b1;
      set_src_mask(m);
      send_partial(k);
      expect_pwr($sformatf("core %0d left a partial word, FUN_SRC_EN %b", k, m), kb, 0, 0);
      off = (r % 2 == 0) ? m[NUM_CORES-1:0] : '1;
      set_core_off(off);
      expect_pwr($sformatf("every enabled input a core marked off (%b)", off), '0, 1, 0);
      set_core_off('0);
      expect_pwr($sformatf("cores on again, partial word of core %0d", k), kb, 0, 0);
      pwr_flush(k);
      wait_quiet("pwrstat");
      expect_pwr($sformatf("core %0d flushed", k), '0, 1, 1);
      set_src_mask('1);
      // 7
      sink_flush();
      wait_quiet("pwrstat");
      k = $urandom_range(0, NUM_CORES - 1);
      kb = NS'(1) << k;
      send_one(k);
      expect_pwr($sformatf("core %0d sent the last bytes", k), kb, -1, -1);
      set_core_off(NUM_CORES'(kb));
      expect_pwr($sformatf("core %0d sent the last bytes, then marked off", k), all & ~kb, -1, -1);
      j = (k + $urandom_range(1, NS - 1)) % NS;
      pwr_flush(j);
      wait_quiet("pwrstat");
      if (chk.exp_q[k].size() != 0) fail($sformatf("pwrstat: packet of core %0d not out", k));
      expect_pwr($sformatf("core %0d marked off, input %0d flushed", k, j), '0, 1, 1);
      set_core_off('0);
      expect_pwr($sformatf("core %0d marked on again", k), kb, 1, 1);
      pwr_flush(k);
      wait_quiet("pwrstat");
      expect_pwr($sformatf("core %0d flushed", k), '0, 1, 1);
      // 8
      sink_flush();
      wait_quiet("pwrstat");
      k = $urandom_range(0, NUM_CORES - 1);
      kb = NS'(1) << k;
      send_partial(k);
      expect_pwr($sformatf("core %0d left a partial word", k), kb, 0, 0);
      set_core_off(NUM_CORES'(kb));
      expect_pwr($sformatf("core %0d marked off with its partial word", k), all & ~kb, 0, 0);
      send_one(k);
      expect_pwr($sformatf("core %0d sent a packet while marked off", k), all & ~kb, -1, -1);
      set_core_off('0);
      expect_pwr($sformatf("core %0d marked on again", k), kb, -1, -1);
      pwr_flush(k);
      wait_quiet("pwrstat");
      expect_pwr($sformatf("core %0d flushed", k), '0, 1, 1);
    end
    // 9
    if (core_off_pm == 0) core_off_pm = 20;
    core_off_auto = 1'b1;
    for (int ph = 0; ph < 4; ph++) begin
      set_traffic(1, $urandom_range(0, 12), $urandom_range(20, 100), $urandom_range(50, 100));
      run_with_flushes(3000, 300);
    end
    core_off_auto = 1'b0;
    set_core_off('0);
    fl_delay_min = 0;
    fl_delay_max = 8;
  endtask

  // ---- main -------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    pwr_trace = $test$plusargs("pwr_trace");
    if ($value$plusargs("core_off_pm=%d", core_off_pm)) core_off_auto = (core_off_pm != 0);
    chk = new(WB, NUM_CORES, NUM_TAPS);
    wrr = new(NUM_CORES, NUM_TAPS);
    starve = new(NUM_CORES, NUM_TAPS, MAX_PKT_WORDS);
    arb = new(NUM_CORES, NUM_TAPS);
    pwrm = new(NS);
    pwrm.strict = 1'b1;
    cov = new();
    for (int k = 0; k < NS; k++) begin
      gen_on[k] = 0;
      seq[k] = 0;
      acc_words[k] = 0;
      en_mask[k] = 1;
      last_acc_cycle[k] = -1;
      max_gap_cycles[k] = 0;
      pst_behind[k] = -1;
      pst_done_behind[k] = 0;
      pst_done_tail[k] = 0;
    end
    in_if.valid = '0;
    in_if.data = '0;
    in_if.nbytes = '0;
    in_if.eop = '0;
    in_if.marker = '0;
    out_if.ready = '0;
    reg_if.req = 1'b0;
    reg_if.we = 1'b0;
    reg_if.addr = '0;
    reg_if.wdata = '0;
    reg_if.wstrb = '0;
    $display("tb_funnel: test %s, W %0d, %0d inputs", test_name, W, NS);
    do_reset(10);
    check_reset_values();
    case (test_name)
      "random": test_random();
      "flush": test_flush();
      "overlap": test_overlap();
      "wrr": test_wrr();
      "starve": test_starve();
      "srcen": test_srcen();
      "flushoff": test_flushoff();
      "tput": test_tput(1'b0, 1'b0);
      "tput_w16": test_tput(1'b0, 1'b1);
      "tput_rand": test_tput(1'b1, 1'b0);
      "tput_rand_w16": test_tput(1'b1, 1'b1);
      "reset": test_reset();
      "chunk": test_chunk();
      "pwrstat": test_pwrstat();
      default: fail({"unknown +test=", test_name});
    endcase
    drain_and_check();
    for (int k = 0; k < NS; k++) begin
      $display("%s", $sformatf({"input %0d: %0d packets, %0d bytes, %0d ID bytes; longest ",
                                "wait %0d words (bound %0d), %0d cycles, over %0d waits; ",
                                "largest share of a wait bound used %.2f"}, k, chk.rx_pkts[k],
                                 chk.rx_bytes[k], chk.id_bytes[k], starve.max_words[k],
                                 starve.max_bound[k], starve.max_cycles[k], starve.n_waits[k],
                                 starve.max_ratio[k]));
    end
    $display("%s", $sformatf({"stream: %0d output words, %0d sync frames, %0d padding ",
                              "bytes, %0d packets continuing a chunk, %0d flushes done, %0d ",
                              "marker points"}, out_words, chk.n_sync, chk.n_pad, chk.n_cont,
                               n_flush_done, chk.n_flush_pts));
    $display("sync frames: latest packet taken %0d counted bytes past the period (slack %0d)",
             chk.max_late, chk.sync_slack);
    $display("%s", $sformatf({"flush: longest done wait %0d cycles after the flush could ",
                              "complete (bound %0d); %0d flush-priority grants over a waiting ",
                              "input"}, max_ack_wait, FLUSH_ACK_MAX, n_prio_grants));
    $display("%s", $sformatf({"flush of an enabled core marked off in the request's cycle, ",
                              "completed at once with no pulse: %0d FUN_FLUSH, %0d power, %0d ",
                              "left out of a sink flush (%0d with pwr_core_off_i changed at the ",
                              "request's edge); %0d sink flushes with no usable input"}, n_off_reg,
                               n_off_pwr, n_off_sink, n_off_edge, n_sink_once));
    $display("%s", $sformatf({"grants against funnel_arb_model: %0d (%0d kept by the input ",
                              "granted last, %0d moved on in cyclic order, %0d with rounds ",
                              "added, %0d behind a partial last word, %0d flush priority); ",
                              "%0d slot-1 picks named the open input, followed by %0d grants to ",
                              "another input not in flush and %0d to one in flush; %0d words ",
                              "at the debt limit"}, arb.n_grants, arb.n_kept, arb.n_moved,
                               arb.n_refill, arb.n_slot1, arb.n_flush, arb.n_same_slot1,
                               arb.n_same_moved, arb.n_same_flush, arb.n_sat));
    $display("%s", $sformatf({"power status against funnel_pwr_model: %0d cycles, %0d with a ",
                              "pwr_tail_o bit high, %0d with every usable input 1 by the rule ",
                              "for the last bytes of an input not usable (%0d of them with a ",
                              "core marked off among the last words' inputs), %0d matching only ",
                              "with the enables of the cycle before; %0d cycles with an enabled ",
                              "core marked off; pwr_empty_o predicted exactly in %0d (%0d ",
                              "high), high while empty_o low in %0d, high with a partial word ",
                              "and no usable input in %0d"}, pwrm.n_cycles, pwrm.n_tail_ones,
                               pwrm.n_all_rule, pwrm.n_all_rule_off, pwrm.n_tail_prev, pwrm.n_off,
                               pwrm.n_exact, pwrm.n_exact_high, pwrm.n_pwr_only, pwrm.n_partial));
    $display("coverage: %0d of %0d grant pairs (previous input, input) hit", cov.pairs_hit(),
             NS * NS);
    $display("TEST PASSED");
    $finish;
  end
endmodule
