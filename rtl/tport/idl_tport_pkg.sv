// idl_tport_pkg: register map, fields, reset values and pattern constants of the parallel
// trace port (doc/tport.rst). The replicator's filter registers live in the same frame.
package idl_tport_pkg;

  import idl_pkg::*;

  // verilog_format: off

  // ---------------------------------------------------------------------------------------
  // Frame 10 offsets (doc/tport.rst, Registers)
  // ---------------------------------------------------------------------------------------
  localparam logic [FRAME_OFS_W-1:0] TP_OFS_CTRL         = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] TP_OFS_STATUS       = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] TP_OFS_BYTES        = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] TP_OFS_SYNC_PERIOD  = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] TP_OFS_POST_COUNT   = 12'h010;
  localparam logic [FRAME_OFS_W-1:0] TP_OFS_PAT_COUNT    = 12'h014;
  localparam logic [FRAME_OFS_W-1:0] TP_OFS_TRIGGER      = 12'h018;
  localparam logic [FRAME_OFS_W-1:0] TP_OFS_CONFIG       = 12'h01C;
  localparam logic [FRAME_OFS_W-1:0] TP_OFS_FILTER0      = 12'h020;  // + 4 o, output o

  // TP_CTRL fields
  localparam int unsigned TP_CTRL_EN        = 0;
  localparam int unsigned TP_CTRL_STOP      = 1;
  localparam int unsigned TP_CTRL_CTL       = 2;
  localparam int unsigned TP_CTRL_TRIG_STOP = 3;
  localparam int unsigned TP_CTRL_WIDTH_LSB = 4;
  localparam int unsigned TP_WIDTH_W        = 3;   // log2 of the active pins
  localparam int unsigned TP_CTRL_PAT_EN    = 8;
  localparam int unsigned TP_CTRL_PAT_SEL_LSB = 9;
  localparam int unsigned TP_PAT_SEL_W      = 2;
  localparam int unsigned TP_CTRL_PAT_CONT  = 11;

  // TP_STATUS fields; bits [6:0] come from the port-domain snapshot
  localparam int unsigned TP_ST_ACTIVE     = 0;
  localparam int unsigned TP_ST_STOPPED    = 1;
  localparam int unsigned TP_ST_TRIGGERED  = 2;
  localparam int unsigned TP_ST_STOP_FLUSH = 3;
  localparam int unsigned TP_ST_STOP_TRIG  = 4;
  localparam int unsigned TP_ST_PAT_DONE   = 5;
  localparam int unsigned TP_ST_DRAINED    = 6;
  localparam int unsigned TP_SNAP_FLAGS_W  = 7;
  localparam int unsigned TP_ST_TP_ON      = 7;
  localparam int unsigned TP_ST_STOP_PEND  = 8;

  localparam int unsigned TP_PERIOD_W       = 20;     // TP_SYNC_PERIOD[19:0]
  localparam int unsigned TP_PERIOD_RESET   = 8192;   // bytes
  localparam int unsigned TP_PERIOD_MIN     = 64;     // bytes
  localparam int unsigned TP_BYTES_W        = 32;
  localparam int unsigned TP_FIFO_DEPTH     = 16;     // port FIFO words
  localparam int unsigned NUM_SRC_IDS       = 9;      // source numbers 0..8
  localparam int unsigned REPL_OUTS         = 3;      // on-chip sink, memory sink, port
  localparam int unsigned REPL_OUT_SRAM     = 0;
  localparam int unsigned REPL_OUT_MEM      = 1;
  localparam int unsigned REPL_OUT_TPORT    = 2;
  localparam logic [NUM_SRC_IDS-1:0] FILTER_RESET = '1;  // every source

  // ---------------------------------------------------------------------------------------
  // Continuous-framing patterns: TP_PAT_ONES bytes of 0xFF, then a terminator byte whose
  // bit 0 is 0. TP_PAT_ONES exceeds the longest 0xFF run of the funnel stream (the
  // timestamp and payload of one packet followed by one sync frame), doc/tport.rst.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned TP_PAT_ONES  = MAX_PKT_BYTES - PKT_HDR_BYTES + SYNC_FRAME_BYTES + 1;
  localparam int unsigned TP_PAT_BYTES = TP_PAT_ONES + 1;  // 48
  localparam logic [7:0] TP_TERM_SYNC  = 8'h02;  // alignment sync, data follows
  localparam logic [7:0] TP_TERM_IDLE  = 8'h04;  // data stops, fill words follow
  localparam logic [7:0] TP_TERM_TRIG  = 8'h08;  // trigger marker, data follows

  // Pattern generator selections (TP_CTRL.PAT_SEL)
  typedef enum logic [TP_PAT_SEL_W-1:0] {
    PAT_WALK1 = 2'd0,  // walking one
    PAT_WALK0 = 2'd1,  // walking zero
    PAT_AA55  = 2'd2,  // 0xAA pins on the rise beat, 0x55 on the fall beat
    PAT_FF00  = 2'd3   // all ones on the rise beat, all zeros on the fall beat
  } tp_pat_e;

  // Kind of the item the serializer holds (one port word or, in control-pin framing, one
  // idle or marker cycle)
  typedef enum logic [1:0] {
    ITEM_FILL = 2'd0,  // fill word or idle cycle: carries no trace data
    ITEM_DATA = 2'd1,  // data word from the FIFO
    ITEM_PAT  = 2'd2,  // pattern word (continuous framing)
    ITEM_MARK = 2'd3   // trigger marker cycle (control-pin framing)
  } tp_item_e;

  // verilog_format: on

  // Port words of one pattern at funnel width w_bits.
  function automatic int unsigned tp_pat_words(input int unsigned w_bits);
    return TP_PAT_BYTES / (w_bits / 8);
  endfunction

endpackage
