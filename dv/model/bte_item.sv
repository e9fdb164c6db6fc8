// bte_item: one expected item of a bus source's stream, as bte_model predicts it. A tap
// cycle yields, in this order: OVERFLOW (an overflow restart), SYNC, the end of a flush with
// no SYNC, MODE, then group A (TIME, CYC, AW, W, B records) and group B (AR, R, RC records);
// each group is one item and never spans two messages (doc/bte.rst).
class bte_item;
  typedef enum int {
    BI_OVF,    // PKT_OVERFLOW: value = records dropped
    BI_SYNC,   // PKT_SYNC: mode; flush set when it ends a flush
    BI_FLUSH,  // a flush without a SYNC: flag on the open message or a marker-only message
    BI_MODE,   // PKT_MODE: mode, forced
    BI_GROUP   // record bytes of one group
  } kind_e;

  kind_e                  kind;
  longint                 cycle;    // E0 cycle (system cycle in which the tap cycle is decoded)
  bit [idl_pkg::TS_W-1:0] ts;       // timestamp of that cycle
  bit [2:0]               mode;
  bit                     forced;
  bit                     flush;    // SYNC: last message of a flush
  bit                     filt;     // SYNC: the address and AxPROT filters are in effect
  int unsigned            value;    // OVF: records dropped
  bit [7:0]               bytes[$]; // GROUP: record bytes
  int unsigned            nrec;     // GROUP A: records of the whole tap cycle
  bit                     group_b;  // GROUP: second group of its cycle

  function string str();
    string s;
    case (kind)
      BI_OVF: s = $sformatf("OVERFLOW(%0d)", value);
      BI_SYNC: s = $sformatf("SYNC(mode %0d%s%s)", mode, flush ? ", flush" : "", filt ? ", f" : "");
      BI_FLUSH: s = "FLUSH";
      BI_MODE: s = $sformatf("MODE(mode %0d%s)", mode, forced ? ", forced" : "");
      default: begin
        s = group_b ? "GROUP_B{" : "GROUP_A{";
        foreach (bytes[i]) s = {s, $sformatf("%02h", bytes[i])};
        s = {s, "}"};
      end
    endcase
    return $sformatf("%s @%0d", s, cycle);
  endfunction
endclass
