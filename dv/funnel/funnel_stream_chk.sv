// funnel_stream_chk: decoder and scoreboard of the funnel output stream, written from the
// trace stream specification ("Funnel stream", "Packets") and the funnel page ("Formatter").
// Bytes enter in stream order (byte 0 of each output word first) through put_byte(); the
// testbench reports, in input order, each packet's first word taken (note_pkt_accept) and
// each flush marker taken (note_marker). Rules checked, each failure ends the test with
// TEST FAILED and the cycle, the byte position, expected and got:
//   - the stream starts with a sync frame (eight 0xFF at a word boundary); the byte after a
//     sync frame is a source ID of the configuration;
//   - an ID byte is followed by a packet of that source; after a packet comes a packet of the
//     same source (no second ID byte while the chunk is open) or a chunk-boundary byte;
//   - sync-frame spacing counts ID, packet and sync-frame bytes, not padding: a sync frame
//     starts at least the effective period (FUN_SYNC_PERIOD, at least 64) after the
//     previous one started, and every packet whose first word was taken at the input when
//     the period had already left on out since the last sync frame started is preceded by
//     a new sync frame. Bytes that left on out are a lower bound of the bytes the formatter
//     had appended when that packet reached it, so no slack is needed (+sync_slack=N adds
//     N bytes); after FUN_CTRL.EN rises (note_enable) a sync frame, not held to that
//     spacing, precedes the first packet taken since;
//   - padding (0x00) fills the rest of a word, never a whole word, and only where a flush
//     marker reached the formatter or before a sync frame; a marker closes the chunk, so the
//     next packet starts with an ID byte;
//   - each packet equals the oldest packet its source sent that has not yet been seen (no
//     byte lost, duplicated or reordered within a source).
class funnel_stream_chk;
  localparam int unsigned MAX_SRC = 9;  // funnel inputs in the largest configuration
  localparam int unsigned SYNC_LEN = 8;  // sync frame bytes
  localparam int unsigned MIN_PERIOD = 64;  // FUN_SYNC_PERIOD below this acts as 64
  localparam int unsigned MAX_LEN = 32;  // payload bytes
  localparam byte unsigned PAD = 8'h00;
  localparam byte unsigned SYNC_BYTE = 8'hFF;
  localparam byte unsigned ID_BASE = 8'hF0;
  localparam int unsigned PAD_AT_FLUSH = 256;  // flag in ev_pad_q entries

  typedef enum int {
    ST_START,      // stream start: sync frame expected
    ST_SYNC,       // inside a sync frame
    ST_NEED_ID,    // word start, no chunk open: ID byte (or sync frame, not right after one)
    ST_AFTER_ID,   // after an ID byte: packet header of that source
    ST_BOUNDARY,   // after a packet, chunk open: header of the same source or boundary byte
    ST_FLUSH_PAD,  // after the packet a marker followed: padding up to the word end
    ST_SYNC_PAD,   // padding not at a marker: up to the word end, then a sync frame
    ST_SYNC_DUE,   // word start after such padding: sync frame
    ST_LEN,        // header byte 0 seen: length byte
    ST_BODY        // timestamp and payload bytes
  } state_e;

  int unsigned  wb;          // bytes per output word
  int unsigned  nc;          // NUM_CORES
  int unsigned  nt;          // NUM_TAPS
  int unsigned  ns;          // funnel inputs
  int unsigned  sync_slack;  // bytes a sync frame may come after its due point
  int unsigned  period;      // effective sync period in bytes

  funnel_pkt    exp_q[MAX_SRC][$];  // packets sent and not yet seen, per input
  longint       rx_bytes[MAX_SRC];  // packet bytes seen per input
  longint       rx_pkts[MAX_SRC];   // packets seen per input

  state_e       st;
  longint       pos;           // stream byte index since the start
  longint       np_pos;        // stream bytes other than padding since the start
  longint       last_sync_np;  // np_pos at the start of the last sync frame
  int unsigned  cnt;           // bytes left in the sync frame or packet body
  int           cur;           // input of the current chunk, -1 after a sync frame
  bit           after_sync;    // ST_NEED_ID entered at the end of a sync frame
  byte unsigned pkt[$];        // bytes of the packet being parsed
  longint       acc_np[$];     // np_pos on out when each packet's first word was taken
  longint       n_acc_pkts;    // packets whose first word was taken, all inputs
  longint       n_out_pkts;    // packets decoded, all inputs
  longint       mk_point[$];   // n_acc_pkts when each pending flush marker was taken
  bit           en_sync_due;   // FUN_CTRL.EN rose and no sync frame has started since
  longint       en_pkts;       // n_acc_pkts at that rise
  longint       n_started;     // packets whose header byte was decoded
  longint       cycle;         // cycle of the word being decoded, for messages
  int unsigned  pad_run;       // padding bytes of the current run
  bit           pad_flush;     // the current padding run is at a flush marker
  longint       n_sync;        // sync frames seen
  longint       n_pad;         // padding bytes seen
  longint       n_id;          // ID bytes seen
  longint       n_flush_pts;   // marker points reached in the stream
  longint       n_cont;        // packets that continued a chunk without an ID byte
  longint       max_late;      // largest (accept point - period) of a packet after a sync
  longint       id_bytes[MAX_SRC];  // ID bytes per input
  bit           trace;         // print every chunk boundary (+chk_trace)
  // Events for coverage, drained by the testbench after each word.
  int unsigned  ev_sync_q[$];   // per sync frame: padding bytes just before it
  int unsigned  ev_pad_q[$];    // per padding run: length, plus PAD_AT_FLUSH at a marker
  int unsigned  ev_chunk_q[$];  // per closed chunk: its packets
  int unsigned  chunk_npkts;    // packets of the open chunk
  int unsigned  last_pad_len;  // length of the padding run just before, for ev_sync_pad
  bit           was_pad;       // the byte being decoded is padding

  function new(int unsigned wb_i, int unsigned nc_i, int unsigned nt_i);
    wb = wb_i;
    nc = nc_i;
    nt = nt_i;
    ns = nc + nt + 1;
    sync_slack = 0;
    void'($value$plusargs("sync_slack=%d", sync_slack));
    period = 1024;
    trace = $test$plusargs("chk_trace");
    reset();
  endfunction

  // Stream restart (reset of the funnel): packets in flight are lost with the FIFOs.
  function void reset();
    st = ST_START;
    pos = 0;
    np_pos = 0;
    last_sync_np = 0;
    cur = -1;
    after_sync = 0;
    pkt.delete();
    acc_np.delete();
    mk_point.delete();
    n_acc_pkts = 0;
    n_out_pkts = 0;
    en_sync_due = 0;
    en_pkts = 0;
    n_started = 0;
    for (int k = 0; k < MAX_SRC; k++) begin
      exp_q[k].delete();
      rx_bytes[k] = 0;
      rx_pkts[k] = 0;
      id_bytes[k] = 0;
    end
    n_sync = 0;
    n_pad = 0;
    n_id = 0;
    n_flush_pts = 0;
    n_cont = 0;
    max_late = -longint'(period);
    pad_run = 0;
    pad_flush = 0;
    last_pad_len = 0;
    clear_events();
  endfunction

  function void clear_events();
    ev_sync_q.delete();
    ev_pad_q.delete();
    ev_chunk_q.delete();
    chunk_npkts = 0;
  endfunction

  function void close_chunk();
    if (chunk_npkts != 0) ev_chunk_q.push_back(chunk_npkts);
    chunk_npkts = 0;
  endfunction

  function void set_period(int unsigned p);
    period = (p < MIN_PERIOD) ? MIN_PERIOD : p;
  endfunction

  function void fail(string rule, string msg);
    $display("TEST FAILED: cycle %0d, stream byte %0d: %s (%s)", cycle, pos, msg, rule);
    $fatal(1, "funnel stream check");
  endfunction

  // Funnel input of an ID byte, or -1 when the byte is not the ID of a configured source.
  function int id_to_input(byte unsigned id);
    int s;
    if (id < ID_BASE || id > ID_BASE + 8) return -1;
    s = int'(id - ID_BASE);
    if (s < 4) return (s < int'(nc)) ? s : -1;
    if (s < 8) return (s - 4 < int'(nt)) ? int'(nc) + s - 4 : -1;
    return int'(nc + nt);
  endfunction

  function byte unsigned input_to_id(int k);
    if (k < int'(nc)) return byte'(ID_BASE + k);
    if (k < int'(nc + nt)) return byte'(ID_BASE + 4 + k - int'(nc));
    return byte'(ID_BASE + 8);
  endfunction

  function void push_exp(int k, funnel_pkt p);
    exp_q[k].push_back(p);
  endfunction

  function bit is_header(byte unsigned b);
    return (b[7:4] >= 1) && (b[7:4] <= 9) && !b[3] && (b[2:0] <= 6);
  endfunction

  // The first word of a packet was taken at the input. Called between output words.
  function void note_pkt_accept();
    acc_np.push_back(np_pos);
    n_acc_pkts++;
  endfunction

  // A flush marker was taken at the input, after n_acc_pkts packets. The formatter pads
  // the word that holds the end of the last of them and closes the chunk. Called between
  // output words, so when that packet has already been decoded the stream stands right
  // after it, at a word boundary, or after padding that a sync frame needed.
  function void note_marker();
    if (n_acc_pkts == n_out_pkts) begin
      if (st == ST_BOUNDARY) begin
        if (pos % wb != 0) fail("checker", "marker point inside a word between output words");
        st = ST_NEED_ID;
        after_sync = 0;
      end
      n_flush_pts++;
    end else begin
      mk_point.push_back(n_acc_pkts);
    end
  endfunction

  // FUN_CTRL.EN rose (Funnel, Formatter, Sync frames: at enable the next packet start waits
  // for a sync frame). Called before any word is taken under the new enable; the frame is
  // not held to the spacing from the previous one.
  function void note_enable();
    en_sync_due = 1;
    en_pkts = n_acc_pkts;
  endfunction

  function void start_packet(byte unsigned b);
    longint ap;
    if (acc_np.size() == 0) fail("checker", "packet on out with no first word taken");
    if (en_sync_due && n_started >= en_pkts) begin
      fail("Funnel, Formatter, Sync frames: at enable the next packet start waits", $sformatf(
           "packet of input %0d taken after FUN_CTRL.EN rose, with no sync frame before it", cur));
    end
    n_started++;
    ap = acc_np.pop_front() - last_sync_np;  // negative: taken before the last sync frame
    if (ap >= longint'(period) + longint'(sync_slack)) begin
      fail("Trace stream, Sync frames: one at the first chunk boundary after the period", $sformatf(
           {
             "packet of input %0d at +%0d (counted bytes since the last sync frame) was ",
             "taken when %0d counted bytes since that sync frame had left on out, period %0d"
           },
           cur,
           np_pos - last_sync_np,
           ap,
           period
           ));
    end
    if (ap - longint'(period) > max_late) max_late = ap - longint'(period);
    if (!is_header(b)) begin
      fail("Trace stream, Packets: header byte 0 is {type 1..9, 0, tsn 0..6}", $sformatf(
           "input %0d: expected a packet header, got %02h", cur, b));
    end
    if (trace) begin
      $display("chk: cycle %0d byte %0d (+%0d) packet of input %0d", cycle, pos,
               np_pos - last_sync_np, cur);
    end
    chunk_npkts++;
    pkt.delete();
    pkt.push_back(b);
    st = ST_LEN;
  endfunction

  function void end_packet();
    funnel_pkt e;
    bit        at_marker = 0;
    if (exp_q[cur].size() == 0) begin
      fail(
        "within a source no byte is duplicated", $sformatf(
        "input %0d: packet %s on the output, but no packet of it is outstanding", cur, sprint_q(pkt)
        ));
    end
    e = exp_q[cur].pop_front();
    if (e.b != pkt) begin
      fail("within a source packets leave whole and in order", $sformatf(
           "input %0d packet %0d: expected %s, got %s", cur, e.seq, e.sprint(), sprint_q(pkt)));
    end
    rx_bytes[cur] += pkt.size();
    rx_pkts[cur]++;
    n_out_pkts++;
    while (mk_point.size() != 0 && mk_point[0] == n_out_pkts) begin
      void'(mk_point.pop_front());
      at_marker = 1;
    end
    if (at_marker) begin
      n_flush_pts++;
      if ((pos + 1) % wb != 0) begin
        st = ST_FLUSH_PAD;
      end else begin
        st = ST_NEED_ID;
        after_sync = 0;
      end
    end else begin
      st = ST_BOUNDARY;
    end
  endfunction

  function string sprint_q(byte unsigned q[$]);
    string s = "";
    foreach (q[i]) s = {s, $sformatf("%02h", q[i])};
    return s;
  endfunction

  function void check_sync_start();
    if (pos % wb != 0) begin
      fail("Trace stream, Sync frames: a sync frame starts at a word boundary", $sformatf(
           "0xFF at byte %0d of a word", pos % wb));
    end
    if (!en_sync_due && np_pos - last_sync_np < longint'(period)) begin
      fail("Funnel, Sync frames: inserted once the period has been appended", $sformatf(
           "sync frame %0d counted bytes after the previous one started, period %0d",
           np_pos - last_sync_np,
           period
           ));
    end
    if (trace) $display("chk: cycle %0d byte %0d sync frame", cycle, pos);
    last_sync_np = np_pos;
    en_sync_due = 0;
    cnt = SYNC_LEN - 1;
    n_sync++;
    ev_sync_q.push_back(last_pad_len);
    last_pad_len = 0;
    close_chunk();
    st = ST_SYNC;
  endfunction

  function void take_id(byte unsigned b);
    int k = id_to_input(b);
    if (k < 0) begin
      fail("Trace stream, Funnel stream: chunk-boundary byte", $sformatf(
           "byte %02h is no ID of this configuration, no padding and no sync frame", b));
    end
    if (trace) begin
      $display("chk: cycle %0d byte %0d (+%0d) ID %02h", cycle, pos, np_pos - last_sync_np, b);
    end
    last_pad_len = 0;
    close_chunk();
    cur = k;
    n_id++;
    id_bytes[k]++;
    st = ST_AFTER_ID;
  endfunction

  // One padding byte; at the word end the run is complete.
  function void take_pad(state_e next_at_word_end);
    was_pad = 1;
    pad_run++;
    n_pad++;
    if ((pos + 1) % wb == 0) begin
      if (trace) begin
        $display("chk: cycle %0d byte %0d padding of %0d bytes (%0s)", cycle, pos, pad_run,
                 pad_flush ? "flush" : "sync frame");
      end
      ev_pad_q.push_back(pad_run + (pad_flush ? PAD_AT_FLUSH : 0));
      last_pad_len = pad_run;
      pad_run = 0;
      st = next_at_word_end;
      after_sync = 0;
    end
  endfunction

  function void put_byte(byte unsigned b);
    was_pad = 0;
    case (st)
      ST_START: begin
        if (b != SYNC_BYTE) begin
          fail("Registers, FUN_CTRL: enabling starts the stream with a sync frame", $sformatf(
               "expected FF, got %02h", b));
        end
        last_sync_np = np_pos - longint'(period);  // the first frame has no spacing rule
        check_sync_start();
      end
      ST_SYNC: begin
        if (b != SYNC_BYTE) begin
          fail("Trace stream, Sync frames: eight 0xFF bytes", $sformatf(
               "sync frame byte %0d: expected FF, got %02h", SYNC_LEN - cnt, b));
        end
        cnt--;
        if (cnt == 0) begin
          st = ST_NEED_ID;
          after_sync = 1;
          cur = -1;
        end
      end
      ST_NEED_ID: begin
        if (b == SYNC_BYTE && after_sync) begin
          fail("Trace stream, Sync frames: the byte after a sync frame is a source ID", "got FF");
        end
        if (b == SYNC_BYTE) check_sync_start();
        else if (b == PAD) begin
          fail("Funnel, Formatter: padding rounds the count up to a word", $sformatf(
               "a whole word of padding (chunk of input %0d closed)", cur));
        end else take_id(b);
      end
      ST_AFTER_ID: start_packet(b);
      ST_BOUNDARY: begin
        if (b == SYNC_BYTE) check_sync_start();
        else if (b == PAD) begin
          if (pos % wb == 0) begin
            fail("Funnel, Formatter: padding rounds the count up to a word",
                 "a whole word of padding after a packet");
          end
          pad_flush = 0;
          st = ST_SYNC_PAD;
          take_pad(ST_SYNC_DUE);
        end else if (b >= ID_BASE) begin
          if (id_to_input(b) == cur) begin
            fail("Trace stream, Funnel stream: a chunk continues without a new ID byte", $sformatf(
                 "second ID byte %02h for the open chunk of input %0d", b, cur));
          end
          take_id(b);
        end else begin
          n_cont++;
          start_packet(b);
        end
      end
      ST_FLUSH_PAD, ST_SYNC_PAD: begin
        if (b != PAD) begin
          fail("Trace stream, Funnel stream: FUN_PAD fills the rest of a word", $sformatf(
               "%0s padding interrupted by %02h at byte %0d of the word",
               (st == ST_FLUSH_PAD) ? "flush" : "sync-frame", b, pos % wb));
        end
        pad_flush = (st == ST_FLUSH_PAD);
        take_pad((st == ST_FLUSH_PAD) ? ST_NEED_ID : ST_SYNC_DUE);
      end
      ST_SYNC_DUE: begin
        if (b != SYNC_BYTE) begin
          fail("Trace stream, Funnel stream: padding only at flush or before a sync frame",
               $sformatf("padding after input %0d with no flush marker, then %02h", cur, b));
        end
        check_sync_start();
      end
      ST_LEN: begin
        pkt.push_back(b);
        if (b > MAX_LEN) begin
          fail("Trace stream, Packets: payload length 0..32",
               $sformatf("input %0d: length byte %02h", cur, b));
        end
        cnt = int'(pkt[0][2:0]) + int'(b);
        if (cnt == 0) end_packet();
        else st = ST_BODY;
      end
      ST_BODY: begin
        pkt.push_back(b);
        cnt--;
        if (cnt == 0) end_packet();
      end
      default: fail("checker", "bad state");
    endcase
    if (!was_pad) np_pos++;
    pos++;
  endfunction

  // Packets sent by input k and not yet seen.
  function longint pending_pkts(int k);
    return exp_q[k].size();
  endfunction
endclass
