// idl_sys_src_pkg: register map, payload fields and event-queue entry of the system message
// source (idl_sys_src), as defined in doc/sys_src.rst and doc/stream.rst (System records).
package idl_sys_src_pkg;
  import idl_pkg::*;

  // verilog_format: off

  // ---------------------------------------------------------------------------------------
  // Frame 8 and payload fields
  // ---------------------------------------------------------------------------------------
  localparam logic [FRAME_OFS_W-1:0] SOFS_CTRL        = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] SOFS_SYNC_PERIOD = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] SOFS_STATUS      = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] SOFS_DROP_COUNT  = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] SOFS_STIM1       = 12'h010;
  localparam logic [FRAME_OFS_W-1:0] SOFS_STIM2       = 12'h014;
  localparam logic [FRAME_OFS_W-1:0] SOFS_STIM3       = 12'h018;
  localparam logic [FRAME_OFS_W-1:0] SOFS_STIM4       = 12'h01C;
  localparam int unsigned SPER_W        = 24;       // SYS_SYNC_PERIOD width
  localparam logic [SPER_W-1:0] RST_SYNC_PERIOD = 24'd65536;
  localparam int unsigned STIM_BYTES    = 4;
  localparam int unsigned TST_W         = 4;        // trigger-unit state: SYNC byte [3:0]
  localparam int unsigned STIM_LEN_W    = 3;        // 1..4
  localparam int unsigned DROP_W        = 16;       // OVERFLOW payload count
  localparam int unsigned STAT_W        = 32;       // saturating status counters
  localparam int unsigned SQ_DEPTH      = 4;        // event queue entries
  localparam logic [3:0] RC_EVT_HALTED  = 4'd1;     // PKT_RUNCTL event codes
  localparam logic [3:0] RC_EVT_RESUMED = 4'd2;

  // One entry of the system source's event queue: the events of one system cycle.
  typedef struct packed {
    logic                      ovf;         // OVERFLOW, count in data[15:0], then SYNC
    logic                      sync;        // SYNC (enable, periodic)
    logic                      seq;         // PKT_SEQ with seq_byte
    logic                      trig;        // PKT_TRIGGER with trig_byte
    logic [2*MAX_CORES-1:0]    rc;          // bit 2 i: core i halted; 2 i + 1: resumed
    logic                      stim;        // PKT_SWSTIM, stim_len bytes of data
    logic                      flush;       // flush message last
    logic                      flush_sync;  // the flush message is a PKT_SYNC
    logic [7:0]                seq_byte;
    logic [7:0]                trig_byte;
    logic [TST_W-1:0]          tstate;      // SYNC byte
    logic [STIM_LEN_W-1:0]     stim_len;
    logic [STIM_BYTES*8-1:0]   data;        // stimulus bytes or the OVERFLOW count
    logic [TS_W-1:0]           ts;
  } sys_entry_t;

  // Message order inside one entry (bit positions of the pending-message vector).
  localparam int unsigned SM_OVF   = 0;
  localparam int unsigned SM_SYNC  = 1;
  localparam int unsigned SM_SEQ   = 2;
  localparam int unsigned SM_TRIG  = 3;
  localparam int unsigned SM_RC0   = 4;   // 4 .. 4 + 2 MAX_CORES - 1
  localparam int unsigned SM_STIM  = SM_RC0 + 2 * MAX_CORES;
  localparam int unsigned SM_FLUSH = SM_STIM + 1;
  localparam int unsigned SM_NUM   = SM_FLUSH + 1;

  // verilog_format: on

endpackage
