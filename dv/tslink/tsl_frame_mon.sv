// tsl_frame_mon: decoder and checker of a leader's link outputs, on the leader's trace clock
// (doc/ts_link.rst, Bit timing, Frame, Period). Between frames strobe and data are 0; inside
// a frame every bit is eight cycles, strobe 0 for four and 1 for four, data changing only in
// cycle 0; MARK is 0xA5, CRC is CRC-16/CCITT-FALSE of COUNT, and COUNT is the leader's count
// (count_i, the count register) in the cycle in which the strobe is first 1; consecutive
// reference edges are exp_period cycles apart while exp_period is nonzero. Every decoded frame
// is queued (count, time of its reference edge) for the scoreboard. Any violation fails the
// test at once.
module tsl_frame_mon (
  input logic        clk_i,     // leader trace clock
  input logic        strobe_i,  // leader ts_link_strobe_o
  input logic        data_i,    // leader ts_link_data_o
  input logic [47:0] count_i    // leader count register
);
  import tsl_pkg::*;
  string       name = "leader";
  int unsigned exp_period = 0;   // expected reference-edge spacing (0: not checked)
  logic [47:0] f_count[$];       // COUNT of each frame
  time         f_tref[$];        // time of each frame's reference edge (leader edge)
  int unsigned n_frames = 0;
  bit          armed = 0;        // set by the bench after reset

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

  // Registers of the leader's trace clock, sampled half a cycle after its edge.
  always @(negedge clk_i)
    if (armed) begin
      cycles++;
      if (strobe_i === 1'bx || data_i === 1'bx) fail("strobe or data unknown");
      if (!in_frame) begin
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
        if (nbits == FRAME_BITS && (cyc + 4) % BIT_CYCLES == 7) begin
          in_frame = 0;
          ones = 0;
          if (sh[71:64] != MARK) fail($sformatf("MARK %02h", sh[71:64]));
          if (sh[63:16] != ref_count)
            fail($sformatf(
                 "COUNT %012h, leader count at the reference edge %012h", sh[63:16], ref_count));
          if (sh[15:0] != crc16(sh[63:16]))
            fail($sformatf("CRC %04h, expected %04h", sh[15:0], crc16(sh[63:16])));
          f_count.push_back(sh[63:16]);
          n_frames++;
        end
      end
      s_q = strobe_i;
      d_q = data_i;
    end
endmodule
