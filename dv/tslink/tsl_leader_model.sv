// tsl_leader_model: behavioural leader of the timestamp link, written from doc/ts_link.rst
// (Bit timing, Frame, Period), for a follower die without a leader die. On its trace clock it
// keeps a 48-bit count (+1 per cycle; load_i loads it), and while en_i it sends a frame
// every period cycles (reference edge to reference edge, values below 1,024 act as 1,024):
// bit b of a frame occupies eight cycles, data set in cycle 0, strobe 0 in cycles 0 to 3 and
// 1 in cycles 4 to 7; COUNT is the count in the cycle in which the strobe is first 1 (both
// are registers set at the same edge); between frames strobe and data are 0. Outputs are
// registers of clk_i, like the design's.
module tsl_leader_model (
  input  logic        clk_i,     // leader trace clock
  input  logic        en_i,      // send frames (a rising en_i restarts the period)
  input  logic        load_i,    // load the count with load_val_i at this edge
  input  logic [47:0] load_val_i,
  input  logic [23:0] period_i,  // TSL_PERIOD
  output logic        strobe_o,  // ts_link_strobe
  output logic        data_o,    // ts_link_data
  output logic [47:0] count_o    // the leader's count register
);
  import tsl_pkg::*;
  int unsigned phase;      // cycle of the period, 0 at bit 0's cycle 0
  logic [71:0] word;       // frame being sent
  logic        en_q;

  initial begin
    strobe_o = 1'b0;
    data_o = 1'b0;
    count_o = 48'h0000_0123_4567;
    phase = 0;
    en_q = 1'b0;
    word = '0;
  end

  always @(posedge clk_i) begin
    automatic int unsigned per = (period_i < PERIOD_MIN) ? PERIOD_MIN : period_i;
    automatic int unsigned p;
    automatic logic [47:0] next_count = load_i ? load_val_i : count_o + 48'd1;
    p = (en_i && !en_q) ? 0 : phase;
    count_o <= next_count;
    if (!en_i) begin
      strobe_o <= 1'b0;
      data_o <= 1'b0;
    end else if (p < FRAME_BITS * BIT_CYCLES) begin
      automatic int unsigned b = p / BIT_CYCLES;
      automatic int unsigned c = p % BIT_CYCLES;
      automatic logic [71:0] w = word;
      if (p == 4) begin
        w = frame_bits(next_count);
        word <= w;
      end
      data_o <= (b == 0) ? MARK[7] : w[71-b];
      strobe_o <= (c >= 4);
    end else begin
      strobe_o <= 1'b0;
      data_o <= 1'b0;
    end
    phase <= (p + 1 >= per) ? 0 : p + 1;
    en_q <= en_i;
  end
endmodule
