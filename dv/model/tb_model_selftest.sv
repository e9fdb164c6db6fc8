// tb_model_selftest: self-consistency test of the instruction-path reference model, with no
// RTL. A random retirement stream (ite_stim) feeds model A; a behavioural packer turns A's
// expected items into messages (random closes, REPEAT and SEQ_REPEAT folding of doc/stream.rst,
// Repeat folding, written here from the rules, flushes with and without
// SYNC, emulated overflows that drop items and restart at a later instruction). Model B, fed
// the same inputs, checks every message with check_msg; pc_decoder rebuilds the pc sequence
// from the messages and it must equal the driven retired pcs (segment-wise around
// OVERFLOW); every message also goes through pktz_model to words and back (a flush-only
// message to a marker word alone, leaving the packet timestamp reference unchanged).
// Plusargs: +SEED=n (default 1), +CYCLES=n (default 200000), +CORRUPT=n (flip a bit of
// message n: the test must then fail; a check of the checker), +FILT (random instruction
// filters of doc/filter.rst for both models, a program near one 4 GB window with a loop at
// its entry holding the start and stop points; the driven pcs are the traced ones, and an
// emulated overflow restarts at a traced instruction).
module tb_model_selftest #(
  parameter int unsigned NUM_CORES       = 4,
  parameter int unsigned RETIRE_WIDTH    = 2,
  parameter int unsigned NUM_TAPS        = 4,
  parameter int unsigned MAX_OUTSTANDING = 16,
  parameter int unsigned DICT_ENTRIES    = 16,
  parameter int unsigned FUNNEL_W        = 64,
  parameter int unsigned SINK_BYTES      = 32768,
  parameter int unsigned HIST_BINS       = 16,
  parameter int unsigned TP_MAX_W        = 16,     // release 2 (unused here)
  parameter int unsigned DTRACE          = 1,      // release 2 (unused here)
  parameter int unsigned TS_LINK         = 1,      // release 2 (unused here)
  parameter int unsigned AUTH            = 1       // release 2 (unused here)
);
  import idl_pkg::*;
  import idl_model_pkg::*;
  import ite_tb_pkg::*;

  ite_model        ma;
  ite_model        mb;
  pc_decoder       dec;
  pktz_model       pz;
  ite_stim         stim;
  longint unsigned drv[$];
  mdl_msg_t        cur;
  bit              cur_open;
  int              run_p;      // open run {run_p, run_cnt} of the open message (0: none)
  int              run_cnt;
  bit [7:0]        rhist[$];   // repeat history of the open message, most recent last
  longint          cyc;
  int              n_msgs;
  int              n_ovf;
  int              n_flush;
  int              corrupt_at;
  bit [TS_W-1:0]   ts_now;     // timestamp of the current cycle
  bit              ovf_open;   // an emulated OVERFLOW waits for its SYNC_START
  bit [TS_W-1:0]   ts_of[$];   // timestamp of cycle c + 1 at index c
  bit              pkt_seen;   // a packet was built since reset
  bit [TS_W-1:0]   pkt_ts;     // and the timestamp of the last one
  int              n_marker_only;
  int              n_idle_flush;
  int              n_marker_far;  // flush-only messages whose ts differs above byte 0

  function automatic void fail(string s);
    $display("TEST FAILED: %s", s);
    $fatal(1);
  endfunction

  // Message -> words through pktz_model, and back. A flush-only message (flush set, no
  // payload) is a flush marker and nothing else (doc/pktz.rst, Packet building): one marker
  // word, no packet, and the timestamp reference stays that of the last packet. The tsn of
  // every packet is checked against the bench's own reference (all six bytes for the first
  // packet and for PKT_SYNC, otherwise the bytes up to the highest one that differs).
  function automatic void deliver(mdl_msg_t m);
    pktz_model::word_t w[$];
    mdl_msg_t back;
    bit [7:0] flat[$];
    int n;
    int tsn;
    int nw;
    n_msgs++;
    // +CORRUPT=n flips bit 0 of byte 1 of the n-th message: the checker must catch it
    if (corrupt_at == n_msgs && m.nbytes > 1) m.payload[1] ^= 8'h01;
    if (!mb.check_msg(m, cyc)) fail({"model B: ", mb.err, "\n", mb.dump()});
    dec.put(m);
    if (dec.n_err > 0) fail({"decoder: ", dec.err});
    pz.msg_to_words(m, w);
    nw = w.size() - (m.flush ? 1 : 0);
    if (m.flush && (w.size() == 0 || !w[w.size()-1].marker || !w[w.size()-1].eop ||
                    w[w.size()-1].nbytes != 0))
      fail("flush message not followed by a marker word");
    foreach (w[i]) begin
      if (i >= nw) continue;
      if (w[i].marker) fail("marker word inside a packet");
      for (int b = 0; b < w[i].nbytes; b++) flat.push_back(w[i].data[8*b+:8]);
      if (w[i].eop != (i == nw - 1)) fail("word eop misplaced");
    end
    if (!pktz_model::has_packet(m)) begin
      n_marker_only++;
      if (nw != 0) fail("flush-only message gave packet words");
      return;
    end
    if (nw == 0) fail("message with a packet gave no packet words");
    tsn = (!pkt_seen || m.mtype == PKT_SYNC) ? TS_BYTES : pktz_model::tsn_of(m.ts, pkt_ts);
    if (flat.size() < 2 || int'(flat[0][2:0]) != tsn)
      fail($sformatf("packet header tsn %0d, expected %0d", flat[0][2:0], tsn));
    pkt_seen = 1;
    pkt_ts = m.ts;
    if (!pz.from_packet(flat, 0, back, n)) fail({"packet parse: ", pz.err});
    if (n != flat.size() || back.mtype != m.mtype || back.nbytes != m.nbytes ||
        back.ts != m.ts || back.payload != m.payload)
      fail("packet round trip differs");
  endfunction

  function automatic void put_bytes(bit [7:0] b[$], bit [TS_W-1:0] ts);
    if (cur_open && cur.nbytes + b.size() > MSG_BYTES) close_msg(0);
    if (!cur_open) begin
      cur = '{mtype: PKT_INST, default: 0};
      cur.ts = ts;
      cur_open = 1;
    end
    foreach (b[i]) cur.payload[cur.nbytes+i] = b[i];
    cur.nbytes += b.size();
  endfunction

  // Bytes of the open run as written now.
  function automatic int run_bytes(int p, int c);
    if (p == 0) return 0;
    if (p == 1) return (c <= int'(IREC_REPEAT_SHORT_MAX)) ? 1 : 2;
    return (c >= 2) ? 2 : 1;
  endfunction

  // Write the open run: REPEAT for period 1, SEQ_REPEAT (1111_ppcc, pp = period - 2) for 2 to
  // 4 from a count of 2, else the one HIT it stands for (room for it was kept).
  function automatic void close_run();
    bit [12:0] f;
    f = 13'(run_cnt - 1);
    if (run_p == 1 && run_cnt <= int'(IREC_REPEAT_SHORT_MAX)) begin
      cur.payload[cur.nbytes] = {3'b010, f[4:0]};
      cur.nbytes += 1;
    end else if (run_p == 1) begin
      cur.payload[cur.nbytes] = {3'b011, f[12:8]};
      cur.payload[cur.nbytes+1] = f[7:0];
      cur.nbytes += 2;
    end else if (run_p > 1 && run_cnt >= 2) begin
      cur.payload[cur.nbytes] = {4'b1111, 2'(run_p - 2), f[9:8]};
      cur.payload[cur.nbytes+1] = f[7:0];
      cur.nbytes += 2;
    end else if (run_p > 1) begin
      cur.payload[cur.nbytes] = rhist[rhist.size()-1];
      cur.nbytes += 1;
    end
    run_p = 0;
    run_cnt = 0;
  endfunction

  function automatic void close_msg(bit flush);
    close_run();
    rhist.delete();
    if (!cur_open && !flush) return;
    if (!cur_open) begin
      // a marker-only message takes the timestamp of its flush
      cur = '{mtype: PKT_INST, default: 0};
      cur.ts = ts_now;
    end
    cur.flush = flush;
    cur_open = 0;
    deliver(cur);
  endfunction

  // Pack every item model A has produced so far.
  function automatic void pack();
    while (ma.exp_q.size() > 0) begin
      mdl_item_t it;
      it = ma.exp_q.pop_front();
      if (it.kind == IT_SYNC_START || it.kind == IT_SYNC_END) begin
        mdl_msg_t m;
        close_msg(0);
        m = '{mtype: PKT_SYNC, default: 0};
        m.nbytes = ISYNC_BYTES;
        m.payload[0] = {5'b0, it.kind == IT_SYNC_END, it.priv};
        for (int i = 0; i < 8; i++) m.payload[1+i] = it.pc[8*i+:8];
        m.ts = it.ts;
        deliver(m);
        if (it.kind == IT_SYNC_START) ovf_open = 0;
      end else if (it.rkind == RK_HIT && run_p > 0 && it.bytes[0] == rhist[rhist.size()-run_p])
      begin
        // joins the run, unless its growth does not fit: then it opens the next message
        if (cur.nbytes + run_bytes(run_p, run_cnt + 1) > MSG_BYTES) begin
          close_msg(0);
          put_bytes('{it.bytes[0]}, it.ts);
        end else begin
          run_cnt++;
          if (run_cnt == ((run_p == 1) ? int'(IREC_REPEAT_LONG_MAX) : 1024)) close_run();
        end
        rhist.push_back(it.bytes[0]);
      end else begin
        bit [7:0] b[$];
        int q;
        // the record goes behind the written run; a HIT counts one byte
        if (cur_open && cur.nbytes + run_bytes(
            run_p, run_cnt
          ) + ((it.rkind == RK_HIT) ? 1 : int'(it.len)) > MSG_BYTES)
          close_msg(0);
        close_run();
        q = 0;
        if (it.rkind == RK_HIT)
          for (int i = 1; i <= 4 && q == 0; i++)
          if (rhist.size() >= i && rhist[rhist.size()-i] == it.bytes[0]) q = i;
        if (q > 0) begin
          run_p = q;
          run_cnt = 1;
        end else begin
          for (int i = 0; i < int'(it.len); i++) b.push_back(it.bytes[i]);
          put_bytes(b, it.ts);
        end
        if (it.rkind == RK_HIT) rhist.push_back(it.bytes[0]);
        else rhist.delete();
      end
      if (rhist.size() > 4) void'(rhist.pop_front());
      if ($urandom_range(99) < 3) close_msg(0);
    end
  endfunction

  // Emulated overflow: drop some pending items, send OVERFLOW, restart at a later slot.
  function automatic void overflow();
    int drop;
    int k;
    mdl_msg_t m;
    // the encoder writes the SYNC_START that follows an OVERFLOW before it can overflow again
    if (ovf_open || ma.exp_q.size() < 4) return;
    drop = $urandom_range(ma.exp_q.size() - 2, 1);
    // only records are counted as dropped; SYNCs in the window are lost too
    k = ma.exp_q[drop].hpos;
    begin
      int n;
      longint r_cyc;
      n = 0;
      // the restart slot is a retired instruction in a later cycle than every dropped event
      // and than the retired instruction before it (the encoder writes the OVERFLOW in a
      // cycle after the one that processes that instruction and no later than the restart
      // slot's entry)
      forever begin
        longint last_cyc;
        while (k < ma.hist.size() && (ma.hist[k].kind != ite_model::H_SLOT ||
               ma.hist[k].itype == ITYPE_EXC || ma.hist[k].itype == ITYPE_INT ||
               !ma.hist[k].trc))
        k++;
        if (k >= ma.hist.size()) return;
        last_cyc = -1;
        foreach (ma.exp_q[i])
        if (ma.exp_q[i].kind == IT_REC && ma.exp_q[i].hpos < k) last_cyc = ma.exp_q[i].cycle;
        r_cyc = -1;
        for (int j = k - 1; j >= 0; j--)
        if (ma.hist[j].kind == ite_model::H_SLOT && ma.hist[j].itype != ITYPE_EXC &&
              ma.hist[j].itype != ITYPE_INT) begin
          r_cyc = ma.hist[j].cycle;
          break;
        end
        if (last_cyc < ma.hist[k].cycle && r_cyc < ma.hist[k].cycle) break;
        k++;
      end
      // the OVERFLOW entry's cycle: the second after the retired instruction before k
      if (r_cyc + 2 > cyc) return;
      // every event completed before the restart slot is dropped
      foreach (ma.exp_q[i])
      if (ma.exp_q[i].kind == IT_REC && !ma.exp_q[i].no_drop && ma.exp_q[i].hpos < k) n++;
      if (n == 0) return;
      // a unique (pc, ts) so that model B finds the same slot
      for (int j = 0; j < k; j++)
      if (ma.hist[j].kind == ite_model::H_SLOT && ma.hist[j].pc == ma.hist[k].pc &&
            ma.hist[j].ts == ma.hist[k].ts)
        return;
      close_msg(0);
      ma.restart_at(k);
      m = '{mtype: PKT_OVERFLOW, default: 0};
      m.nbytes = OVF_BYTES;
      m.payload[0] = 8'(n);
      m.payload[1] = 8'(n >> 8);
      // its timestamp: the retirement cycle of the slots its entry is written ahead of
      // (doc/stream.rst, Timestamps), the cycle before the entry's
      if (r_cyc >= 0) begin
        int ri;
        ri = int'(r_cyc);
        m.ts = ts_of[ri];
      end else begin
        m.ts = ma.hist[k].ts;
      end
      deliver(m);
      ovf_open = 1;
      n_ovf++;
    end
  endfunction

  // One core cycle: the slots (none when quiet) and the timestamp, to both models.
  function automatic void step(bit quiet);
    mdl_slot_t slots[$];
    cyc++;
    stim.next_cycle(quiet, slots);
    if ($urandom_range(3) != 0) ts_now++;
    ts_of.push_back(ts_now);
    ma.push_cycle(slots, ts_now, cyc);
    mb.push_cycle(slots, ts_now, cyc);
    foreach (slots[i])
    if (slots[i].valid && slots[i].itype != ITYPE_EXC && slots[i].itype != ITYPE_INT && ma.trc_q[i])
      drv.push_back(slots[i].pc);
  endfunction

  // Everything out, then 1 to 700 quiet cycles (so the timestamp often carries into byte 1
  // or above), then a flush without SYNC with nothing open: a flush-only message whose
  // timestamp differs from the last packet's. The packet after it must count its tsn
  // against the last packet, not against the marker.
  function automatic void idle_flush();
    int n;
    pack();
    close_msg(0);
    n = $urandom_range(700, 1);
    for (int i = 0; i < n; i++) step(1);
    ma.flush(0);
    mb.flush(0);
    pack();
    if (!cur_open && pkt_seen && pktz_model::tsn_of(ts_now, pkt_ts) > 1) n_marker_far++;
    close_msg(1);
    n_flush++;
    n_idle_flush++;
  endfunction

  initial begin
    int unsigned seed;
    longint ncyc;
    string r;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", ncyc)) ncyc = 200000;
    if (!$value$plusargs("CORRUPT=%d", corrupt_at)) corrupt_at = -1;
    process::self().srandom(seed);
    ma = new(RETIRE_WIDTH, DICT_ENTRIES, 200);
    mb = new(RETIRE_WIDTH, DICT_ENTRIES, 200);
    ma.set_idle_close(0);
    mb.set_idle_close(0);
    dec = new(DICT_ENTRIES);
    pz = new(FUNNEL_W);
    pkt_seen = 0;
    n_marker_only = 0;
    stim = new(RETIRE_WIDTH, 64'h0000_0000_8000_0000);
    ts_now = 48'h0000_00ff_fff0;
    n_idle_flush = 0;
    n_marker_far = 0;
    if ($test$plusargs("FILT")) begin
      bit [PC_W-1:0] lo[4];
      bit [PC_W-1:0] hi[4];
      bit [31:0] fc;
      bit [1:0] ssc;
      bit [PC_W-1:0] e;
      e = 64'h0000_0000_8000_0000;
      stim.p_far = 0;
      stim.p_new_tgt = 20;
      stim.p_trap = 20;
      stim.def_block(e, 8, ITYPE_BR_T, e, 100, 40);
      for (int r = 0; r < 4; r++) begin
        lo[r] = {32'h0, $urandom()} & ~64'h3;
        hi[r] = lo[r] + (64'(1) << $urandom_range(31, 20));
        if (r == 0) begin
          lo[r] = e;
          hi[r] = e + 64'h1C;
        end
      end
      // range 0, an include range on the loop at the entry, is always enabled, so that the
      // loop is traced whatever the other ranges are
      fc = {16'd0, 4'($urandom()) & 4'hE, 4'($urandom()) | 4'h1, 4'hF, 1'b0,
            ($urandom_range(1) ? 3'b111 : 3'($urandom()) | 3'b001)};
      ssc = 2'($urandom());
      ma.set_filt_static(ssc, e + 64'(4 * $urandom_range(7)), e + 64'(4 * $urandom_range(7)), lo,
                         hi);
      mb.set_filt_static(ssc, ma.f_start, ma.f_stop, lo, hi);
      ma.set_filt_ctrl(fc);
      mb.set_filt_ctrl(fc);
      $display("selftest: filters FILT_CTRL %08h SS_CTRL %0d START %h STOP %h", fc, ssc,
               ma.f_start, ma.f_stop);
    end
    ma.set_enable(1);
    mb.set_enable(1);
    cyc = 0;
    while (cyc < ncyc) begin
      step(0);
      if ($urandom_range(2999) == 0) idle_flush();
      else if ($urandom_range(999) == 0) begin
        bit s;
        s = $urandom_range(1);
        ma.flush(s);
        mb.flush(s);
        pack();
        close_msg(1);
        n_flush++;
      end else if ($urandom_range(1999) == 0) overflow();
      else if ($urandom_range(7) == 0) pack();
    end
    ma.flush(1);
    mb.flush(1);
    pack();
    close_msg(1);
    if (!mb.final_check()) fail({"model B final: ", mb.err});
    r = dec.compare(drv, 1);
    if (r != "") fail(r);
    $display("selftest: %0d cycles, %0d retired, %0d rebuilt in %0d segments,", cyc, drv.size(),
             dec.pcs.size(), dec.seg_start.size());
    $display("selftest: %0d messages, %0d overflows, %0d flushes, %0d REPEAT records", n_msgs,
             n_ovf, n_flush, mb.n_repeat_recs);
    $display("selftest: %0d flush-only messages (marker, no packet), %0d after an idle stretch,",
             n_marker_only, n_idle_flush);
    $display("selftest: %0d of them with a ts that differs from the last packet's above byte 0",
             n_marker_far);
    $display("selftest: %0d TRACE_OFF checked (range %0d stop %0d priv %0d seq %0d), %0d on points",
             mb.n_off_taken, ma.n_off_exp[0], ma.n_off_exp[1], ma.n_off_exp[2], ma.n_off_exp[3],
             ma.n_on_pts);
    if (n_marker_far == 0)
      fail("no flush-only message with a distant ts: the marker rule was not exercised");
    if (dec.seg_start.size() != n_ovf + 1) fail("segment count differs from OVERFLOW count + 1");
    if ($test$plusargs("FILT") && mb.n_off_taken == 0) fail("no TRACE_OFF with the filters");
    $display("TEST PASSED");
    $finish;
  end
endmodule
