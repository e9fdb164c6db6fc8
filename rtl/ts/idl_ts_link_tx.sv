// idl_ts_link_tx: leader transmitter of the cross-die timestamp link (doc/ts_link.rst).
// Function: a period counter starts a frame every max(period_i, 1024) cycles; a frame is 72
//   bits (marker 0xA5, the 48-bit count, CRC-16/CCITT-FALSE of the count computed serially),
//   one bit per 8 cycles, data from cycle 0 of a bit, strobe 1 in cycles 4 to 7.
// Latency: the period counter is 0 in the cycle after a restart edge; when it reads
//   PERIOD - 1 the frame's bit counters start at the next edge and the output registers show
//   bit 0 one cycle later, so the reference edge (strobe_o first 1) is in the cycle in which
//   the period counter reads 5, PERIOD + 5 cycles after the restart edge's cycle and then
//   every PERIOD cycles. COUNT is ts_i in that cycle.
// Handshakes: none. restart_i (mode change or wake) or en_i low aborts a frame; both outputs
//   are 0 from the next cycle.
module idl_ts_link_tx
  import idl_ts_link_pkg::*;
(
  // clock and reset (trace domain)
  input  logic                         clk_i,      // trace clock
  input  logic                         rst_ni,     // synchronous reset, active low
  // control
  input  logic                         en_i,       // TSL_CTRL.MODE is leader
  input  logic                         restart_i,  // mode written or wake: period restarts
  input  logic [PERIOD_W-1:0]          period_i,   // TSL_PERIOD
  input  logic [idl_pkg::TS_W-1:0]     ts_i,       // the count register
  // link outputs (registered)
  output logic                         strobe_o,   // bit strobe
  output logic                         data_o      // bit data
);

  localparam logic [BIT_IDX_W-1:0] LAST_MARK = BIT_IDX_W'(MARK_BITS - 1);
  localparam logic [BIT_IDX_W-1:0] LAST_COUNT = BIT_IDX_W'(MARK_BITS + COUNT_BITS - 1);
  localparam logic [BIT_IDX_W-1:0] LAST_BIT = BIT_IDX_W'(FRAME_BITS - 1);
  localparam logic [PERIOD_W-1:0] PMIN = PERIOD_W'(PERIOD_MIN);

  logic [PERIOD_W-1:0]    per_q;      // period counter
  logic [PERIOD_W-1:0]    per_d;
  logic [PERIOD_W-1:0]    plim_q;     // max(period_i, 1024) - 1, registered
  logic                   start;      // a frame starts at this edge
  logic                   act_q;      // frame in progress
  logic                   act_d;
  logic [BIT_CYC_W-1:0]   cyc_q;      // cycle within the bit
  logic [BIT_IDX_W-1:0]   bit_q;      // bit index within the frame
  logic [BIT_IDX_W-1:0]   bit_d;
  logic                   bit_end;    // last cycle of a bit
  logic                   ref_q;      // the cycle of the reference edge
  logic [COUNT_BITS-1:0]  cnt_sh_q;   // COUNT, shifted out most significant bit first
  logic [COUNT_BITS-1:0]  cnt_sh_d;
  logic [CRC_BITS-1:0]    crc_q;      // CRC over COUNT, then shifted out
  logic [CRC_BITS-1:0]    crc_d;
  logic                   cur_bit;    // value of the bit being sent
  logic                   strobe_q;
  logic                   data_q;

  // ---- period counter --------------------------------------------------------------------
  assign start = en_i & ~restart_i & (per_q >= plim_q);

  always_comb begin
    per_d = per_q + PERIOD_W'(1);
    if (!en_i || restart_i || start) begin
      per_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      per_q  <= '0;
      plim_q <= PMIN - PERIOD_W'(1);
    end else begin
      per_q  <= per_d;
      plim_q <= ((period_i < PMIN) ? PMIN : period_i) - PERIOD_W'(1);
    end
  end

  // ---- bit and cycle counters --------------------------------------------------------------
  assign bit_end = (cyc_q == BIT_CYC_W'(BIT_CYCLES - 1));

  always_comb begin
    act_d = act_q;
    bit_d = bit_q;
    if (!en_i || restart_i) begin
      act_d = 1'b0;
    end else if (start) begin
      act_d = 1'b1;
      bit_d = '0;
    end else if (act_q && bit_end) begin
      if (bit_q == LAST_BIT) begin
        act_d = 1'b0;
        bit_d = '0;
      end else begin
        bit_d = bit_q + BIT_IDX_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      act_q <= 1'b0;
      bit_q <= '0;
      cyc_q <= '0;
      ref_q <= 1'b0;
    end else begin
      act_q <= act_d;
      bit_q <= bit_d;
      cyc_q <= (act_q && !start) ? cyc_q + BIT_CYC_W'(1) : '0;
      ref_q <= act_q & (bit_q == '0) & (cyc_q == BIT_CYC_W'(STROBE_CYC)) & en_i & ~restart_i;
    end
  end

  // ---- frame contents ---------------------------------------------------------------------
  always_comb begin
    cnt_sh_d = cnt_sh_q;
    crc_d    = crc_q;
    if (start) begin
      crc_d = CRC_INIT;
    end else if (ref_q) begin
      cnt_sh_d = ts_i;
    end else if (act_q && bit_end && bit_q > LAST_MARK) begin
      if (bit_q <= LAST_COUNT) begin
        cnt_sh_d = {cnt_sh_q[COUNT_BITS-2:0], 1'b0};
        crc_d    = crc_step(crc_q, cnt_sh_q[COUNT_BITS-1]);
      end else begin
        crc_d = {crc_q[CRC_BITS-2:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cnt_sh_q <= '0;
      crc_q    <= CRC_INIT;
    end else begin
      cnt_sh_q <= cnt_sh_d;
      crc_q    <= crc_d;
    end
  end

  always_comb begin
    if (bit_q <= LAST_MARK) begin
      cur_bit = MARK[LAST_MARK[2:0]-bit_q[2:0]];
    end else if (bit_q <= LAST_COUNT) begin
      cur_bit = cnt_sh_q[COUNT_BITS-1];
    end else begin
      cur_bit = crc_q[CRC_BITS-1];
    end
  end

  // ---- output registers ---------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      strobe_q <= 1'b0;
      data_q   <= 1'b0;
    end else begin
      strobe_q <= act_q & en_i & ~restart_i & (cyc_q >= BIT_CYC_W'(STROBE_CYC));
      data_q   <= act_q & en_i & ~restart_i & cur_bit;
    end
  end

  assign strobe_o = strobe_q;
  assign data_o   = data_q;

endmodule
