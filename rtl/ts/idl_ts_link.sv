// idl_ts_link: cross-die timestamp link of one generator (doc/ts_link.rst): the link
//   registers of frame 1 (0x020 to 0x040), the leader transmitter, the follower receiver, the
//   offset pipeline, the follower's lock state machine with its counts and missing-frame timer.
// Function: as leader, sends the count every TSL_PERIOD cycles. As follower, computes the
//   offset of every good frame and hands the correction to idl_ts_gen (corr_*: a forward step
//   or a pause), whose jump announcement applies it; pause_end_o ends a pause in progress.
// Latency: a correction is issued 7 cycles after the 72nd synchronized strobe edge of a good
//   frame (receiver 2, offset pipeline 5). A register write takes effect at the edge that
//   raises ack; a MODE change or wake_i restarts the link state at that edge.
// Handshakes: reg_* is the generator's decoded access: wr_i is one cycle per performed write,
//   hit_o and rdata_o are combinational from reg_addr_i (registered by the generator).
// Hazards: the missing-frame limit is decided only while no frame is being received, as a
//   frame is checked 576 cycles after its reference edge (doc/ts_link.rst, Lock).
module idl_ts_link
  import idl_ts_link_pkg::*;
(
  // clock and reset (trace domain)
  input  logic                              clk_i,        // trace clock
  input  logic                              rst_ni,       // synchronous reset, active low
  // register access, decoded by idl_ts_gen
  input  logic [idl_pkg::FRAME_OFS_W-1:0]   reg_addr_i,   // byte offset
  input  logic                              reg_wr_i,     // write performed this cycle
  input  logic [idl_pkg::REG_DATA_W-1:0]    reg_wdata_i,  // write data
  input  logic [idl_pkg::REG_STRB_W-1:0]    reg_wstrb_i,  // write strobes
  output logic                              reg_hit_o,    // reg_addr_i is a link register
  output logic [idl_pkg::REG_DATA_W-1:0]    reg_rdata_o,  // its value
  // generator
  input  logic                              wake_i,       // subsystem wake, one cycle
  input  logic [idl_pkg::TS_W-1:0]          ts_i,         // the count register
  output logic                              pause_end_o,  // end a pause in progress
  output logic                              corr_vld_o,   // correction, one cycle
  output logic                              corr_fwd_o,   // 1: step forward, 0: pause
  output logic [OFS_W-1:0]                  corr_amt_o,   // step or pause, cycles (> 0)
  // link pins
  output logic                              strobe_o,     // leader strobe (registered)
  output logic                              data_o,       // leader data (registered)
  input  logic                              strobe_i,     // follower strobe (asynchronous)
  input  logic                              data_i,       // follower data (asynchronous)
  // frame 0
  output logic                              loss_tgl_o    // toggles when the lock is lost
);
  import idl_pkg::REG_DATA_W;
  import idl_pkg::REG_STRB_W;
  import idl_pkg::TS_W;

  localparam logic [PERIOD_W-1:0] PMIN = PERIOD_W'(PERIOD_MIN);
  localparam int unsigned LOCK_W = 2 * TOL_W + LOST_MAX_W;  // TSL_LOCK fields

  logic [PERIOD_W-1:0]     wmask;       // bit mask of the written bytes (no field above 23)
  logic                    unused_strb;
  logic                    wr_ctrl;
  logic                    wr_status;
  // registers
  tsl_mode_e               mode_q;
  tsl_mode_e               mode_d;
  logic [PERIOD_W-1:0]     period_q;
  logic [LAT_W-1:0]        lat_q;
  logic [TOL_W-1:0]        tol_q;
  logic [TOL_W-1:0]        loss_tol_q;
  logic [LOST_MAX_W-1:0]   lost_max_q;
  logic [LOCK_W-1:0]       lock_w;      // TSL_LOCK after a write
  tsl_state_e              state_q;
  tsl_state_e              state_d;
  tsl_reason_e             reason_q;
  tsl_reason_e             reason_d;
  logic                    loss_q;      // TSL_STATUS.LOSS
  logic                    loss_tgl_q;
  logic [OFS_W-1:0]        offset_q;
  logic [ERRCNT_W-1:0]     crc_err_q;
  logic [ERRCNT_W-1:0]     lost_q;
  logic [GOOD_W-1:0]       good_cnt_q;
  // control
  logic                    mode_chg;    // MODE written with a new value
  logic                    restart;     // mode change or wake
  logic                    leader;
  logic                    follower;
  logic                    follower_d;
  // receiver and offset
  logic                    rx_ref;
  logic                    rx_busy;
  logic                    rx_good;
  logic                    rx_bad;
  logic [COUNT_BITS-1:0]   rx_count;
  logic [TS_W-1:0]         rx_f;
  logic                    ofs_vld;
  logic [OFS_W-1:0]        ofs_d;
  logic                    ofs_neg;
  logic [OFS_W-1:0]        ofs_mag;
  logic                    in_tol;      // |D| <= TOL
  logic                    over_loss;   // |D| > LOSS_TOL
  // missing frames
  logic [PERIOD_W-1:0]     period_eff;  // max(TSL_PERIOD, 1024)
  logic [TMO_W-1:0]        lim_q;       // PERIOD + PERIOD / 4
  logic [TMO_W-1:0]        since_ref_q; // cycles since the last reference edge
  logic [TMO_W-1:0]        since_ref_d;
  logic [TMO_W-1:0]        tmo_q;       // cycles since the last good reference edge
  logic [TMO_W-1:0]        tmo_d;
  logic                    miss;        // a missing frame, one cycle
  logic [LOST_MAX_W-1:0]   run_q;       // consecutive missing frames, saturating
  logic [LOST_MAX_W-1:0]   lost_max;    // LOST_MAX, 0 acts as 1
  logic                    loss_miss;   // lock lost by missing frames
  logic                    loss_ofs;    // lock lost by the offset
  logic                    loss_evt;

  // ---- register access ------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < PERIOD_W / 8; b++) begin
      wmask[8*b+:8] = {8{reg_wstrb_i[b]}};
    end
  end
  assign unused_strb = reg_wstrb_i[REG_STRB_W-1];

  assign wr_ctrl   = reg_wr_i & (reg_addr_i == OFS_TSL_CTRL) & reg_wstrb_i[0];
  assign wr_status = reg_wr_i & (reg_addr_i == OFS_TSL_STATUS) & reg_wstrb_i[1];
  assign lock_w    = ({lost_max_q, loss_tol_q, tol_q} & ~wmask[LOCK_W-1:0]) |
                     (reg_wdata_i[LOCK_W-1:0] & wmask[LOCK_W-1:0]);

  always_comb begin
    mode_d = mode_q;
    if (wr_ctrl) begin
      mode_d = tsl_mode_e'(reg_wdata_i[1:0]);
    end
  end

  assign mode_chg   = wr_ctrl & (mode_d != mode_q);
  assign restart    = mode_chg | wake_i;
  assign leader     = (mode_q == MODE_LEADER);
  assign follower   = (mode_q == MODE_FOLLOWER);
  assign follower_d = (mode_d == MODE_FOLLOWER);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q     <= MODE_OFF;
      period_q   <= PERIOD_RESET;
      lat_q      <= '0;
      tol_q      <= TOL_RESET;
      loss_tol_q <= LOSS_TOL_RESET;
      lost_max_q <= LOST_MAX_RESET;
    end else begin
      mode_q <= mode_d;
      if (reg_wr_i && reg_addr_i == OFS_TSL_PERIOD) begin
        period_q <= (period_q & ~wmask[PERIOD_W-1:0]) |
                    (reg_wdata_i[PERIOD_W-1:0] & wmask[PERIOD_W-1:0]);
      end
      if (reg_wr_i && reg_addr_i == OFS_TSL_LATENCY) begin
        lat_q <= (lat_q & ~wmask[LAT_W-1:0]) | (reg_wdata_i[LAT_W-1:0] & wmask[LAT_W-1:0]);
      end
      if (reg_wr_i && reg_addr_i == OFS_TSL_LOCK) begin
        tol_q      <= lock_w[7:0];
        loss_tol_q <= lock_w[15:8];
        lost_max_q <= lock_w[19:16];
      end
    end
  end

  always_comb begin
    reg_hit_o   = 1'b1;
    reg_rdata_o = '0;
    unique case (reg_addr_i)
      OFS_TSL_CTRL:    reg_rdata_o[1:0] = mode_q;
      OFS_TSL_PERIOD:  reg_rdata_o[PERIOD_W-1:0] = period_q;
      OFS_TSL_LATENCY: reg_rdata_o[LAT_W-1:0] = lat_q;
      OFS_TSL_LOCK:    reg_rdata_o[LOCK_W-1:0] = {lost_max_q, loss_tol_q, tol_q};
      OFS_TSL_STATUS: begin
        reg_rdata_o[ST_STATE_LSB+:2]  = state_q;
        reg_rdata_o[ST_LOCKED]        = (state_q == ST_LOCK);
        reg_rdata_o[ST_LOSS]          = loss_q;
        reg_rdata_o[ST_REASON_LSB+:2] = reason_q;
      end
      OFS_TSL_OFFSET:  reg_rdata_o = offset_q;
      OFS_TSL_CRC_ERR: reg_rdata_o[ERRCNT_W-1:0] = crc_err_q;
      OFS_TSL_LOST:    reg_rdata_o[ERRCNT_W-1:0] = lost_q;
      OFS_TSL_GOOD:    reg_rdata_o = good_cnt_q;
      default:         reg_hit_o = 1'b0;
    endcase
  end

  // ---- leader ---------------------------------------------------------------------------------
  idl_ts_link_tx u_tx (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .en_i     (leader),
    .restart_i(restart),
    .period_i (period_q),
    .ts_i     (ts_i),
    .strobe_o (strobe_o),
    .data_o   (data_o)
  );

  // ---- follower: receiver and offset ----------------------------------------------------------
  idl_ts_link_rx u_rx (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .en_i     (follower),
    .restart_i(restart),
    .ts_i     (ts_i),
    .strobe_i (strobe_i),
    .data_i   (data_i),
    .ref_o    (rx_ref),
    .busy_o   (rx_busy),
    .good_o   (rx_good),
    .bad_o    (rx_bad),
    .count_o  (rx_count),
    .f_o      (rx_f)
  );

  idl_ts_link_ofs u_ofs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(restart | ~follower),
    .vld_i  (rx_good),
    .count_i(rx_count),
    .f_i    (rx_f),
    .k_i    ((LAT_W + 1)'(lat_q) + (LAT_W + 1)'(RX_LAT)),
    .vld_o  (ofs_vld),
    .d_o    (ofs_d),
    .neg_o  (ofs_neg),
    .mag_o  (ofs_mag)
  );

  assign in_tol    = (ofs_mag[OFS_W-1:TOL_W] == '0) && (ofs_mag[TOL_W-1:0] <= tol_q);
  assign over_loss = (ofs_mag[OFS_W-1:TOL_W] != '0) || (ofs_mag[TOL_W-1:0] > loss_tol_q);

  // ---- missing frames ---------------------------------------------------------------------------
  assign lost_max   = (lost_max_q == '0) ? LOST_MAX_W'(1) : lost_max_q;
  assign period_eff = (period_q < PMIN) ? PMIN : period_q;

  always_comb begin
    since_ref_d = since_ref_q;
    if (rx_ref) begin
      since_ref_d = TMO_W'(1);
    end else if (since_ref_q != '1) begin
      since_ref_d = since_ref_q + TMO_W'(1);
    end
  end

  assign miss = follower & ~restart & ((state_q == ST_ACQUIRE) | (state_q == ST_LOCK)) &
                (tmo_q >= lim_q) & ~rx_busy;

  always_comb begin
    tmo_d = tmo_q;
    if (restart) begin
      tmo_d = '0;
    end else if (rx_good) begin
      tmo_d = since_ref_d;
    end else if (miss) begin
      tmo_d = TMO_W'(1);
    end else if (tmo_q != '1) begin
      tmo_d = tmo_q + TMO_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lim_q       <= TMO_W'(PERIOD_MIN + PERIOD_MIN / 4);
      since_ref_q <= '0;
      tmo_q       <= '0;
      run_q       <= '0;
    end else begin
      lim_q <= TMO_W'(period_eff) + TMO_W'(period_eff >> 2);
      since_ref_q <= since_ref_d;
      tmo_q <= tmo_d;
      if (restart || rx_good) begin
        run_q <= '0;
      end else if (miss && run_q != '1) begin
        run_q <= run_q + LOST_MAX_W'(1);
      end
    end
  end

  // ---- lock state machine ------------------------------------------------------------------------
  assign loss_ofs  = ofs_vld & (state_q == ST_LOCK) & over_loss;
  assign loss_miss = miss & (state_q == ST_LOCK) & ((run_q + LOST_MAX_W'(1)) >= lost_max);
  assign loss_evt  = ~restart & follower & (loss_ofs | loss_miss);

  always_comb begin
    state_d  = state_q;
    reason_d = reason_q;
    if (!follower_d) begin
      state_d = ST_OFF;
    end else if (mode_chg) begin
      state_d  = ST_SEARCH;
      reason_d = RSN_NONE;
    end else if (wake_i) begin
      state_d  = ST_SEARCH;
      reason_d = RSN_WAKE;
    end else if (loss_ofs) begin
      state_d  = ST_SEARCH;
      reason_d = RSN_OFFSET;
    end else if (loss_miss) begin
      state_d  = ST_SEARCH;
      reason_d = RSN_MISSING;
    end else if (ofs_vld) begin
      unique case (state_q)
        ST_SEARCH:  state_d = ST_ACQUIRE;
        ST_ACQUIRE: state_d = in_tol ? ST_LOCK : ST_ACQUIRE;
        default:    state_d = state_q;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q    <= ST_OFF;
      reason_q   <= RSN_NONE;
      loss_q     <= 1'b0;
      loss_tgl_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      reason_q   <= reason_d;
      loss_q     <= loss_evt | (loss_q & ~(wr_status & reg_wdata_i[ST_LOSS]));
      loss_tgl_q <= loss_tgl_q ^ loss_evt;
    end
  end

  // ---- counts and offset ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      offset_q   <= '0;
      crc_err_q  <= '0;
      lost_q     <= '0;
      good_cnt_q <= '0;
    end else begin
      if (ofs_vld && follower && !restart) begin
        offset_q <= ofs_d;
      end
      if (reg_wr_i && reg_addr_i == OFS_TSL_CRC_ERR) begin
        crc_err_q <= ERRCNT_W'(rx_bad);
      end else if (rx_bad && crc_err_q != '1) begin
        crc_err_q <= crc_err_q + ERRCNT_W'(1);
      end
      if (reg_wr_i && reg_addr_i == OFS_TSL_LOST) begin
        lost_q <= ERRCNT_W'(miss);
      end else if (miss && lost_q != '1) begin
        lost_q <= lost_q + ERRCNT_W'(1);
      end
      if (mode_chg) begin
        good_cnt_q <= '0;
      end else if (rx_good) begin
        good_cnt_q <= good_cnt_q + GOOD_W'(1);
      end
    end
  end

  // ---- correction --------------------------------------------------------------------------------
  // A pause ends at the follower's next reference edge, at a restart, or out of follower mode.
  assign pause_end_o = rx_ref | restart | ~follower;
  assign corr_vld_o = ofs_vld & follower & ~restart & (ofs_mag != '0);
  assign corr_fwd_o = ~ofs_neg;
  assign corr_amt_o = ofs_mag;
  assign loss_tgl_o = loss_tgl_q;

endmodule
