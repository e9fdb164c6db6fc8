// tsl_link_model: the two die-to-die wires of the timestamp link, leader outputs to follower
// inputs (doc/ts_link.rst, Assumptions). Each wire is a transport delay: a change of the
// input appears at the output lat_ps (+ skew_ps on the data wire) plus a random jitter of
// 0 to jit_ps later, drawn per change, so the two wires differ by at most skew_ps + jit_ps
// (the bench keeps that under one trace period, the page's assumption). Changes on one wire
// are at least four leader cycles apart, so a jitter under one cycle never reorders them.
// CRC-error injection: with flip_frame >= 0, bit flip_bit (1..70; 71, sent first, cannot be
// chosen) of frame number flip_frame (counted from 0 since the model was armed after reset),
// and likewise flip_bit2 of flip_frame2, is inverted on the data wire for that bit's whole
// eight cycles; frames are found on the leader side (a rising strobe at least 16 leader cycles
// after the previous one), counting the strobe's falling edges (each one starts the next bit).
// The strobe delay last used is recorded.
// Late resolution of a metastable first synchronizer flop (the bench's stand-in: no flop of
// the simulation goes metastable): with meta_pct > 0, each change of each wire is, with
// probability meta_pct %, drawn per change, delayed by meta_ps more (one follower trace
// period), so the follower's first synchronizer stage takes it one cycle later than the
// wire delay alone would give. Changes on one wire stay in order (four leader cycles apart,
// against under one cycle of jitter plus this cycle). The extra delays are counted per wire
// and for the strobe's reference edges (a rise GAP_CYCLES or more after the previous one).
module tsl_link_model (
  input  logic lclk_i,     // leader trace clock (frame detection)
  input  logic strobe_i,   // leader ts_link_strobe_o
  input  logic data_i,     // leader ts_link_data_o
  output logic strobe_o,   // to the follower's ts_link_strobe_i
  output logic data_o      // to the follower's ts_link_data_i
);
  // Every clock of the bench has its edges on whole picoseconds; the wires change half a
  // picosecond off them, so a change never falls in the time step of a follower edge (where
  // the order of the change and the flop's sampling would be a simulator race, seen by the
  // synchronizer's checker as a sample other than the preponed value).
  timeunit 1ps; timeprecision 100fs;
  int unsigned lat_ps = 9000;  // wire delay of the strobe
  int          skew_ps = 0;    // extra delay of the data wire (may be negative)
  int unsigned jit_ps = 0;     // jitter per change, uniform 0 .. jit_ps - 1
  int          flip_frame = -1;  // frame whose bit is inverted (-1: none)
  int unsigned flip_bit = 20;    // bit of that frame (1..70; 71, MARK's first bit, is not)
  int          flip_frame2 = -1;  // a second frame to corrupt, and its bit
  int unsigned flip_bit2 = 20;
  int unsigned n_flipped = 0;    // frames corrupted so far
  bit          armed = 0;        // frames are counted (set by the bench after reset)
  int unsigned meta_ps = 0;      // extra delay of a late-resolved change (a follower period)
  int unsigned meta_pct = 0;     // chance of that per change, percent
  int unsigned n_meta_s = 0;     // strobe changes delayed by meta_ps
  int unsigned n_meta_d = 0;     // data changes delayed by meta_ps
  int unsigned n_chg_s = 0;      // strobe changes
  int unsigned n_chg_d = 0;      // data changes
  int unsigned n_ref = 0;        // reference edges (armed)
  int unsigned n_ref_meta = 0;   // of them delayed by meta_ps
  bit          ref_meta[$];      // per reference edge since armed: delayed by meta_ps

  // Frame tracking on the leader side
  int          frame_no = -1;  // frame being sent (-1: none yet)
  int unsigned falls;        // falling strobe edges since the frame's first rising edge
  logic        flip;         // the data wire is inverted now
  logic        data_x;       // data after the injection
  bit [31:0]   rng = 32'h6b43_a9b5;

  function automatic int unsigned jitter();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return (jit_ps == 0) ? 0 : rng % jit_ps;
  endfunction

  // One draw per change: 1 with probability meta_pct %.
  function automatic bit late();
    if (meta_pct == 0) return 0;  // no draw: the jitter sequence stays that of other runs
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng % 100 < meta_pct;
  endfunction

  function void clear_frames();
    frame_no = -1;
    n_flipped = 0;
  endfunction

  initial falls = 0;

  // Leader cycles counted on its clock; a rising strobe GAP_CYCLES or more after the previous
  // one starts a frame. Falling edges are counted at the edge itself, in the time step in
  // which the leader changes the data wire, so the inversion starts and ends with the bit.
  longint unsigned lcyc = 0;
  longint unsigned last_rise = 0;
  always @(posedge lclk_i) lcyc <= lcyc + 1;
  always @(posedge strobe_i) begin
    if (!armed) begin
      // before the bench arms the model (reset): nothing counts
    end else if (frame_no < 0 || lcyc - last_rise >= tsl_pkg::GAP_CYCLES) begin
      frame_no++;
      falls = 0;
    end
    last_rise = lcyc;
  end
  always @(negedge strobe_i) if (armed) falls++;

  // The bit after the falls-th falling edge is bit 71 - falls of the frame (bit 71 first).
  always_comb begin
    flip = (falls >= 1) && (falls < 72) &&
           (((flip_frame >= 0) && (frame_no == flip_frame) &&
             (71 - int'(falls) == int'(flip_bit))) ||
            ((flip_frame2 >= 0) && (frame_no == flip_frame2) &&
             (71 - int'(falls) == int'(flip_bit2))));
    data_x = data_i ^ flip;
  end

  always @(posedge flip) n_flipped++;

  initial begin
    strobe_o = 1'b0;
    data_o = 1'b0;
  end

  // One delayed copy per time step and wire: a second change in the same time step (the
  // inversion starting or ending with the data change of the bit) updates the value that the
  // copy already scheduled will apply, so a zero-width glitch never becomes two copies with
  // different jitters, whose order could leave the wrong value on the wire.
  localparam int unsigned SLOTS = 64;  // copies in flight, far more than the wire holds
  time last_strobe_dly;
  logic s_val[SLOTS];
  logic d_val[SLOTS];
  int unsigned s_n = 0;
  int unsigned d_n = 0;
  time s_t = 0;
  time d_t = 0;
  longint unsigned s_rise_cyc = 0;  // leader cycle of the last rising strobe change
  bit s_any_rise = 0;

  always @(strobe_i) begin
    if (s_n != 0 && $time == s_t) begin
      s_val[s_n%SLOTS] = strobe_i;
    end else begin
      automatic bit m = late();
      automatic time d = lat_ps + jitter() + (m ? meta_ps : 0);
      automatic int unsigned j;
      n_chg_s++;
      if (m) n_meta_s++;
      if (strobe_i === 1'b1 && armed) begin
        if (!s_any_rise || lcyc - s_rise_cyc >= tsl_pkg::GAP_CYCLES) begin
          n_ref++;
          if (m) n_ref_meta++;
          ref_meta.push_back(m);
        end
        s_rise_cyc = lcyc;
        s_any_rise = 1;
      end
      s_n++;
      j = s_n % SLOTS;
      s_val[j] = strobe_i;
      s_t = $time;
      last_strobe_dly = d;
      fork
        begin
          #(real'(d) + 0.5);
          strobe_o = s_val[j];
        end
      join_none
    end
  end

  always @(data_x) begin
    if (d_n != 0 && $time == d_t) begin
      d_val[d_n%SLOTS] = data_x;
    end else begin
      automatic bit m = late();
      automatic time d = time'(int'(lat_ps) + skew_ps) + jitter() + (m ? meta_ps : 0);
      automatic int unsigned j;
      n_chg_d++;
      if (m) n_meta_d++;
      d_n++;
      j = d_n % SLOTS;
      d_val[j] = data_x;
      d_t = $time;
      fork
        begin
          #(real'(d) + 0.5);
          data_o = d_val[j];
        end
      join_none
    end
  end
endmodule
