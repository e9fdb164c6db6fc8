// dts_pkt: one packet parsed from the funnel stream by stream_decoder.
// Holds the source number (core i -> i, tap j -> 4 + j, system -> 8), the header fields
// (type, tsn, payload length), the rebuilt 48-bit timestamp, the payload bytes and the byte
// offset of the header in the decoded buffer. valid_ts is clear for packets seen before the
// source's first PKT_SYNC (their timestamp cannot be rebuilt; decoders ignore them).
class dts_pkt;
  int unsigned     src;        // source number (0..8)
  int unsigned     ptype;      // packet type nibble (idl_pkg::pkt_type_e value)
  int unsigned     tsn;        // timestamp bytes carried
  int unsigned     len;        // payload length
  logic [47:0]     ts;         // rebuilt timestamp
  bit              valid_ts;   // packet at or after the source's first PKT_SYNC
  byte unsigned    payload[$]; // payload bytes in stream order
  int unsigned     offset;     // byte offset of header byte 0 in the decoded buffer
  int unsigned     nbytes;     // header, timestamp and payload bytes

  function string type_name();
    case (ptype)
      1: return "SYNC";
      2: return "INST";
      3: return "OVERFLOW";
      4: return "BUS";
      5: return "MODE";
      6: return "TRIGGER";
      7: return "SEQ";
      8: return "RUNCTL";
      9: return "SWSTIM";
      default: return $sformatf("TYPE%0h", ptype);
    endcase
  endfunction

  function string sprint();
    string s;
    s = $sformatf("src %0d %s ts %012h tsn %0d len %0d @%0d:", src, type_name(), ts, tsn, len,
                  offset);
    foreach (payload[i]) s = {s, $sformatf(" %02h", payload[i])};
    return s;
  endfunction
endclass
