// funnel_pkt: one packet of a funnel source, as the packetizer builds it (trace stream,
// Packets): byte 0 {type[3:0], 0, tsn[2:0]}, byte 1 payload length L (0..32), tsn
// timestamp bytes, L payload bytes; at most 40 bytes. make_random() draws a packet of legal
// form (type 1..9, PKT_SYNC always with six timestamp bytes) with $urandom; full_words
// forces a 40-byte packet (tsn 6, L 32), a whole number of words for W = 32 and 64.
// word_*() split the packet into word-link words (trace stream, Word link): every word
// full but the last, which has eop and nbytes valid low-order bytes; bytes above nbytes
// carry random filler that the funnel must ignore.
class funnel_pkt;
  localparam int unsigned MAX_TSN = 6;  // timestamp bytes
  localparam int unsigned MAX_LEN = 32;  // payload bytes (MSG_BYTES)
  localparam int unsigned TYPE_SYNC = 1;
  localparam int unsigned TYPE_MAX = 9;  // highest packet type code in use

  byte unsigned b[$];  // packet bytes, byte 0 first
  int unsigned  seq;   // sequence number within its source, for messages

  function new();
    seq = 0;
  endfunction

  function void make_random(bit full_words);
    int unsigned ptype;
    int unsigned tsn;
    int unsigned len;
    b.delete();
    ptype = $urandom_range(1, TYPE_MAX);
    tsn = (ptype == TYPE_SYNC) ? MAX_TSN : $urandom_range(0, MAX_TSN);
    len = $urandom_range(0, MAX_LEN);
    if (full_words) begin
      tsn = MAX_TSN;
      len = MAX_LEN;
    end
    b.push_back(byte'((ptype << 4) | tsn));
    b.push_back(byte'(len));
    for (int unsigned i = 0; i < tsn + len; i++) b.push_back(byte'($urandom_range(0, 255)));
  endfunction

  function int unsigned nbytes_total();
    return b.size();
  endfunction

  // Number of wb-byte words of the packet.
  function int unsigned nwords(int unsigned wb);
    return (b.size() + wb - 1) / wb;
  endfunction

  // Byte j of word i (random filler past the end of the packet).
  function byte unsigned word_byte(int unsigned i, int unsigned j, int unsigned wb);
    int unsigned idx = i * wb + j;
    if (idx < b.size()) return b[idx];
    return byte'($urandom_range(0, 255));
  endfunction

  // Valid bytes of word i.
  function int unsigned word_nbytes(int unsigned i, int unsigned wb);
    int unsigned rest = b.size() - i * wb;
    return (rest >= wb) ? wb : rest;
  endfunction

  function string sprint();
    string s = "";
    foreach (b[i]) s = {s, $sformatf("%02h", b[i])};
    return s;
  endfunction
endclass
