// idl_pmu: bus performance monitor of one AXI tap (system domain, doc/pmu.rst).
// Function: counts the outstanding tracker's events: three address windows with read and
//   write transfer and byte counts, read and write latency histograms with HIST_BINS
//   programmable bounds, peak occupancy per direction, untracked transactions and running
//   cycles; start, stop, clear and an atomic snapshot that software reads (frame 24 + j);
//   counters saturate or wrap with overflow flags; window-hit, latency-above-threshold and
//   counter-overflow pulses for the trigger unit and the cross-trigger matrix.
// Latency: an event at evt in cycle c is counted at the end of cycle c + 1; win_hit_o and
//   lat_over_o pulse in cycle c + 1, cnt_ovf_o in cycle c + 2.
//   With the SoC's non-invasive debug enable low (niden_i, synchronized) nothing is counted
//   and no event pulses, as if stopped (doc/auth.rst).
// Handshakes: evt has no ready (every event is taken); regs is the idl_reg_if device side.
//   idle_o is high while the monitor is neither enabled nor running: the tap capture and the
//   tracker may then stop, and the monitor's clock may be gated.
module idl_pmu
  import idl_pkg::*;
  import idl_pmu_pkg::*;
#(
  parameter int unsigned HIST_BINS = 16  // histogram bins per direction, 2..16
) (
  // clock and reset
  input  logic               clk_i,       // system clock
  input  logic               rst_ni,      // synchronous reset
  // tracker events
  idl_axi_evt_if.sink        evt,         // transaction events of the tap
  // registers (frame 24 + j)
  idl_reg_if.dev             regs,        // AW = FRAME_OFS_W
  // SoC non-invasive debug enable, synchronized in the system domain (doc/auth.rst)
  input  logic               niden_i,     // 0: nothing is counted
  // events out
  output logic [NUM_WIN-1:0] win_hit_o,   // pulse: an address handshake in window w
  output logic               lat_over_o,  // pulse: a latency above its threshold
  output logic               cnt_ovf_o,   // pulse: a counter overflowed
  // power
  output logic               idle_o       // neither enabled nor running
);

  if ((HIST_BINS < 2) || (HIST_BINS > MAX_BINS)) begin : g_param_check
    $error("idl_pmu: HIST_BINS must be 2 to 16");
  end

  // ---------------------------------------------------------------------------------------
  // Register slice
  // ---------------------------------------------------------------------------------------
  logic                                  running;
  logic                                  en;
  logic                                  sat;
  logic [NUM_WIN-1:0]                    win_en;
  logic                                  lat_ev_en;
  logic [NUM_WIN-1:0][AXI_ADDR_W-1:0]    win_base;
  logic [NUM_WIN-1:0][AXI_ADDR_W-1:0]    win_limit;
  logic [HIST_BINS-2:0][BOUND_W-1:0]     rd_bound;
  logic [HIST_BINS-2:0][BOUND_W-1:0]     wr_bound;
  logic [BOUND_W-1:0]                    rd_thresh;
  logic [BOUND_W-1:0]                    wr_thresh;
  logic                                  cmd_snap;
  logic                                  cmd_clr;
  logic [SNAP_WORDS-1:0][REG_DATA_W-1:0] snap_words;
  logic [OVF_W-1:0]                      ovf;
  logic                                  snap_taken;

  idl_pmu_regs #(
    .HIST_BINS(HIST_BINS)
  ) u_regs (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .reg_req_i   (regs.req),
    .reg_we_i    (regs.we),
    .reg_addr_i  (regs.addr),
    .reg_wdata_i (regs.wdata),
    .reg_wstrb_i (regs.wstrb),
    .reg_ack_o   (regs.ack),
    .reg_rdata_o (regs.rdata),
    .reg_err_o   (regs.err),
    .running_o   (running),
    .en_o        (en),
    .sat_o       (sat),
    .win_en_o    (win_en),
    .lat_ev_en_o (lat_ev_en),
    .win_base_o  (win_base),
    .win_limit_o (win_limit),
    .rd_bound_o  (rd_bound),
    .wr_bound_o  (wr_bound),
    .rd_thresh_o (rd_thresh),
    .wr_thresh_o (wr_thresh),
    .snap_o      (cmd_snap),
    .clr_o       (cmd_clr),
    .snap_words_i(snap_words),
    .ovf_i       (ovf),
    .snap_taken_i(snap_taken)
  );

  // ---------------------------------------------------------------------------------------
  // Stage 1: match
  // ---------------------------------------------------------------------------------------
  logic                          s1_run;
  logic [NUM_WIN-1:0]            s1_rd_win;
  logic [NUM_WIN-1:0]            s1_wr_win;
  logic [TXN_BYTES_W-1:0]        s1_rd_bytes;
  logic [TXN_BYTES_W-1:0]        s1_wr_bytes;
  logic [HIST_BINS-1:0]          s1_rd_bin;
  logic [HIST_BINS-1:0]          s1_wr_bin;
  logic                          s1_rd_untrk;
  logic                          s1_wr_untrk;
  logic [PEAK_W-1:0]             s1_rd_occ;
  logic [PEAK_W-1:0]             s1_wr_occ;
  logic                          s1_sat;
  logic                          s1_snap;
  logic                          s1_clr;

  idl_pmu_match #(
    .HIST_BINS(HIST_BINS)
  ) u_match (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .evt        (evt),
    .running_i  (running && niden_i),
    .sat_i      (sat),
    .win_en_i   (win_en),
    .lat_ev_en_i(lat_ev_en),
    .win_base_i (win_base),
    .win_limit_i(win_limit),
    .rd_bound_i (rd_bound),
    .wr_bound_i (wr_bound),
    .rd_thresh_i(rd_thresh),
    .wr_thresh_i(wr_thresh),
    .snap_i     (cmd_snap),
    .clr_i      (cmd_clr),
    .run_o      (s1_run),
    .rd_win_o   (s1_rd_win),
    .wr_win_o   (s1_wr_win),
    .rd_bytes_o (s1_rd_bytes),
    .wr_bytes_o (s1_wr_bytes),
    .rd_bin_o   (s1_rd_bin),
    .wr_bin_o   (s1_wr_bin),
    .rd_untrk_o (s1_rd_untrk),
    .wr_untrk_o (s1_wr_untrk),
    .rd_occ_o   (s1_rd_occ),
    .wr_occ_o   (s1_wr_occ),
    .sat_o      (s1_sat),
    .snap_o     (s1_snap),
    .clr_o      (s1_clr),
    .win_hit_o  (win_hit_o),
    .lat_over_o (lat_over_o)
  );

  // ---------------------------------------------------------------------------------------
  // Stage 2: counters and snapshot
  // ---------------------------------------------------------------------------------------
  idl_pmu_count #(
    .HIST_BINS(HIST_BINS)
  ) u_count (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .run_i       (s1_run),
    .rd_win_i    (s1_rd_win),
    .wr_win_i    (s1_wr_win),
    .rd_bytes_i  (s1_rd_bytes),
    .wr_bytes_i  (s1_wr_bytes),
    .rd_bin_i    (s1_rd_bin),
    .wr_bin_i    (s1_wr_bin),
    .rd_untrk_i  (s1_rd_untrk),
    .wr_untrk_i  (s1_wr_untrk),
    .rd_occ_i    (s1_rd_occ),
    .wr_occ_i    (s1_wr_occ),
    .sat_i       (s1_sat),
    .snap_i      (s1_snap),
    .clr_i       (s1_clr),
    .snap_o      (snap_words),
    .ovf_o       (ovf),
    .snap_taken_o(snap_taken),
    .cnt_ovf_o   (cnt_ovf_o)
  );

  assign idle_o = !en && !running;

endmodule
