// idl_axi_tracker_pkg: widths and helper functions of the outstanding tracker
// (idl_axi_tracker and its read and write tables, doc/axi_tracker.rst). The event widths
// shared with the bus encoder and the performance monitor are in idl_pkg.
package idl_axi_tracker_pkg;
  import idl_pkg::*;

  localparam int unsigned SEQ_W = 5;  // AW sequence number of a write waiting for data
  localparam int unsigned UNTRK_W = 8;  // outstanding untracked transactions, saturating
  localparam int unsigned AWWAIT_W = 8;  // AWs waiting for their data burst, saturating
  localparam int unsigned LOST_W = 8;  // early data bursts past the bound, saturating
  localparam int unsigned UT_MIN = 4;  // fewest IDs the untracked-ID table counts
  localparam int unsigned WRAPS_W = 2;  // time-base wraps since allocation, saturating
  localparam int unsigned BEAT_BYTES_W = 4;  // bytes of one 64-bit beat, 0..8
  // Widths of the address-filter outputs, as idl_axi_evt_if declares them (TRK_ENT_MAX,
  // TRK_CNT_W); idl_axi_tracker checks them at elaboration.
  localparam int unsigned TRK_ENT_MAX = 16;  // entry vectors (MAX_OUTSTANDING at most)
  localparam int unsigned TRK_CNT_W = 8;  // write-data order counts, saturating

  // Bytes of the first beat and of a later beat of a read burst (doc/axi_tracker.rst,
  // Definitions): S = 2^size (8 for a size wider than the bus), a = addr mod S.
  function automatic logic [BEAT_BYTES_W-1:0] beat_full(input logic [AXI_SIZE_W-1:0] size);
    logic [BEAT_BYTES_W-1:0] s;
    unique case (size)
      3'd0: s = 4'd1;
      3'd1: s = 4'd2;
      3'd2: s = 4'd4;
      default: s = 4'd8;
    endcase
    return s;
  endfunction

  function automatic logic [BEAT_BYTES_W-1:0] beat_first(input logic [AXI_SIZE_W-1:0] size,
                                                         input logic [2:0] addr_lo);
    logic [BEAT_BYTES_W-1:0] s;
    logic [BEAT_BYTES_W-1:0] a;
    s = beat_full(size);
    a = {1'b0, addr_lo} & (s - 4'd1);
    return s - a;
  endfunction

  // Strobe bits set in one write beat.
  function automatic logic [BEAT_BYTES_W-1:0] strb_count(input logic [AXI_STRB_W-1:0] strb);
    logic [BEAT_BYTES_W-1:0] n;
    n = '0;
    for (int unsigned b = 0; b < AXI_STRB_W; b++) begin
      n = n + BEAT_BYTES_W'(strb[b]);
    end
    return n;
  endfunction

  // Byte count plus one beat, saturating at the count's maximum.
  function automatic logic [TXN_BYTES_W-1:0] bytes_add(input logic [TXN_BYTES_W-1:0] acc,
                                                       input logic [BEAT_BYTES_W-1:0] beat);
    logic [TXN_BYTES_W:0] sum;
    sum = {1'b0, acc} + (TXN_BYTES_W + 1)'(beat);
    return sum[TXN_BYTES_W] ? '1 : sum[TXN_BYTES_W-1:0];
  endfunction

  // Latency from the start time and the wrap count of the time base: the wrap count is the
  // number of cycles with the time base at its maximum from allocation (included) to now
  // (excluded), saturating at 2.
  function automatic logic [TXN_LAT_W-1:0] lat_calc(input logic [TXN_LAT_W-1:0] now,
                                                    input logic [TXN_LAT_W-1:0] start,
                                                    input logic [WRAPS_W-1:0] wraps);
    logic [TXN_LAT_W-1:0] d;
    d = now - start;
    if ((wraps == '0) || ((wraps == WRAPS_W'(1)) && (now < start))) begin
      return d;
    end
    return '1;
  endfunction

  // A read's burst response is its first beat response other than OKAY (EXOKAY included),
  // else OKAY: once a beat has given one, later beats do not change it.
  function automatic logic resp_held(input logic [AXI_RESP_W-1:0] resp);
    return (resp != AXI_RESP_OKAY);
  endfunction

endpackage
