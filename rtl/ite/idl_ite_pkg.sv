// idl_ite_pkg: internal record types of the instruction trace encoder (idl_ite) and its
// address compressor (idl_addr_comp). The stream encodings themselves are in idl_pkg; the
// types here are the formats between the encoder's pipeline stages (doc/ite.rst).
package idl_ite_pkg;
  import idl_pkg::*;

  // Entry of the record buffer: everything attached to one retirement slot, or one special
  // entry (OVERFLOW marker, flush request). Written by stage 1, read by stage 2. A slot entry
  // offers up to five records, in this order: event, PRIV, SYNC_START, the PRIV of an on
  // point, TRACE_OFF and SYNC_END of an off point (doc/filter.rst, Buffer entries).
  // A flush entry with ev set carries the trap pending at a SYNC_END (handler unknown), and
  // so does the entry of a failing slot (ev_nh); an OVERFLOW marker with flush_if or
  // flush_reg set also ends the flush that waited for it.
  typedef struct packed {
    logic              ovf;         // special: OVERFLOW marker, count in a0[15:0]
    logic              flush;       // special: flush request
    logic              flush_sync;  // flush: emit SYNC_END (a1 = last retired pc, priv)
    logic              flush_if;    // flush or OVERFLOW: ends a flush-interface request
    logic              flush_reg;   // flush or OVERFLOW: ends an ITE_FLUSH request
    logic              ev;          // slot completes the pending event
    logic              ev_trap;     // that event is a trap (else a discontinuity)
    logic              ev_nh;       // that trap's handler is unknown (failing slot)
    logic              irq;         // trap event: interrupt
    logic [CAUSE_W-1:0] cause;      // trap event: cause
    logic              priv_chg;    // slot changes the privilege level
    logic              sync;        // SYNC_START point at this slot
    logic              on_priv;     // on point: PRIV after the SYNC_START
    logic              off;         // off point: TRACE_OFF and SYNC_END (a1, priv)
    trace_off_e        off_reason;  // reason of the TRACE_OFF
    priv_e             priv;        // slot privilege (PRIV and SYNC records)
    logic [PC_W-1:0]   a0;          // branch address or epc of the event
    logic [PC_W-1:0]   a1;          // slot pc: target, handler, SYNC pc
    logic [TS_W-1:0]   ts;          // timestamp of the slot's retirement cycle
  } ite_entry_t;

  // One record between the record buffer and stage 3.
  typedef enum logic [2:0] {
    REC_DISC  = 3'd0,  // discontinuity {branch a0, target a1}
    REC_TRAP  = 3'd1,  // trap {epc a0, cause, irq, handler a1}
    REC_PRIV  = 3'd2,  // privilege change to priv
    REC_SYNC  = 3'd3,  // SYNC_START {a1, priv}
    REC_OVF   = 3'd4,  // OVERFLOW, count a0[15:0]
    REC_FLUSH = 3'd5,  // flush; SYNC_END {a1, priv} when flush_sync
    REC_OFF   = 3'd6   // TRACE_OFF {off_reason}
  } rec_kind_e;

  // REC_FLUSH with off_end set is the SYNC_END of an off point: flush_sync set, no flush
  // flag and no flush completion.
  typedef struct packed {
    rec_kind_e          kind;
    logic               trap_nh;     // REC_TRAP: handler unknown (pending at a SYNC_END)
    logic               off_end;     // REC_FLUSH: the SYNC_END of an off point
    trace_off_e         off_reason;  // REC_OFF: reason
    logic               flush_sync;
    logic               flush_if;
    logic               flush_reg;
    logic               irq;
    logic [CAUSE_W-1:0] cause;
    priv_e              priv;
    logic [PC_W-1:0]    a0;
    logic [PC_W-1:0]    a1;
    logic [TS_W-1:0]    ts;
  } ite_rec_t;

  // Encoded record from stage 3 to stage 4: record bytes ready to be placed in a message.
  localparam int unsigned ENC_BYTES = IREC_MAX_BYTES;  // 19: largest record (TRAP)
  localparam int unsigned ENC_LEN_W = 5;  // 0..19
  localparam int unsigned HIT_IDX_W = 6;  // HIT record index field

  // Repeat folding in stage 4 (doc/stream.rst, Repeat folding). Period 1 is the REPEAT
  // record of idl_pkg; periods 2 to REP_HIST are SEQ_REPEAT records, 1111_ppcc cccc_cccc
  // with pp = period - 2 (11 reserved, so no record byte 0 is 0xFF) and {cc, byte 1} =
  // count - 1.
  localparam int unsigned REP_HIST = 4;  // repeat history depth: largest period
  localparam int unsigned REP_PER_W = 2;  // period - 1
  localparam int unsigned REP_RUN_W = 14;  // run count 0..8192
  localparam logic [3:0] IREC_SEQREP_PFX = 4'b1111;  // SEQ_REPEAT byte 0 [7:4]
  localparam int unsigned IREC_SEQREP_CNT_W = 10;  // count - 1 field, {byte 0 [1:0], byte 1}
  localparam int unsigned IREC_SEQREP_MAX = 1024;  // largest SEQ_REPEAT count

  typedef enum logic [1:0] {
    ENC_INST  = 2'd0,  // a PKT_INST record (HIT, MISS, TRAP, PRIV)
    ENC_SYNC  = 2'd1,  // a PKT_SYNC message (SYNC_START), bytes hold its payload
    ENC_OVF   = 2'd2,  // a PKT_OVERFLOW message, bytes hold its payload
    ENC_FLUSH = 2'd3   // flush; bytes hold the SYNC_END payload when flush_sync
  } enc_kind_e;

  typedef struct packed {
    enc_kind_e                  kind;
    logic                       is_hit;      // ENC_INST: a HIT record
    logic [HIT_IDX_W-1:0]       hit_idx;     // ENC_INST: its dictionary index
    logic                       flush_sync;  // ENC_FLUSH: SYNC_END requested
    logic                       off_end;     // ENC_FLUSH: SYNC_END of an off point, no flush
    logic                       flush_if;    // ENC_FLUSH, ENC_OVF: ends an interface flush
    logic                       flush_reg;   // ENC_FLUSH, ENC_OVF: ends an ITE_FLUSH flush
    logic [ENC_LEN_W-1:0]       len;         // record or payload bytes
    logic [ENC_BYTES*8-1:0]     bytes;       // record or payload, byte 0 in [7:0]
    logic [TS_W-1:0]            ts;          // retirement-cycle timestamp
  } ite_enc_t;

  // Counter widths of the register slice
  localparam int unsigned OVF_CNT_W = 16;  // OVERFLOW payload count, saturating
  localparam int unsigned STAT_CNT_W = 32;  // ITE_OVF_COUNT, ITE_DROP_COUNT, saturating
  localparam int unsigned CFG16_W = 16;  // 16-bit configuration fields

  // Trace filter (doc/filter.rst): address ranges, privilege and sequencer masks
  localparam int unsigned FLT_RANGES = 4;  // address ranges
  localparam int unsigned FLT_PRIV_W = 3;  // privilege mask: U, S, M (and reserved 2)
  localparam int unsigned SEQ_STATE_W = 2;  // trigger sequencer state
  localparam int unsigned FLT_SEQ_W = 1 << SEQ_STATE_W;  // sequencer mask, one bit a state

  // Filter configuration from the register slice to the compare stage
  typedef struct packed {
    logic [FLT_PRIV_W-1:0]            priv_mask;   // ITE_FILT_CTRL.PRIV_MASK (live)
    logic [FLT_SEQ_W-1:0]             seq_mask;    // ITE_FILT_CTRL.SEQ_MASK (live)
    logic [FLT_RANGES-1:0]            range_en;    // ITE_FILT_CTRL.RANGE_EN (live)
    logic [FLT_RANGES-1:0]            range_excl;  // ITE_FILT_CTRL.RANGE_EXCL (live)
    logic                             start_en;    // ITE_SS_CTRL.START_EN
    logic                             stop_en;     // ITE_SS_CTRL.STOP_EN
    logic [PC_W-1:0]                  start;       // ITE_START
    logic [PC_W-1:0]                  stop;        // ITE_STOP
    logic [FLT_RANGES-1:0][PC_W-1:0]  lo;          // ITE_RANGE_LO(r)
    logic [FLT_RANGES-1:0][PC_W-1:0]  hi;          // ITE_RANGE_HI(r), inclusive
  } ite_filt_cfg_t;

endpackage
