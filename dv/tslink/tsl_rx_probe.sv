// tsl_rx_probe: the follower's view of the link for the scoreboard. A rising strobe at the
// follower's pins after at least 16 leader cycles (40 ns at 400 MHz) without one is a frame's
// reference edge arriving: its time is queued, and the follower's count is sampled three
// follower trace periods and 1 ps later: the first follower edge after the arrival sets the
// first synchronizer flop, the second the second, the third the registered rise, and F is the
// count in the cycle that edge starts (doc/ts_link.rst, Follower correction and
// Microarchitecture, Reference-edge latch); that cycle always contains the instant three
// periods after the arrival. Without metastability (none is simulated) this F is exact
// unless the arrival falls on a follower edge (then the sampling may resolve either way).
// The frame is also decoded here, data sampled at each rising strobe (the page's four cycles
// of data stability either side of the edge, less the bench's skew and jitter of under one
// cycle): rx_ok tells whether MARK and CRC matched, so the scoreboard knows that what the
// follower received is what the link model meant to deliver. A frame cut short (the leader
// stopped: fewer than 72 bits before the next reference edge) is queued as not ok when the
// next frame arrives.
module tsl_rx_probe (
  input logic        strobe_i,   // follower's ts_link_strobe_i
  input logic        data_i,     // follower's ts_link_data_i
  input logic [47:0] fcount_i    // follower count register
);
  timeunit 1ps; timeprecision 1ps;
  real         tf_ps = 2500.0;   // follower trace period
  real         gap_ps = 40000.0;
  time         arr_t[$];         // arrival of each frame's reference edge
  logic [47:0] f_at[$];          // follower count three periods after it
  time         last_rise = 0;
  bit          any = 0;
  bit          armed = 0;        // set by the bench after reset
  bit          rx_ok[$];         // frame decoded at the follower's pins had MARK and CRC right
  logic [71:0] sh;
  int unsigned nbits = 0;

  always @(posedge strobe_i)
    if (armed) begin
      if (!any || real'($time - last_rise) >= gap_ps) begin
        if (any && nbits < tsl_pkg::FRAME_BITS) rx_ok.push_back(1'b0);
        arr_t.push_back($time);
        nbits = 0;
        fork
          begin
            #(longint'(3.0 * tf_ps) + 1);
            f_at.push_back(fcount_i);
          end
        join_none
      end
      any = 1;
      last_rise = $time;
      if (nbits < tsl_pkg::FRAME_BITS) begin
        sh = {sh[70:0], data_i};
        nbits++;
        if (nbits == tsl_pkg::FRAME_BITS)
          rx_ok.push_back(sh[71:64] == tsl_pkg::MARK && sh[15:0] == tsl_pkg::crc16(sh[63:16]));
      end
    end
endmodule
