// tsl_pkg: constants and functions of the cross-die timestamp link bench, typed from
// doc/ts_link.rst (Bit timing, Frame, Follower correction, Registers (frame 1)) and
// doc/registers.rst (frame 0). The bench's link decoder, behavioural leader and scoreboard
// use these, never the design's package.
package tsl_pkg;
  localparam int unsigned BIT_CYCLES = 8;  // leader trace cycles per bit
  localparam int unsigned FRAME_BITS = 72;  // MARK 8, COUNT 48, CRC 16
  localparam int unsigned GAP_CYCLES = 2 * BIT_CYCLES;  // no strobe edge: a frame starts
  localparam int unsigned RX_LAT = 3;  // TSL_RX_LAT: two synchronizer flops and edge register
  localparam int unsigned CHECK_CYCLES = 576;  // reference edge to the end of the frame
  localparam int unsigned PERIOD_MIN = 1024;  // smaller TSL_PERIOD values act as this
  localparam logic [7:0] MARK = 8'hA5;

  // Register addresses (frame 1 at 0x01000, frame 0 at 0x00000)
  localparam logic [16:0] A_TS_CTRL = 17'h01000;
  localparam logic [16:0] A_TS_VALUE_LO = 17'h01004;
  localparam logic [16:0] A_TS_VALUE_HI = 17'h01008;
  localparam logic [16:0] A_TS_LOAD_LO = 17'h0100C;
  localparam logic [16:0] A_TS_LOAD_HI = 17'h01010;
  localparam logic [16:0] A_TSL_CTRL = 17'h01020;
  localparam logic [16:0] A_TSL_PERIOD = 17'h01024;
  localparam logic [16:0] A_TSL_LATENCY = 17'h01028;
  localparam logic [16:0] A_TSL_LOCK = 17'h0102C;
  localparam logic [16:0] A_TSL_STATUS = 17'h01030;
  localparam logic [16:0] A_TSL_OFFSET = 17'h01034;
  localparam logic [16:0] A_TSL_CRC_ERR = 17'h01038;
  localparam logic [16:0] A_TSL_LOST = 17'h0103C;
  localparam logic [16:0] A_TSL_GOOD = 17'h01040;
  localparam logic [16:0] A_IRQ_STATUS = 17'h00020;
  localparam logic [16:0] A_IRQ_ENABLE = 17'h00024;
  localparam logic [16:0] A_ERR_STATUS = 17'h00028;
  localparam logic [16:0] A_FUN_CTRL = 17'h02000;
  localparam logic [16:0] A_SINK_CTRL = 17'h03000;
  localparam logic [16:0] A_ITE0_CTRL = 17'h10000;

  // TSL_CTRL.MODE and TSL_STATUS fields
  localparam logic [1:0] MODE_OFF = 2'd0;
  localparam logic [1:0] MODE_LEADER = 2'd1;
  localparam logic [1:0] MODE_FOLLOWER = 2'd2;
  localparam logic [1:0] ST_OFF = 2'd0;
  localparam logic [1:0] ST_SEARCH = 2'd1;
  localparam logic [1:0] ST_ACQUIRE = 2'd2;
  localparam logic [1:0] ST_LOCKED = 2'd3;
  localparam int unsigned STATUS_LOCKED_BIT = 4;
  localparam int unsigned STATUS_LOSS_BIT = 8;
  localparam logic [1:0] REASON_NONE = 2'd0;
  localparam logic [1:0] REASON_MISSING = 2'd1;
  localparam logic [1:0] REASON_OFFSET = 2'd2;
  localparam logic [1:0] REASON_WAKE = 2'd3;
  // Frame 0 ERR_STATUS: the timestamp-lock bit is the first free bit after [4] (the page
  // names the bit, doc/registers.rst gives its position)
  localparam int unsigned ERR_TSL_BIT = 5;
  localparam int unsigned IRQ_ERR_BIT = 2;

  // CRC-16/CCITT-FALSE over the six COUNT bytes, most significant byte first.
  function automatic logic [15:0] crc16(logic [47:0] count);
    logic [15:0] crc = 16'hFFFF;
    for (int b = 47; b >= 0; b--) begin
      logic fb = crc[15] ^ count[b];
      crc = {crc[14:0], 1'b0};
      if (fb) crc ^= 16'h1021;
    end
    return crc;
  endfunction

  // Counts are 48-bit and wrap (doc/timestamp.rst: samples never decrease except across a
  // load or the wrap): the difference a - b of two counts as a signed 48-bit value, so a
  // count just past the wrap is ahead of one just before it.
  function automatic longint sdiff48(logic [47:0] a, logic [47:0] b);
    logic [47:0] d = a - b;
    return longint'({{16{d[47]}}, d});
  endfunction

  // The 72 bits of a frame, bit 71 sent first.
  function automatic logic [71:0] frame_bits(logic [47:0] count);
    return {MARK, count, crc16(count)};
  endfunction
endpackage
