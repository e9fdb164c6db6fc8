// idl_pmu_count: stage 2 of the performance monitor (doc/pmu.rst, Microarchitecture).
// Function: every counter adds its increment from stage 1 (window transfer and byte counts,
//   histograms, untracked counts, running cycles, peaks, overflow flags). A SNAPSHOT from
//   stage 1 loads every counter's next value into the snapshot copy at the same edge, so the
//   copy includes the increments of the command's own cycle and is atomic; a CLEAR loads
//   zeros into the counters, peaks and flags at that edge instead of their next values.
// Latency: counters and snapshot change at the edge after stage 1; cnt_ovf_o pulses in the
//   cycle after the overflowing increment.
// Handshakes: none.
module idl_pmu_count
  import idl_pkg::*;
  import idl_pmu_pkg::*;
#(
  parameter int unsigned HIST_BINS = 16  // histogram bins per direction, 2..16
) (
  // clock and reset
  input  logic                                 clk_i,       // system clock
  input  logic                                 rst_ni,      // synchronous reset
  // increments from stage 1
  input  logic                                 run_i,       // a running cycle
  input  logic [NUM_WIN-1:0]                   rd_win_i,    // a read in window w
  input  logic [NUM_WIN-1:0]                   wr_win_i,    // a write in window w
  input  logic [TXN_BYTES_W-1:0]               rd_bytes_i,  // its bytes
  input  logic [TXN_BYTES_W-1:0]               wr_bytes_i,  // its bytes
  input  logic [HIST_BINS-1:0]                 rd_bin_i,    // read bin, one-hot or zero
  input  logic [HIST_BINS-1:0]                 wr_bin_i,    // write bin, one-hot or zero
  input  logic                                 rd_untrk_i,  // an untracked read
  input  logic                                 wr_untrk_i,  // an untracked write
  input  logic [PEAK_W-1:0]                    rd_occ_i,    // read occupancy
  input  logic [PEAK_W-1:0]                    wr_occ_i,    // write occupancy
  input  logic                                 sat_i,       // saturate (1) or wrap (0)
  input  logic                                 snap_i,      // SNAPSHOT after these
  input  logic                                 clr_i,       // CLEAR after these
  // readout
  output logic [SNAP_WORDS-1:0][REG_DATA_W-1:0] snap_o,     // snapshot words
  output logic [OVF_W-1:0]                     ovf_o,       // live overflow flags
  output logic                                 snap_taken_o, // a snapshot since reset
  // event out
  output logic                                 cnt_ovf_o    // pulse: a counter overflowed
);

  if ((HIST_BINS < 2) || (HIST_BINS > MAX_BINS)) begin : g_param_check
    $error("idl_pmu_count: HIST_BINS must be 2 to 16");
  end

  logic [OVF_W-1:0] ovf_now;  // overflows of this cycle's increments

  // ---------------------------------------------------------------------------------------
  // Window counters
  // ---------------------------------------------------------------------------------------
  logic [NUM_WIN-1:0][CNT_W-1:0]   rd_count_n;  // next values
  logic [NUM_WIN-1:0][CNT_W-1:0]   wr_count_n;
  logic [NUM_WIN-1:0][BYTES_W-1:0] rd_bytes_n;
  logic [NUM_WIN-1:0][BYTES_W-1:0] wr_bytes_n;

  for (genvar w = 0; w < NUM_WIN; w++) begin : g_win
    idl_pmu_ctr #(
      .W    (CNT_W),
      .INC_W(1)
    ) u_rd_count (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .inc_i (rd_win_i[w]),
      .sat_i (sat_i),
      .clr_i (clr_i),
      .next_o(rd_count_n[w]),
      .ovf_o (ovf_now[OVF_RD_COUNT+w])
    );

    idl_pmu_ctr #(
      .W    (CNT_W),
      .INC_W(1)
    ) u_wr_count (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .inc_i (wr_win_i[w]),
      .sat_i (sat_i),
      .clr_i (clr_i),
      .next_o(wr_count_n[w]),
      .ovf_o (ovf_now[OVF_WR_COUNT+w])
    );

    idl_pmu_ctr #(
      .W    (BYTES_W),
      .INC_W(TXN_BYTES_W)
    ) u_rd_bytes (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .inc_i (rd_win_i[w] ? rd_bytes_i : '0),
      .sat_i (sat_i),
      .clr_i (clr_i),
      .next_o(rd_bytes_n[w]),
      .ovf_o (ovf_now[OVF_RD_BYTES+w])
    );

    idl_pmu_ctr #(
      .W    (BYTES_W),
      .INC_W(TXN_BYTES_W)
    ) u_wr_bytes (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .inc_i (wr_win_i[w] ? wr_bytes_i : '0),
      .sat_i (sat_i),
      .clr_i (clr_i),
      .next_o(wr_bytes_n[w]),
      .ovf_o (ovf_now[OVF_WR_BYTES+w])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Histograms, untracked counts, running cycles
  // ---------------------------------------------------------------------------------------
  logic [HIST_BINS-1:0][CNT_W-1:0] rd_hist_n;
  logic [HIST_BINS-1:0][CNT_W-1:0] wr_hist_n;
  logic [CNT_W-1:0]                rd_untrk_n;
  logic [CNT_W-1:0]                wr_untrk_n;
  logic [CYC_W-1:0]                cycle_n;

  idl_pmu_hist #(
    .BINS(HIST_BINS),
    .W   (CNT_W)
  ) u_rd_hist (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .bin_i (rd_bin_i),
    .sat_i (sat_i),
    .clr_i (clr_i),
    .next_o(rd_hist_n),
    .ovf_o (ovf_now[OVF_RD_HIST])
  );

  idl_pmu_hist #(
    .BINS(HIST_BINS),
    .W   (CNT_W)
  ) u_wr_hist (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .bin_i (wr_bin_i),
    .sat_i (sat_i),
    .clr_i (clr_i),
    .next_o(wr_hist_n),
    .ovf_o (ovf_now[OVF_WR_HIST])
  );

  idl_pmu_ctr #(
    .W    (CNT_W),
    .INC_W(1)
  ) u_rd_untrk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .inc_i (rd_untrk_i),
    .sat_i (sat_i),
    .clr_i (clr_i),
    .next_o(rd_untrk_n),
    .ovf_o (ovf_now[OVF_RD_UNTRK])
  );

  idl_pmu_ctr #(
    .W    (CNT_W),
    .INC_W(1)
  ) u_wr_untrk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .inc_i (wr_untrk_i),
    .sat_i (sat_i),
    .clr_i (clr_i),
    .next_o(wr_untrk_n),
    .ovf_o (ovf_now[OVF_WR_UNTRK])
  );

  idl_pmu_ctr #(
    .W    (CYC_W),
    .INC_W(1)
  ) u_cycle (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .inc_i (run_i),
    .sat_i (sat_i),
    .clr_i (clr_i),
    .next_o(cycle_n),
    .ovf_o (ovf_now[OVF_CYCLE])
  );

  // ---------------------------------------------------------------------------------------
  // Peaks and overflow flags
  // ---------------------------------------------------------------------------------------
  logic [PEAK_W-1:0] rd_peak_q;
  logic [PEAK_W-1:0] wr_peak_q;
  logic [PEAK_W-1:0] rd_peak_n;
  logic [PEAK_W-1:0] wr_peak_n;
  logic [OVF_W-1:0]  ovf_q;
  logic [OVF_W-1:0]  ovf_n;

  assign rd_peak_n = (rd_occ_i > rd_peak_q) ? rd_occ_i : rd_peak_q;
  assign wr_peak_n = (wr_occ_i > wr_peak_q) ? wr_occ_i : wr_peak_q;
  assign ovf_n     = ovf_q | ovf_now;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      rd_peak_q <= '0;
      wr_peak_q <= '0;
      ovf_q     <= '0;
    end else begin
      rd_peak_q <= rd_peak_n;
      wr_peak_q <= wr_peak_n;
      ovf_q     <= ovf_n;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cnt_ovf_o <= 1'b0;
    end else begin
      cnt_ovf_o <= |ovf_now;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Snapshot copy: every counter's next value at a SNAPSHOT (before a CLEAR of that edge)
  // ---------------------------------------------------------------------------------------
  logic [NUM_WIN-1:0][CNT_W-1:0]   s_rd_count;
  logic [NUM_WIN-1:0][CNT_W-1:0]   s_wr_count;
  logic [NUM_WIN-1:0][BYTES_W-1:0] s_rd_bytes;
  logic [NUM_WIN-1:0][BYTES_W-1:0] s_wr_bytes;
  logic [HIST_BINS-1:0][CNT_W-1:0] s_rd_hist;
  logic [HIST_BINS-1:0][CNT_W-1:0] s_wr_hist;
  logic [CNT_W-1:0]                s_rd_untrk;
  logic [CNT_W-1:0]                s_wr_untrk;
  logic [CYC_W-1:0]                s_cycle;
  logic [PEAK_W-1:0]               s_rd_peak;
  logic [PEAK_W-1:0]               s_wr_peak;
  logic [OVF_W-1:0]                s_ovf;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s_rd_count   <= '0;
      s_wr_count   <= '0;
      s_rd_bytes   <= '0;
      s_wr_bytes   <= '0;
      s_rd_hist    <= '0;
      s_wr_hist    <= '0;
      s_rd_untrk   <= '0;
      s_wr_untrk   <= '0;
      s_cycle      <= '0;
      s_rd_peak    <= '0;
      s_wr_peak    <= '0;
      s_ovf        <= '0;
      snap_taken_o <= 1'b0;
    end else if (snap_i) begin
      s_rd_count   <= rd_count_n;
      s_wr_count   <= wr_count_n;
      s_rd_bytes   <= rd_bytes_n;
      s_wr_bytes   <= wr_bytes_n;
      s_rd_hist    <= rd_hist_n;
      s_wr_hist    <= wr_hist_n;
      s_rd_untrk   <= rd_untrk_n;
      s_wr_untrk   <= wr_untrk_n;
      s_cycle      <= cycle_n;
      s_rd_peak    <= rd_peak_n;
      s_wr_peak    <= wr_peak_n;
      s_ovf        <= ovf_n;
      snap_taken_o <= 1'b1;
    end
  end

  // snapshot words in register order (doc/pmu.rst: offset 0x100 + 4 k)
  always_comb begin
    snap_o = '0;
    snap_o[SW_CYCLE_LO] = s_cycle[REG_DATA_W-1:0];
    snap_o[SW_CYCLE_HI] = REG_DATA_W'(s_cycle[CYC_W-1:REG_DATA_W]);
    snap_o[SW_PEAK] = REG_DATA_W'(s_rd_peak) | (REG_DATA_W'(s_wr_peak) << PEAK_WR_POS);
    snap_o[SW_OVF] = REG_DATA_W'(s_ovf);
    snap_o[SW_RD_UNTRK] = s_rd_untrk;
    snap_o[SW_WR_UNTRK] = s_wr_untrk;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      snap_o[SW_WIN+SW_WIN_STRIDE*w+SWF_RD_COUNT] = s_rd_count[w];
      snap_o[SW_WIN+SW_WIN_STRIDE*w+SWF_WR_COUNT] = s_wr_count[w];
      snap_o[SW_WIN+SW_WIN_STRIDE*w+SWF_RD_BYTES_LO] = s_rd_bytes[w][REG_DATA_W-1:0];
      snap_o[SW_WIN+SW_WIN_STRIDE*w+SWF_RD_BYTES_HI] =
        REG_DATA_W'(s_rd_bytes[w][BYTES_W-1:REG_DATA_W]);
      snap_o[SW_WIN+SW_WIN_STRIDE*w+SWF_WR_BYTES_LO] = s_wr_bytes[w][REG_DATA_W-1:0];
      snap_o[SW_WIN+SW_WIN_STRIDE*w+SWF_WR_BYTES_HI] =
        REG_DATA_W'(s_wr_bytes[w][BYTES_W-1:REG_DATA_W]);
    end
    for (int unsigned k = 0; k < HIST_BINS; k++) begin
      snap_o[SW_RD_HIST+k] = s_rd_hist[k];
      snap_o[SW_WR_HIST+k] = s_wr_hist[k];
    end
  end

  assign ovf_o = ovf_q;

endmodule
