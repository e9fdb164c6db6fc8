// funnel_stream_chk: decoder and scoreboard of the funnel output stream, written from
// doc/stream.rst ("Funnel stream", "Packets"). Bytes enter in stream order
// (byte 0 of each output word first) through put_byte(). Rules checked, each failure ends
// the test with TEST FAILED and the cycle, the byte position, expected and got:
//   - the stream starts with a sync frame (eight 0xFF at a word boundary);
//   - the byte after a sync frame is a source ID (0xF0 + s, s a source of the configuration);
//   - an ID byte is followed by a packet of that source; after a packet comes a packet of the
//     same source or a chunk-boundary byte (ID, 0x00 padding, sync frame);
//   - 0x00 padding only at a chunk boundary and only up to the end of its word; after it
//     an ID byte or a sync frame;
//   - sync frames start at a word boundary, at least the effective period (FUN_SYNC_PERIOD,
//     values below 64 act as 64) after the previous one started;
//   - a chunk whose first word was taken at the input when the period had already been
//     written on out (plus sync_slack bytes for the grant decision) is preceded by a sync
//     frame: "written" is read as "left on out", the latest count the funnel may use, so
//     sink backpressure and bytes in flight in the funnel do not count against it. The
//     testbench passes, in input order, the out byte count at each packet's first word
//     (note_pkt_accept); sync_slack is two words (+sync_slack=N overrides it);
//   - each packet equals the oldest packet its source sent and that has not yet been seen
//     (no byte lost, duplicated or reordered within a source);
//   - after a flush whose marker directly followed a packet at the input, the rest of the
//     word after that packet is padding.
class funnel_stream_chk;
  localparam int unsigned MAX_SRC = 9;  // funnel inputs in the largest configuration
  localparam int unsigned SYNC_LEN = 8;  // sync frame bytes
  localparam int unsigned MIN_PERIOD = 64;  // FUN_SYNC_PERIOD below this acts as 64
  localparam byte unsigned PAD = 8'h00;
  localparam byte unsigned SYNC_BYTE = 8'hFF;
  localparam byte unsigned ID_BASE = 8'hF0;

  typedef enum int {
    ST_START,     // stream start: sync frame expected
    ST_SYNC,      // inside a sync frame
    ST_NEED_ID,   // after a sync frame or padding: ID byte (or sync frame after padding)
    ST_AFTER_ID,  // after an ID byte: packet header of that source
    ST_BOUNDARY,  // after a packet: header of the same source or a chunk-boundary byte
    ST_PAD,       // inside padding, up to the word end
    ST_LEN,       // header byte 0 seen: length byte
    ST_BODY       // timestamp and payload bytes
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
  longint       pad_point[MAX_SRC]; // rx_bytes after which the word must be padded, or -1

  state_e       st;
  longint       pos;           // stream byte index since the start
  longint       last_sync;     // byte index of the start of the last sync frame
  int unsigned  cnt;           // bytes left in the sync frame or packet body
  int           cur;           // input of the current chunk, -1 after a sync frame
  byte unsigned pkt[$];        // bytes of the packet being parsed
  longint       acc_pos[$];    // out byte count when each packet's first word was taken
  bit           want_pad;      // flush: rest of this word must be padding
  longint       cycle;         // cycle of the word being decoded, for messages
  longint       n_sync;        // sync frames seen
  longint       n_pad;         // padding bytes seen
  longint       n_id;          // ID bytes seen
  longint       n_flush_pad;   // flush padding checks made
  longint       max_late;      // largest chunk start past the period since a sync frame
  longint       id_bytes[MAX_SRC];  // ID bytes per input
  bit           trace;         // print every chunk boundary (+chk_trace)

  function new(int unsigned wb_i, int unsigned nc_i, int unsigned nt_i);
    wb = wb_i;
    nc = nc_i;
    nt = nt_i;
    ns = nc + nt + 1;
    sync_slack = 2 * wb;
    void'($value$plusargs("sync_slack=%d", sync_slack));
    period = 1024;
    trace = $test$plusargs("chk_trace");
    reset();
  endfunction

  // Stream restart (reset of the funnel): packets in flight are lost with the FIFOs.
  function void reset();
    st = ST_START;
    pos = 0;
    last_sync = 0;
    cur = -1;
    want_pad = 0;
    pkt.delete();
    acc_pos.delete();
    for (int k = 0; k < MAX_SRC; k++) begin
      exp_q[k].delete();
      rx_bytes[k] = 0;
      rx_pkts[k] = 0;
      pad_point[k] = -1;
      id_bytes[k] = 0;
    end
    n_sync = 0;
    n_pad = 0;
    n_id = 0;
    n_flush_pad = 0;
    max_late = 0;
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

  // A flush marker of input k was taken directly after a packet of k, when input k had
  // sent point packet bytes in all: the word holding its last byte ends in padding.
  function void expect_flush_pad(int k, longint point);
    if (rx_bytes[k] < point) pad_point[k] = point;
  endfunction

  function bit is_header(byte unsigned b);
    return (b[7:4] >= 1) && (b[7:4] <= 9) && !b[3] && (b[2:0] <= 6);
  endfunction

  // The first word of a packet was taken at the input when out had carried out_pos bytes.
  function void note_pkt_accept(longint out_pos);
    acc_pos.push_back(out_pos);
  endfunction

  function void start_packet(byte unsigned b);
    longint ap;
    if (acc_pos.size() == 0) fail("checker", "packet on out with no first word taken");
    ap = acc_pos.pop_front() - last_sync;  // may be negative: taken before the sync frame
    if (st == ST_AFTER_ID) begin
      if (ap >= longint'(period) + longint'(sync_slack)) begin
        fail("stream.rst Sync frames: one at the first chunk boundary after the period", $sformatf(
             {
               "chunk of input %0d at +%0d granted when %0d bytes since the last ",
               "sync frame had left on out, period %0d"
             },
             cur,
             pos - last_sync,
             ap,
             period
             ));
      end
      if (ap - longint'(period) > max_late) max_late = ap - longint'(period);
    end
    if (!is_header(b)) begin
      fail("stream.rst Packets: header byte 0 is {type 1..9, 0, tsn 0..6}", $sformatf(
           "input %0d: expected a packet header, got %02h", cur, b));
    end
    if (trace) begin
      $display("chk: cycle %0d byte %0d (+%0d) packet of input %0d", cycle, pos, pos - last_sync,
               cur);
    end
    pkt.delete();
    pkt.push_back(b);
    st = ST_LEN;
  endfunction

  function void end_packet();
    funnel_pkt e;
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
    if (pad_point[cur] >= 0 && rx_bytes[cur] >= pad_point[cur]) begin
      if (rx_bytes[cur] != pad_point[cur]) begin
        fail("flush", $sformatf("input %0d: flush point %0d inside a packet", cur, pad_point[cur]));
      end
      pad_point[cur] = -1;
      n_flush_pad++;
      if ((pos + 1) % wb != 0) want_pad = 1;
    end
    st = ST_BOUNDARY;
  endfunction

  function string sprint_q(byte unsigned q[$]);
    string s = "";
    foreach (q[i]) s = {s, $sformatf("%02h", q[i])};
    return s;
  endfunction

  function void check_sync_start(byte unsigned b);
    if (pos % wb != 0) begin
      fail("stream.rst Sync frames: a sync frame starts at a word boundary", $sformatf(
           "0xFF at byte %0d of a word", pos % wb));
    end
    if (pos - last_sync < longint'(period)) begin
      fail("stream.rst Sync frames: inserted after SYNC_FRAME_PERIOD bytes", $sformatf(
           "sync frame %0d bytes after the previous one, period %0d", pos - last_sync, period));
    end
    if (trace) $display("chk: cycle %0d byte %0d sync frame", cycle, pos);
    last_sync = pos;
    cnt = SYNC_LEN - 1;
    n_sync++;
    st = ST_SYNC;
  endfunction

  function void take_id(byte unsigned b);
    int k = id_to_input(b);
    if (k < 0) begin
      fail("stream.rst Funnel stream: chunk-boundary byte", $sformatf(
           "byte %02h is no ID of this configuration, no padding and no sync frame", b));
    end
    if (trace) begin
      $display("chk: cycle %0d byte %0d (+%0d) ID %02h", cycle, pos, pos - last_sync, b);
    end
    cur = k;
    n_id++;
    id_bytes[k]++;
    st = ST_AFTER_ID;
  endfunction

  function void put_byte(byte unsigned b);
    if (want_pad) begin
      if (b != PAD) begin
        fail("stream.rst Flush: the funnel pads the current word", $sformatf(
             "after the flushed packet of input %0d expected 00, got %02h", cur, b));
      end
      if ((pos + 1) % wb == 0) want_pad = 0;
    end
    case (st)
      ST_START: begin
        if (b != SYNC_BYTE) begin
          fail("registers.rst FUN_CTRL: enabling starts the stream with a sync frame", $sformatf(
               "expected FF, got %02h", b));
        end
        last_sync = pos - period;  // the first frame has no spacing rule
        check_sync_start(b);
      end
      ST_SYNC: begin
        if (b != SYNC_BYTE) begin
          fail("stream.rst Sync frames: eight 0xFF bytes", $sformatf(
               "sync frame byte %0d: expected FF, got %02h", SYNC_LEN - cnt, b));
        end
        cnt--;
        if (cnt == 0) begin
          st = ST_NEED_ID;
          cur = -1;
        end
      end
      ST_NEED_ID: begin
        if (cur < 0 && b == SYNC_BYTE) begin
          fail("stream.rst Sync frames: the byte after a sync frame is a source ID", "got FF");
        end
        if (b == SYNC_BYTE) check_sync_start(b);
        else if (b == PAD && cur < 0) begin
          fail("stream.rst Sync frames: the byte after a sync frame is a source ID", "got 00");
        end else if (b == PAD) begin
          if (trace) $display("chk: cycle %0d byte %0d padding", cycle, pos);
          n_pad++;
          st = ST_PAD;
          if ((pos + 1) % wb == 0) st = ST_NEED_ID;
        end else take_id(b);
      end
      ST_AFTER_ID: start_packet(b);
      ST_BOUNDARY: begin
        if (b == SYNC_BYTE) check_sync_start(b);
        else if (b == PAD) begin
          if (trace) $display("chk: cycle %0d byte %0d padding", cycle, pos);
          n_pad++;
          st = ((pos + 1) % wb == 0) ? ST_NEED_ID : ST_PAD;
        end else if (b >= ID_BASE) take_id(b);
        else start_packet(b);
      end
      ST_PAD: begin
        if (b != PAD) begin
          fail("stream.rst Funnel stream: FUN_PAD fills the rest of a word",
               $sformatf("padding interrupted by %02h at byte %0d of the word", b, pos % wb));
        end
        n_pad++;
        if ((pos + 1) % wb == 0) st = ST_NEED_ID;
      end
      ST_LEN: begin
        pkt.push_back(b);
        if (b > 32) begin
          fail("stream.rst Packets: payload length 0..32",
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
    pos++;
  endfunction

  // Bytes still expected from input k (sent but not yet seen).
  function longint pending_pkts(int k);
    return exp_q[k].size();
  endfunction
endclass
