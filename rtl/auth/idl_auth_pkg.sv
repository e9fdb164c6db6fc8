// idl_auth_pkg: access levels, commands, register offsets and fields of frame 11, the
// lock-out parameters, the PROHIBITED reason and the SipHash-2-4 constants of the debug
// authentication unit (doc/auth.rst).
package idl_auth_pkg;
  import idl_pkg::*;

  // verilog_format: off

  // ---------------------------------------------------------------------------------------
  // Access level of the debug-access path (AUTH_STATUS.LEVEL, AUTH_CMD.LEVEL)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned LVL_W = 2;
  typedef enum logic [LVL_W-1:0] {
    LVL_LOCKED = 2'd0,  // frames 0 and 11 only
    LVL_NONINV = 2'd1,  // every frame but writes to frame 6
    LVL_INV    = 2'd2,  // every frame
    LVL_RSVD   = 2'd3   // reserved: a SUBMIT with it is refused
  } auth_level_e;

  // Outcome of the last checked response (AUTH_STATUS.RESULT)
  typedef enum logic [1:0] {
    RES_NONE = 2'd0,  // none since reset or relock
    RES_OK   = 2'd1,  // success
    RES_FAIL = 2'd2   // failure
  } auth_result_e;

  // Lock machine states
  typedef enum logic [1:0] {
    AST_IDLE = 2'd0,  // no nonce
    AST_RNG  = 2'd1,  // challenge requested, waiting for a fresh RNG value
    AST_CHAL = 2'd2,  // nonce valid
    AST_BUSY = 2'd3   // response being checked
  } auth_state_e;

  // ---------------------------------------------------------------------------------------
  // Frame 11 register offsets and fields
  // ---------------------------------------------------------------------------------------
  localparam logic [FRAME_OFS_W-1:0] AOFS_STATUS       = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] AOFS_CMD          = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] AOFS_NONCE_LO     = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] AOFS_NONCE_HI     = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] AOFS_RESP_LO      = 12'h010;
  localparam logic [FRAME_OFS_W-1:0] AOFS_RESP_HI      = 12'h014;
  localparam logic [FRAME_OFS_W-1:0] AOFS_FAILS        = 12'h018;
  localparam logic [FRAME_OFS_W-1:0] AOFS_DENIED       = 12'h01C;
  localparam logic [FRAME_OFS_W-1:0] AOFS_LOCKOUT_LEFT = 12'h020;
  localparam logic [FRAME_OFS_W-1:0] AOFS_DEVID        = 12'h024;
  localparam logic [FRAME_OFS_W-1:0] AOFS_MAX_FAIL     = 12'h040;
  localparam logic [FRAME_OFS_W-1:0] AOFS_LOCKOUT_BASE = 12'h044;
  localparam logic [FRAME_OFS_W-1:0] AOFS_POLICY_LOCK  = 12'h048;
  // Policy registers: offsets 0x040 to 0x07C, writes refused to the debug-access path.
  localparam logic [FRAME_OFS_W-1:0] AOFS_POLICY_BASE  = 12'h040;
  localparam int unsigned            POLICY_OFS_LSB    = 6;  // offset[11:6] == 1

  // AUTH_STATUS bits
  localparam int unsigned AST_LEVEL       = 0;   // [1:0]
  localparam int unsigned AST_REQUIRED    = 2;
  localparam int unsigned AST_DBGEN       = 3;
  localparam int unsigned AST_NIDEN       = 4;
  localparam int unsigned AST_NONCE_VALID = 5;
  localparam int unsigned AST_RNG_WAIT    = 6;
  localparam int unsigned AST_BUSY_BIT    = 7;
  localparam int unsigned AST_LOCKOUT     = 8;
  localparam int unsigned AST_RESULT      = 9;   // [10:9]
  localparam int unsigned AST_CMD_ERR     = 11;
  localparam int unsigned AST_RNG_REPEAT  = 12;

  // AUTH_CMD bits
  localparam int unsigned ACMD_CHALLENGE = 0;
  localparam int unsigned ACMD_SUBMIT    = 1;
  localparam int unsigned ACMD_RELOCK    = 2;
  localparam int unsigned ACMD_LEVEL     = 4;   // [5:4]

  // ---------------------------------------------------------------------------------------
  // Counts, lock-out and policy
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FAIL_W        = 16;  // failure counts, saturating
  localparam int unsigned DENIED_W      = 16;  // refused debug-access operations, saturating
  localparam int unsigned MAXF_W        = 8;   // AUTH_MAX_FAIL
  localparam int unsigned LBASE_W       = 16;  // AUTH_LOCKOUT_BASE
  localparam int unsigned LEXP_MAX      = 15;  // largest doubling exponent
  localparam int unsigned LEXP_W        = 4;
  localparam int unsigned LUNIT_W       = LBASE_W + LEXP_MAX;  // 31: units left
  localparam int unsigned LPRE_W        = 10;  // 1024 system cycles per unit
  localparam logic [MAXF_W-1:0]  MAX_FAIL_RESET     = 8'd4;
  localparam logic [LBASE_W-1:0] LOCKOUT_BASE_RESET = 16'd256;

  // ---------------------------------------------------------------------------------------
  // Message and SipHash-2-4 (doc/auth.rst, Challenge and response)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NONCE_W   = AUTH_NONCE_W;  // idl_pkg: random-number port
  localparam int unsigned KEY_W     = AUTH_KEY_W;    // idl_pkg: device key
  localparam int unsigned TAG_W     = 64;
  localparam int unsigned DEVID_W   = 32;
  localparam logic [7:0]  MSG_LEN   = 8'd13;  // message bytes: nonce, device ID, level
  localparam logic [63:0] SIP_C0    = 64'h736f_6d65_7073_6575;  // "somepseu"
  localparam logic [63:0] SIP_C1    = 64'h646f_7261_6e64_6f6d;  // "dorandom"
  localparam logic [63:0] SIP_C2    = 64'h6c79_6765_6e65_7261;  // "lygenera"
  localparam logic [63:0] SIP_C3    = 64'h7465_6462_7974_6573;  // "tedbytes"
  localparam logic [63:0] SIP_FIN   = 64'h0000_0000_0000_00ff;  // v2 ^= 0xff at finalization
  localparam int unsigned SIP_HALVES = 16;  // half rounds: 2 x 2 per block, 2 x 4 final
  localparam int unsigned SIP_HALF_W = 4;
  localparam int unsigned AUTH_BUSY_CYCLES = SIP_HALVES + 2;  // 18: BUSY high

  // Reason byte of PKT_PROHIBITED (doc/stream.rst, Prohibited intervals)
  localparam logic [7:0]  PROHIB_NIDEN = 8'h01;

  // verilog_format: on

endpackage
