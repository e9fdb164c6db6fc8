// idl_sink_mem_pkg: constants of the memory sink idl_sink_mem and its submodules
// (doc/sink_mem.rst): burst geometry, buffer sizes, ring limits, register offsets and fields,
// modes and start codes.
package idl_sink_mem_pkg;
  import idl_pkg::*;

  // verilog_format: off

  // ---- bursts and buffers ----------------------------------------------------------------
  localparam int unsigned BEAT_BYTES      = AXI_DATA_W / 8;        // 8
  localparam int unsigned BEAT_LSB        = $clog2(BEAT_BYTES);    // 3
  localparam int unsigned BURST_BEATS     = 16;                    // beats of a full burst
  localparam int unsigned BLOCK_BYTES     = BURST_BEATS * BEAT_BYTES;  // 128
  localparam int unsigned BLOCK_LSB       = $clog2(BLOCK_BYTES);   // 7
  localparam int unsigned NBEATS_W        = $clog2(BURST_BEATS) + 1;   // 1..16
  localparam int unsigned NBYTES_W        = $clog2(BLOCK_BYTES) + 1;   // 1..128
  localparam int unsigned MAX_OUTSTANDING = 4;                     // bursts outstanding
  localparam int unsigned OUTST_W         = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned BUF_BEATS       = 64;                    // burst buffer: 4 bursts
  localparam int unsigned DESC_DEPTH      = 8;                     // closed bursts not issued
  localparam int unsigned OUTQ_DEPTH      = 4;                     // beats read ahead
  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_BEAT = AXI_SIZE_W'(BEAT_LSB);
  localparam logic [AXI_STRB_W-1:0] STRB_FULL = '1;
  localparam logic [AXI_STRB_W-1:0] STRB_HALF = AXI_STRB_W'((1 << (AXI_STRB_W / 2)) - 1);

  // ---- ring ------------------------------------------------------------------------------
  localparam int unsigned OFS_W           = 31;                    // ring offsets, < 2^31
  localparam int unsigned SIZE_MIN_LOG2   = 12;                    // 4096 bytes
  // The largest ring, 2^31 bytes, is the largest power of two of MSINK_SIZE's 32 bits.
  localparam int unsigned ADDR_HI_W       = AXI_ADDR_W - REG_DATA_W;   // 8

  // ---- modes (MSINK_CTRL.MODE) -----------------------------------------------------------
  localparam int unsigned MODE_W = 2;
  localparam logic [MODE_W-1:0] MODE_CIRCULAR = 2'd0;  // overwrite until stopped
  localparam logic [MODE_W-1:0] MODE_POST     = 2'd1;  // circular, stop POST_COUNT past trigger
  localparam logic [MODE_W-1:0] MODE_FULL     = 2'd2;  // stop on full against MSINK_RPTR

  // ---- start codes (MSINK_STATUS[11:9]) --------------------------------------------------
  localparam int unsigned CODE_W = 3;
  localparam logic [CODE_W-1:0] CODE_OK         = 3'd0;  // started
  localparam logic [CODE_W-1:0] CODE_BASE_ALIGN = 3'd1;  // base not a multiple of 128
  localparam logic [CODE_W-1:0] CODE_SIZE       = 3'd2;  // size not a power of two in range
  localparam logic [CODE_W-1:0] CODE_RANGE      = 3'd3;  // ring past the address space
  localparam logic [CODE_W-1:0] CODE_ERR        = 3'd4;  // bus or protocol error not cleared
  localparam logic [CODE_W-1:0] CODE_BUSY       = 3'd5;  // previous capture still busy

  // ---- register offsets of frame 4 -------------------------------------------------------
  localparam logic [FRAME_OFS_W-1:0] OFS_CTRL        = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] OFS_STATUS      = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] OFS_WPTR        = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] OFS_TRIG_PTR    = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] OFS_POST_COUNT  = 12'h010;
  localparam logic [FRAME_OFS_W-1:0] OFS_RPTR        = 12'h014;
  localparam logic [FRAME_OFS_W-1:0] OFS_THRESHOLD   = 12'h01C;
  localparam logic [FRAME_OFS_W-1:0] OFS_FILL        = 12'h020;
  localparam logic [FRAME_OFS_W-1:0] OFS_TRIGGER     = 12'h024;
  localparam logic [FRAME_OFS_W-1:0] OFS_BASE_LO     = 12'h028;
  localparam logic [FRAME_OFS_W-1:0] OFS_BASE_HI     = 12'h02C;
  localparam logic [FRAME_OFS_W-1:0] OFS_SIZE        = 12'h030;
  localparam logic [FRAME_OFS_W-1:0] OFS_AXI         = 12'h034;
  localparam logic [FRAME_OFS_W-1:0] OFS_ERR         = 12'h038;
  localparam logic [FRAME_OFS_W-1:0] OFS_ERR_ADDR_LO = 12'h03C;
  localparam logic [FRAME_OFS_W-1:0] OFS_ERR_ADDR_HI = 12'h040;

  // MSINK_CTRL fields
  localparam int unsigned CTRL_EN_BIT   = 0;
  localparam int unsigned CTRL_MODE_LSB = 1;
  localparam int unsigned CTRL_STOP_BIT = 3;
  // MSINK_STATUS fields
  localparam int unsigned STATUS_CAPTURING   = 0;
  localparam int unsigned STATUS_WRAPPED     = 1;
  localparam int unsigned STATUS_TRIGGERED   = 2;
  localparam int unsigned STATUS_STOPPED     = 3;
  localparam int unsigned STATUS_THRESH      = 4;
  localparam int unsigned STATUS_TRIG_ON_WRAP = 5;
  localparam int unsigned STATUS_BUSY        = 6;
  localparam int unsigned STATUS_STOP_PEND   = 7;
  localparam int unsigned STATUS_BUS_ERR     = 8;
  localparam int unsigned STATUS_CODE_LSB    = 9;
  localparam int unsigned STATUS_PROT_ERR    = 12;
  // MSINK_TRIG_PTR wrapped flag
  localparam int unsigned TRIG_WRAP_BIT = 31;
  // MSINK_TRIGGER field: write 1 to trigger
  localparam int unsigned TRIGGER_BIT = 0;
  // MSINK_AXI fields
  localparam int unsigned AXI_CACHE_LSB = 0;
  localparam int unsigned AXI_PROT_LSB  = 4;
  localparam int unsigned AXI_QOS_LSB   = 8;
  localparam logic [AXI_CACHE_W-1:0] RESET_CACHE = 4'b0011;  // normal non-cacheable bufferable
  localparam logic [AXI_PROT_W-1:0]  RESET_PROT  = 3'b010;   // unprivileged, non-secure, data
  localparam logic [AXI_QOS_W-1:0]   RESET_QOS   = 4'd0;
  // MSINK_ERR fields
  localparam int unsigned ERR_BIT        = 0;
  localparam int unsigned ERR_RESP_LSB   = 1;
  localparam int unsigned ERR_PROT_BIT   = 3;   // protocol error (W1C)
  localparam int unsigned ERR_PROT_CAUSE = 4;   // 1: BID not AWID; 0: no burst outstanding
  localparam int unsigned ERR_PROT_RESP  = 5;   // [6:5] BRESP of the logged response
  localparam int unsigned ERR_PROT_BID   = 8;   // [15:8] BID of the logged response

  // verilog_format: on

  // A closed burst: where it lies in the ring and how much of its last beat is valid.
  typedef struct packed {
    logic [OFS_W-1:0]    ofs;        // ring offset of its first byte (block aligned or 0)
    logic [OFS_W-1:0]    end_ofs;    // ring offset after its last byte (0 at the ring's end)
    logic                end_wraps;  // it ends at the ring's end
    logic [NBEATS_W-1:0] nbeats;     // beats, 1..16
    logic                half;       // the last beat holds only its low 32 bits
  } burst_desc_t;

endpackage
