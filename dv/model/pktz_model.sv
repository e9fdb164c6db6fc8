// pktz_model: reference model of a packetizer (doc/stream.rst, "Packets", "Word link").
//
// API:
//   new(funnel_w)            word width in bits (32 or 64)
//   reset()                  the source was reset: the next packet carries six ts bytes
//   to_packet(m, pkt)        message -> packet bytes: {type, 0, tsn}, length, tsn timestamp
//                            bytes (least significant first), payload. tsn is the number of
//                            low-order ts bytes that differ from the previous packet of this
//                            source; PKT_SYNC and the first packet after reset carry all six.
//                            It builds the packet of a message that has one: callers that
//                            see flush-only messages test has_packet first (msg_to_words
//                            does).
//   to_words(pkt, flush, w)  packet bytes -> FUNNEL_W words {data, nbytes, eop, marker}; all
//                            full but the last (eop); with flush, a marker word follows
//                            (marker, eop, nbytes 0)
//   has_packet(m)            0 for a flush-only message (flush set, nbytes 0), which
//                            produces a flush marker and no packet (doc/pktz.rst, Packet
//                            building; doc/stream.rst, PKT_INST)
//   msg_to_words(m, w)       message -> words: packet words (if the message has a packet)
//                            and, with flush, the marker; a flush-only message gives the
//                            marker alone and leaves the previous timestamp unchanged
//   from_packet(b, at, m, n) decoder side: parse the packet starting at b[at], rebuild its
//                            ts against the previous parsed packet; n = packet length;
//                            returns 0 on a malformed header (reason in err)
// Encoder and decoder sides keep separate "previous timestamp" state.
class pktz_model;
  typedef struct {
    bit [63:0] data;
    int        nbytes;
    bit        eop;
    bit        marker;
  } word_t;

  int unsigned   funnel_w;
  string         err;
  local bit      e_first;
  local bit [TS_W-1:0] e_prev_ts;
  local bit      d_first;
  local bit [TS_W-1:0] d_prev_ts;

  function new(int unsigned fw);
    funnel_w = fw;
    err = "";
    reset();
  endfunction

  function void reset();
    e_first = 1;
    d_first = 1;
    e_prev_ts = '0;
    d_prev_ts = '0;
  endfunction

  static function int tsn_of(bit [TS_W-1:0] ts, bit [TS_W-1:0] prev);
    for (int k = TS_BYTES - 1; k >= 0; k--) if (ts[8*k+:8] != prev[8*k+:8]) return k + 1;
    return 0;
  endfunction

  function void to_packet(mdl_msg_t m, ref bit [7:0] pkt[$]);
    int tsn;
    pkt.delete();
    tsn = (e_first || m.mtype == PKT_SYNC) ? TS_BYTES : tsn_of(m.ts, e_prev_ts);
    pkt.push_back({m.mtype, 1'b0, 3'(tsn)});
    pkt.push_back(8'(m.nbytes));
    for (int i = 0; i < tsn; i++) pkt.push_back(m.ts[8*i+:8]);
    for (int i = 0; i < int'(m.nbytes); i++) pkt.push_back(m.payload[i]);
    e_first = 0;
    e_prev_ts = m.ts;
  endfunction

  function void to_words(bit [7:0] pkt[$], bit flush, ref word_t w[$]);
    int bpw;
    word_t cur;
    bpw = funnel_w / 8;
    cur = '{default: 0};
    foreach (pkt[i]) begin
      cur.data[8*cur.nbytes+:8] = pkt[i];
      cur.nbytes++;
      if (cur.nbytes == bpw || i == pkt.size() - 1) begin
        cur.eop = (i == pkt.size() - 1);
        w.push_back(cur);
        cur = '{default: 0};
      end
    end
    if (flush) begin
      cur = '{default: 0};
      cur.eop = 1;
      cur.marker = 1;
      w.push_back(cur);
    end
  endfunction

  static function bit has_packet(mdl_msg_t m);
    return !(m.flush && m.nbytes == 0);
  endfunction

  // A flush-only message is a marker and nothing else: no packet, and the previous
  // timestamp stays that of the last packet, so the next packet's tsn is counted against it.
  function void msg_to_words(mdl_msg_t m, ref word_t w[$]);
    bit [7:0] pkt[$];
    if (has_packet(m)) to_packet(m, pkt);
    to_words(pkt, m.flush, w);
  endfunction

  function bit from_packet(bit [7:0] b[$], int at, output mdl_msg_t m, output int n);
    int tsn;
    bit [TS_W-1:0] field;
    m = '{default: 0};
    n = 0;
    if (at + 2 > b.size()) begin
      err = "packet header past the end";
      return 0;
    end
    m.mtype = b[at][7:4];
    tsn = int'(b[at][2:0]);
    m.nbytes = int'(b[at+1]);
    if (m.mtype == 4'h0 || m.mtype == 4'hF || b[at][3] || tsn > TS_BYTES ||
        m.nbytes > MSG_BYTES) begin
      err = $sformatf("malformed packet header %02h %02h", b[at], b[at+1]);
      return 0;
    end
    if ((d_first || m.mtype == PKT_SYNC) && tsn != TS_BYTES) begin
      err = "first or SYNC packet without all six timestamp bytes";
      return 0;
    end
    n = 2 + tsn + int'(m.nbytes);
    if (at + n > b.size()) begin
      err = "packet past the end";
      return 0;
    end
    field = d_prev_ts;
    for (int i = 0; i < tsn; i++) field[8*i+:8] = b[at+2+i];
    m.ts = field;
    for (int i = 0; i < int'(m.nbytes); i++) m.payload[i] = b[at+2+tsn+i];
    d_first = 0;
    d_prev_ts = m.ts;
    return 1;
  endfunction
endclass
