// tsl_frame_mon: decoder and checker of a leader's link outputs, on the leader's trace clock
// (doc/ts_link.rst, Bit timing, Frame, Period). Between frames strobe and data are 0; inside
// a frame every bit is eight cycles, strobe 0 for four and 1 for four, data changing only in
// cycle 0; MARK is 0xA5, CRC is CRC-16/CCITT-FALSE of COUNT, and COUNT is the leader's count
// (count_i, the count register) in the cycle in which the strobe is first 1; consecutive
// reference edges are exp_period cycles apart while exp_period is nonzero. Every decoded frame
// is queued (count, time of its reference edge) for the scoreboard. Any violation fails the
// test at once.
// Subsystem stop of the leader die (stop_i, the generator's stop_i; doc/ts_link.rst, Stop and
// wake, and Microarchitecture, Restart): stop_i rises at the stop decision edge, the last edge
// of the gated trace clock, so the sample after it is still checked; from the next one on the
// outputs and the count hold (checked) until stop_i falls at the exit edge E. A frame in
// progress at the stop is cut: it is queued (its COUNT is the count at its reference edge) and
// recorded in f_cut. The wake restarts the period at edge E + 1, so the next reference edge is
// cycle E + 1 + P + 5 (checked exactly); the cycles E and E + 1 are not checked (the outputs
// may still show the held values, then drop to 0).
module tsl_frame_mon (
  input logic        clk_i,     // leader trace clock
  input logic        strobe_i,  // leader ts_link_strobe_o
  input logic        data_i,    // leader ts_link_data_o
  input logic [47:0] count_i,   // leader count register
  input logic        stop_i     // leader's subsystem stopped (generator stop_i), 0 for a model
);
  import tsl_pkg::*;
  string       name = "leader";
  int unsigned exp_period = 0;   // expected reference-edge spacing (0: not checked)
  logic [47:0] f_count[$];       // COUNT of each frame
  time         f_tref[$];        // time of each frame's reference edge (leader edge)
  int unsigned n_frames = 0;
  bit          armed = 0;        // set by the bench after reset
  bit          f_cut[int];       // frames cut by a stop of the leader
  int unsigned n_cut = 0;
  int unsigned n_stops = 0;
  longint      stop_cyc = -1;    // cycle of the last stop decision (cycles since armed)
  longint      exit_cyc = -1;    // cycle E of the last exit
  longint      stop_pos = -1;    // cycles from the last reference edge to the last stop
  longint      exp_ref_cyc = -1; // the next reference edge's cycle after a wake (-1: none)
  logic        stop_q = 1'b0;
  int unsigned settle = 0;       // unchecked cycles left after an exit
  logic [47:0] held_count;

  logic        s_q;
  logic        d_q;
  bit          in_frame = 0;
  int unsigned cyc;              // cycles since the frame's reference edge
  int unsigned nbits;
  int unsigned ones = 0;         // cycles of data 1 outside a frame
  logic [71:0] sh;
  logic [47:0] ref_count;
  longint      last_ref_cyc = -1;
  longint      cycles = 0;

  function automatic void fail(string why);
    $display("TEST FAILED: %0t %s link: %s", $time, name, why);
    $fatal(1);
  endfunction

  initial begin
    s_q = 1'b0;
    d_q = 1'b0;
  end

  // The frame's 72 bits are in: check and queue it.
  function automatic void finish();
    in_frame = 0;
    ones = 0;
    if (sh[71:64] != MARK) fail($sformatf("MARK %02h", sh[71:64]));
    if (sh[63:16] != ref_count)
      fail($sformatf("COUNT %012h, leader count at the reference edge %012h", sh[63:16], ref_count
           ));
    if (sh[15:0] != crc16(sh[63:16]))
      fail($sformatf("CRC %04h, expected %04h", sh[15:0], crc16(sh[63:16])));
    f_count.push_back(sh[63:16]);
    n_frames++;
  endfunction

  // Registers of the leader's trace clock, sampled half a cycle after its edge.
  always @(negedge clk_i)
    if (armed) begin
      cycles++;
      if (strobe_i === 1'bx || data_i === 1'bx) fail("strobe or data unknown");
      if (stop_i === 1'b1 && stop_q !== 1'b1) begin
        // Stop decision edge: its sample is an ordinary one (below); the hold starts after.
        n_stops++;
        stop_cyc = cycles;
        stop_pos = (last_ref_cyc >= 0) ? cycles - last_ref_cyc : -1;
        held_count = count_i;
      end
      if (stop_i === 1'b1 && stop_q === 1'b1) begin
        if (strobe_i !== s_q || data_i !== d_q) fail("link outputs changed while stopped");
        if (count_i !== held_count) fail("count changed while stopped");
        // A stop after the last bit's rising strobe cuts nothing: the follower has all 72.
        if (in_frame && nbits == FRAME_BITS) begin
          finish();
        end else if (in_frame) begin
          in_frame = 0;
          f_cut[f_count.size()] = 1;
          f_count.push_back(ref_count);
          n_cut++;
        end
      end else if (stop_i !== 1'b1 && stop_q === 1'b1) begin
        exit_cyc = cycles;
        exp_ref_cyc = cycles + 1 + ((exp_period != 0) ? exp_period : PERIOD_MIN) + 5;
        last_ref_cyc = -1;
        settle = 1;
        ones = 0;
      end else if (settle != 0) begin
        settle--;
      end else if (!in_frame) begin
        if (strobe_i === 1'b1) begin
          // Bit 0's cycle 4: the reference edge. Its data is MARK[7] since cycle 0.
          in_frame = 1;
          cyc = 0;
          nbits = 1;
          sh = {71'b0, data_i};
          ref_count = count_i;
          if (d_q !== 1'b1) fail("data not 1 in the cycles before the first strobe");
          if (exp_period != 0 && last_ref_cyc >= 0 && cycles - last_ref_cyc != exp_period)
            fail($sformatf(
                 "reference edges %0d cycles apart, expected %0d", cycles - last_ref_cyc, exp_period
                 ));
          if (exp_ref_cyc >= 0 && cycles != exp_ref_cyc)
            fail($sformatf(
                 "first reference edge after the wake %0d cycles after the exit edge, expected %0d",
                 cycles - exit_cyc,
                 exp_ref_cyc - exit_cyc
                 ));
          exp_ref_cyc = -1;
          last_ref_cyc = cycles;
          f_tref.push_back($time);
        end else if (data_i === 1'b1) begin
          // Data ahead of a frame is 1 for exactly the four cycles before the strobe.
          ones++;
          if (ones > 4) fail("data 1 between frames");
        end else begin
          ones = 0;
        end
      end else begin
        cyc++;
        // Cycle c of bit b = (cyc + 4) / 8, in-bit cycle (cyc + 4) % 8
        if (strobe_i !== (((cyc + 4) % BIT_CYCLES) >= 4))
          fail($sformatf("strobe %b in cycle %0d of bit %0d", strobe_i, (cyc + 4) % 8, (cyc + 4) / 8
               ));
        if (((cyc + 4) % BIT_CYCLES) != 0 && data_i !== d_q && (cyc + 4) / 8 < FRAME_BITS)
          fail($sformatf("data changed in cycle %0d of bit %0d", (cyc + 4) % 8, (cyc + 4) / 8));
        if (((cyc + 4) % BIT_CYCLES) == 4 && (cyc + 4) / 8 < FRAME_BITS) begin
          sh = {sh[70:0], data_i};
          nbits++;
        end
        if (nbits == FRAME_BITS && (cyc + 4) % BIT_CYCLES == 7) finish();
      end
      s_q = strobe_i;
      d_q = data_i;
      stop_q = stop_i;
    end
endmodule
