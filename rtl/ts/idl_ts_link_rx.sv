// idl_ts_link_rx: follower receiver of the cross-die timestamp link (doc/ts_link.rst).
// Function: strobe and data pass through idl_sync_2ff; an edge register finds the rising
//   strobe edge; a rise after at least 16 quiet cycles starts a frame, whose 72 bits are
//   shifted in at the rises; the CRC of the 48 COUNT bits is computed serially and checked
//   with the marker at the 72nd bit. A gap of 16 cycles inside a frame ends it as bad.
// Latency: rise_q is 1 three edges after the leader's strobe register rises (two
//   synchronizer flops and the edge register, no wire delay or metastability): TSL_RX_LAT.
//   f_o is the own count (ts_i) in the cycle in which rise_q is 1 for bit 0 (ref_o is 1 in
//   that cycle); good_o or bad_o is a one-cycle pulse two cycles after the 72nd rise_q (bad_o
//   also in the cycle after a gap inside a frame).
// Handshakes: none; count_o and f_o hold from good_o until the next frame starts.
module idl_ts_link_rx
  import idl_ts_link_pkg::*;
(
  // clock and reset (trace domain)
  input  logic                      clk_i,      // trace clock
  input  logic                      rst_ni,     // synchronous reset, active low
  // control
  input  logic                      en_i,       // TSL_CTRL.MODE is follower
  input  logic                      restart_i,  // mode written or wake: framing restarts
  input  logic [idl_pkg::TS_W-1:0]  ts_i,       // the own count register
  // link inputs (asynchronous)
  input  logic                      strobe_i,   // leader's strobe
  input  logic                      data_i,     // leader's data
  // frames
  output logic                      ref_o,      // reference edge: F latched this cycle
  output logic                      busy_o,     // a frame is being received
  output logic                      good_o,     // pulse: frame good
  output logic                      bad_o,      // pulse: frame bad (marker, CRC or gap)
  output logic [COUNT_BITS-1:0]     count_o,    // COUNT of the good frame
  output logic [idl_pkg::TS_W-1:0]  f_o         // own count at its reference edge
);

  localparam logic [BIT_IDX_W-1:0] LAST_MARK = BIT_IDX_W'(MARK_BITS - 1);
  localparam logic [BIT_IDX_W-1:0] LAST_COUNT = BIT_IDX_W'(MARK_BITS + COUNT_BITS - 1);
  localparam logic [BIT_IDX_W-1:0] LAST_BIT = BIT_IDX_W'(FRAME_BITS - 1);
  localparam logic [GAP_W-1:0] GAP = GAP_W'(GAP_CYCLES);

  logic                   strobe_s;   // synchronized strobe
  logic                   data_s;     // synchronized data
  logic                   strobe_q;   // edge register
  logic                   rise_q;     // registered rising edge of the synchronized strobe
  logic                   dat_q;      // data sampled at that edge
  logic [GAP_W-1:0]       idle_q;     // cycles since the last rise, saturating at GAP
  logic [GAP_W-1:0]       idle_d;
  logic                   run;        // enabled and not restarting
  logic                   start;      // a rise after a gap: bit 0 of a frame
  logic                   take;       // a rise inside a frame: bits 1 to 71
  logic                   gap_end;    // a frame in progress reaches the gap
  logic                   in_q;       // frame in progress
  logic                   in_d;
  logic [BIT_IDX_W-1:0]   bit_q;      // index of the next bit
  logic [BIT_IDX_W-1:0]   bit_d;
  logic [FRAME_BITS-1:0]  sh_q;       // the frame's bits, first bit at the top
  logic [FRAME_BITS-1:0]  sh_d;
  logic [CRC_BITS-1:0]    crc_q;      // CRC over the COUNT bits received
  logic [CRC_BITS-1:0]    crc_d;
  logic                   last;       // the 72nd bit is taken this cycle
  logic                   done_q;     // frame complete: check in this cycle
  logic [idl_pkg::TS_W-1:0] f_q;
  logic                   good_q;
  logic                   bad_q;
  logic                   frame_ok;

  idl_sync_2ff #(
    .W        (2),
    .RESET_VAL(2'b00)
  ) u_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   ({strobe_i, data_i}),
    .q_o   ({strobe_s, data_s})
  );

  // ---- edge detect --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      strobe_q <= 1'b0;
      rise_q   <= 1'b0;
      dat_q    <= 1'b0;
    end else begin
      strobe_q <= strobe_s;
      rise_q   <= strobe_s & ~strobe_q;
      dat_q    <= data_s;
    end
  end

  // ---- framing ----------------------------------------------------------------------------
  assign run     = en_i & ~restart_i;
  assign start   = run & rise_q & ~in_q & (idle_q == GAP);
  assign take    = run & rise_q & in_q;
  assign last    = take & (bit_q == LAST_BIT);
  assign gap_end = run & in_q & ~rise_q & (idle_q == GAP - GAP_W'(1));

  always_comb begin
    idle_d = idle_q;
    if (!run || rise_q) begin
      idle_d = '0;
    end else if (idle_q != GAP) begin
      idle_d = idle_q + GAP_W'(1);
    end
  end

  always_comb begin
    in_d  = in_q;
    bit_d = bit_q;
    if (!run || gap_end || last) begin
      in_d = 1'b0;
    end else if (start) begin
      in_d  = 1'b1;
      bit_d = BIT_IDX_W'(1);
    end else if (take) begin
      bit_d = bit_q + BIT_IDX_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      idle_q <= '0;
      in_q   <= 1'b0;
      bit_q  <= '0;
      done_q <= 1'b0;
    end else begin
      idle_q <= idle_d;
      in_q   <= in_d;
      bit_q  <= bit_d;
      done_q <= last;
    end
  end

  // ---- shift register and CRC ---------------------------------------------------------------
  always_comb begin
    sh_d  = sh_q;
    crc_d = crc_q;
    if (start) begin
      sh_d  = {{(FRAME_BITS - 1) {1'b0}}, dat_q};
      crc_d = CRC_INIT;
    end else if (take) begin
      sh_d = {sh_q[FRAME_BITS-2:0], dat_q};
      if (bit_q > LAST_MARK && bit_q <= LAST_COUNT) begin
        crc_d = crc_step(crc_q, dat_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sh_q  <= '0;
      crc_q <= CRC_INIT;
    end else begin
      sh_q  <= sh_d;
      crc_q <= crc_d;
    end
  end

  // Reference-edge latch of the own count (datapath register, enabled by start).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      f_q <= '0;
    end else if (start) begin
      f_q <= ts_i;
    end
  end

  // ---- check ----------------------------------------------------------------------------
  assign frame_ok = (sh_q[FRAME_BITS-1-:MARK_BITS] == MARK) & (sh_q[CRC_BITS-1:0] == crc_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      good_q <= 1'b0;
      bad_q  <= 1'b0;
    end else begin
      good_q <= done_q & run & frame_ok;
      bad_q  <= (done_q & run & ~frame_ok) | gap_end;
    end
  end

  assign ref_o   = start;
  assign busy_o  = in_q | done_q | good_q | bad_q;
  assign good_o  = good_q;
  assign bad_o   = bad_q;
  assign count_o = sh_q[CRC_BITS+:COUNT_BITS];
  assign f_o     = f_q;

endmodule
