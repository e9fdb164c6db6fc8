// idl_ts_link_pkg: constants, register map and encodings of the cross-die timestamp link
// (doc/ts_link.rst): bit timing, frame layout, CRC, lock states and reasons, frame 1 offsets
// of the link registers, and the generator's jump announcement (lead, guard, receiver hold).
package idl_ts_link_pkg;

  // verilog_format: off
  // ---- bit timing and frame --------------------------------------------------------------
  localparam int unsigned BIT_CYCLES   = 8;    // TSL_BIT_CYCLES: trace cycles per bit
  localparam int unsigned BIT_CYC_W    = 3;    // cycle-in-bit counter
  localparam int unsigned STROBE_CYC   = 4;    // strobe is 1 from this cycle of a bit on
  localparam int unsigned GAP_CYCLES   = 2 * BIT_CYCLES;  // framing gap
  localparam int unsigned GAP_W        = 5;    // idle counter, saturates at GAP_CYCLES
  localparam int unsigned MARK_BITS    = 8;
  localparam int unsigned COUNT_BITS   = 48;
  localparam int unsigned CRC_BITS     = 16;
  localparam int unsigned FRAME_BITS   = MARK_BITS + COUNT_BITS + CRC_BITS;  // 72
  localparam int unsigned BIT_IDX_W    = 7;    // 0 .. FRAME_BITS - 1
  localparam logic [MARK_BITS-1:0] MARK = 8'hA5;
  localparam logic [CRC_BITS-1:0]  CRC_POLY = 16'h1021;  // CRC-16/CCITT-FALSE
  localparam logic [CRC_BITS-1:0]  CRC_INIT = 16'hFFFF;
  localparam int unsigned RX_LAT       = 3;    // TSL_RX_LAT: two synchronizer flops, edge reg.

  // ---- period and lock ---------------------------------------------------------------------
  localparam int unsigned PERIOD_W     = 24;   // TSL_PERIOD
  localparam int unsigned PERIOD_MIN   = 1024;
  localparam int unsigned TMO_W        = PERIOD_W + 1;  // PERIOD + PERIOD / 4
  localparam int unsigned LAT_W        = 16;   // TSL_LATENCY
  localparam int unsigned OFS_W        = 32;   // TSL_OFFSET, clamped offset
  localparam int unsigned TOL_W        = 8;    // TOL, LOSS_TOL
  localparam int unsigned LOST_MAX_W   = 4;
  localparam int unsigned ERRCNT_W     = 16;   // TSL_CRC_ERR, TSL_LOST
  localparam int unsigned GOOD_W       = 32;   // TSL_GOOD

  // ---- generator jump announcement ---------------------------------------------------------
  localparam int unsigned JUMP_LEAD    = 4;    // TSL_JUMP_LEAD: flag to Gray register change
  localparam int unsigned JUMP_GUARD   = 64;   // trace cycles between two flag toggles
  localparam int unsigned JUMP_GUARD_W = 6;
  localparam int unsigned JUMP_HOLD    = idl_pkg::TS_JUMP_HOLD;  // receiver hold, its cycles
  localparam int unsigned JUMP_HOLD_W  = 4;

  // ---- registers (frame 1) -------------------------------------------------------------------
  localparam logic [11:0] OFS_TSL_CTRL    = 12'h020;
  localparam logic [11:0] OFS_TSL_PERIOD  = 12'h024;
  localparam logic [11:0] OFS_TSL_LATENCY = 12'h028;
  localparam logic [11:0] OFS_TSL_LOCK    = 12'h02C;
  localparam logic [11:0] OFS_TSL_STATUS  = 12'h030;
  localparam logic [11:0] OFS_TSL_OFFSET  = 12'h034;
  localparam logic [11:0] OFS_TSL_CRC_ERR = 12'h038;
  localparam logic [11:0] OFS_TSL_LOST    = 12'h03C;
  localparam logic [11:0] OFS_TSL_GOOD    = 12'h040;
  localparam logic [PERIOD_W-1:0] PERIOD_RESET = 24'd8192;
  localparam logic [TOL_W-1:0]    TOL_RESET      = 8'd2;
  localparam logic [TOL_W-1:0]    LOSS_TOL_RESET = 8'd8;
  localparam logic [LOST_MAX_W-1:0] LOST_MAX_RESET = 4'd2;
  // TSL_STATUS fields
  localparam int unsigned ST_STATE_LSB  = 0;
  localparam int unsigned ST_LOCKED     = 4;
  localparam int unsigned ST_LOSS       = 8;
  localparam int unsigned ST_REASON_LSB = 10;
  // verilog_format: on

  // TSL_CTRL.MODE
  typedef enum logic [1:0] {
    MODE_OFF      = 2'd0,
    MODE_LEADER   = 2'd1,
    MODE_FOLLOWER = 2'd2,
    MODE_RSVD     = 2'd3   // acts as off
  } tsl_mode_e;

  // TSL_STATUS.STATE: the follower's lock state (binary, every code legal)
  typedef enum logic [1:0] {
    ST_OFF     = 2'd0,
    ST_SEARCH  = 2'd1,
    ST_ACQUIRE = 2'd2,
    ST_LOCK    = 2'd3
  } tsl_state_e;

  // TSL_STATUS.REASON: of the last return to SEARCH
  typedef enum logic [1:0] {
    RSN_NONE    = 2'd0,
    RSN_MISSING = 2'd1,
    RSN_OFFSET  = 2'd2,
    RSN_WAKE    = 2'd3
  } tsl_reason_e;

  // One step of the serial CRC-16/CCITT-FALSE (most significant bit first).
  function automatic logic [CRC_BITS-1:0] crc_step(logic [CRC_BITS-1:0] crc, logic b);
    logic fb;
    fb = crc[CRC_BITS-1] ^ b;
    return {crc[CRC_BITS-2:0], 1'b0} ^ (fb ? CRC_POLY : '0);
  endfunction

endpackage
