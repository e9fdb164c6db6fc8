// idl_model_pkg: transaction-level reference model of the instruction trace path, written
// from the specification (doc/stream.rst: retirement ingress, instruction records, messages,
// packets, word link, decoding). Classes, one per file:
//   ite_model   expected record stream of one instruction encoder and the message checker
//   pktz_model  message -> packet bytes -> FUNNEL_W words, and packet bytes -> message
//   pc_decoder  rebuilds the retired pc sequence from messages per the decoding rules
// The types below are shared by the three classes and by the testbenches that use them.
// File list: dv/model/model.f (it expects rtl/pkg/idl_pkg.sv to be compiled before it).
package idl_model_pkg;
  import idl_pkg::*;

  // One retirement slot as the testbench drives it (doc/stream.rst, "Retirement ingress").
  typedef struct {
    bit                valid;
    bit [PC_W-1:0]     pc;
    bit [2:0]          itype;
    bit [PRIV_W-1:0]   priv;
    bit [CAUSE_W-1:0]  cause;
  } mdl_slot_t;

  // One message on the encoder-to-packetizer link (idl_msg_if), as seen by a monitor.
  typedef struct {
    bit [3:0]          mtype;
    int unsigned       nbytes;
    bit [7:0]          payload[MSG_BYTES];
    bit [TS_W-1:0]     ts;
    bit                flush;
  } mdl_msg_t;

  // Kinds of expected items of an instruction source.
  typedef enum int {
    IT_SYNC_START,  // SYNC message, kind start
    IT_SYNC_END,    // SYNC message, kind end
    IT_REC,         // one record inside a PKT_INST message
    IT_OVF          // OVERFLOW message
  } mdl_item_kind_e;

  // Kinds of records inside a PKT_INST payload.
  typedef enum int {
    RK_HIT,
    RK_REPEAT,
    RK_MISS,
    RK_TRAP,
    RK_PRIV,
    RK_BAD,
    RK_OFF     // TRACE_OFF (doc/filter.rst); after RK_BAD so that the release-1 values stay
  } mdl_rec_kind_e;

  // Events of the message rules that the coverage counts (ite_model.ev_q).
  typedef enum int {
    EV_REP_GROW,        // message closed: a HIT would grow the REPEAT to two bytes
    EV_HIT_AFTER_8192,  // identical HIT after a run of 8192: a new HIT record
    EV_TRAP_UNKNOWN,    // TRAP with nh = 7 (pending at a flush with SYNC)
    EV_END_SUPPRESSED,  // flush with SYNC without a SYNC_START since the restart: no SYNC_END
    EV_OVF_FLUSH,       // flush completed between an OVERFLOW and its SYNC_START
    EV_MARKER,          // marker-only flush message
    EV_OVF_RANGE,       // OVERFLOW count where dropped and discarded events were possible
    EV_EN_DEFER,        // a re-enable took effect after retired instructions it did not trace
                        // (written while the flush of the disable waited)
    EV_DIS_OVF,         // the flush of a disable ended at the OVERFLOW message
    EV_DIS_CUT_FULL     // a write clearing EN was accepted in a cycle in which every slot
                        // retired an instruction
  } mdl_event_e;

  // One expected item. For IT_REC, bytes[0:len-1] are the record bytes (a HIT is always one
  // HIT occurrence; folding into REPEAT is done by the checker on the DUT side).
  typedef struct {
    mdl_item_kind_e    kind;
    mdl_rec_kind_e     rkind;
    bit [7:0]          bytes[IREC_MAX_BYTES];
    int unsigned       len;
    bit [PC_W-1:0]     pc;        // SYNC pc
    bit [PRIV_W-1:0]   priv;      // SYNC privilege
    bit [TS_W-1:0]     ts;        // timestamp of the retirement cycle of the item's slot
    longint            cycle;     // core cycle of that slot
    int                hpos;      // index of the slot (or flush) in the model's history
    bit                ts_late;   // written by a flush: ts is the earliest the entry can take
    int                nb;        // MISS, HIT: branch slices; TRAP: epc slices
    int                nt;        // MISS, HIT: target slices; TRAP: handler slices (7: unknown)
    longint            fwd_cyc;   // HIT: cycles since its entry was written (-1: unknown)
    longint            fwd_rec;   // HIT: records since its entry was written (-1: unknown)
    int                prev_disc; // HIT, MISS: the record ahead is a discontinuity of the same
                                  // cycle (0 no, 1 HIT, 2 MISS)
    bit                evicted;   // MISS: the pair was evicted by the record just ahead
    int                ins_run;   // HIT: n-th HIT in a row on the pair the MISS just ahead of
                                  // them inserted (0: not such a run)
    bit                no_drop;   // not an event of the overflow count: TRACE_OFF and the
                                  // PRIV of an on point (doc/filter.rst)
  } mdl_item_t;

  // One slot's filter evaluation, for the coverage (ite_model.fs_q, with fcov_en).
  typedef struct {
    int       slot;      // slot position in its cycle
    bit       is_ret;    // retired instruction (else trap slot)
    bit       rng;       // range condition
    bit       inc_hit;   // in an enabled include range
    bit       exc_hit;   // in an enabled exclude range
    bit       prv;       // privilege condition
    bit [PRIV_W-1:0] priv;
    bit       sq;        // sequencer condition
    bit [1:0] seq;
    bit       st_hit;    // at START (enabled)
    bit       sp_hit;    // at STOP (enabled)
    bit       ss_before; // ss before the slot
    bit       on_before; // on before the slot
    bit       trc;
    int       offk;
    bit [1:0] rsn;
    bit       onp;
    bit       onpriv;
  } mdl_fslot_t;

  // Number of 16-bit slices of a that must be emitted against reference r.
  function automatic int mdl_nslices(bit [PC_W-1:0] a, bit [PC_W-1:0] r);
    for (int k = NUM_SLICES - 1; k >= 0; k--) begin
      if (a[k*SLICE_W+:SLICE_W] != r[k*SLICE_W+:SLICE_W]) return k + 1;
    end
    return 0;
  endfunction

  // Record length from its first byte (0 for a reserved or malformed code).
  // b2 is the third byte (needed for TRAP: nh = 7 carries no handler slices), b1 the second
  // (unused by the length).
  function automatic int mdl_rec_len(bit [7:0] b0, bit [7:0] b2);
    if (b0[7:6] == 2'b00) return 1;
    if (b0[7:5] == 3'b010) return 1;
    if (b0[7:5] == 3'b011) return 2;
    if (b0[7:6] == 2'b10) begin
      if (b0[5:3] > 4 || b0[2:0] > 4) return 0;
      return 1 + 2 * (int'(b0[5:3]) + int'(b0[2:0]));
    end
    if (b0[7:5] == 3'b110) begin
      // nh = 7: handler unknown, no handler slices; nh = 5 and 6 are not codes
      if (b0[3] != 1'b0 || b0[2:0] > 4 || b2[7:3] != 5'd0) return 0;
      if (b2[2:0] == 3'd7) return 3 + 2 * int'(b0[2:0]);
      if (b2[2:0] > 4) return 0;
      return 3 + 2 * (int'(b0[2:0]) + int'(b2[2:0]));
    end
    if (b0[7:2] == 6'b111000) return 1;
    if (b0[7:2] == 6'b111001) return 1;
    return 0;
  endfunction

  function automatic mdl_rec_kind_e mdl_rec_kind(bit [7:0] b0);
    if (b0[7:6] == 2'b00) return RK_HIT;
    if (b0[7:6] == 2'b01) return RK_REPEAT;
    if (b0[7:6] == 2'b10) return RK_MISS;
    if (b0[7:5] == 3'b110) return RK_TRAP;
    if (b0[7:2] == 6'b111000) return RK_PRIV;
    if (b0[7:2] == 6'b111001) return RK_OFF;
    return RK_BAD;
  endfunction

  function automatic string mdl_item_str(mdl_item_t it);
    string s;
    case (it.kind)
      IT_SYNC_START: s = $sformatf("SYNC_START{pc=%h priv=%0d ts=%0h}", it.pc, it.priv, it.ts);
      IT_SYNC_END:   s = $sformatf("SYNC_END{pc=%h priv=%0d}", it.pc, it.priv);
      IT_OVF:        s = "OVERFLOW";
      default: begin
        s = $sformatf("%s{", it.rkind.name());
        for (int i = 0; i < int'(it.len); i++) s = {s, $sformatf("%02h", it.bytes[i])};
        s = {s, $sformatf("} ts=%0h cycle=%0d", it.ts, it.cycle)};
      end
    endcase
    return s;
  endfunction

  `include "ite_model.sv"
  `include "pktz_model.sv"
  `include "pc_decoder.sv"
endpackage
