// idl_pmu_match: stage 1 of the performance monitor (doc/pmu.rst, Microarchitecture).
// Function: qualifies the tracker's events of this cycle with the running state and the
//   enables; compares the done and start addresses with the three windows (base <= a <=
//   limit, parallel) and each done latency with the HIST_BINS - 1 bounds of its direction
//   (the bin is the number of bounds passed, one-hot) and with its threshold; registers the
//   increments for stage 2 with the command pulses of the cycle, and the window-hit and
//   latency events.
// Latency: one cycle: everything at the outputs belongs to the events at evt one cycle
//   earlier (win_hit_o and lat_over_o pulse one cycle after their event).
// Handshakes: none; events have no ready.
module idl_pmu_match
  import idl_pkg::*;
  import idl_pmu_pkg::*;
#(
  parameter int unsigned HIST_BINS = 16  // histogram bins per direction, 2..16
) (
  // clock and reset
  input  logic                                  clk_i,         // system clock
  input  logic                                  rst_ni,        // synchronous reset
  // tracker events
  idl_axi_evt_if.sink                           evt,           // this cycle's events
  // configuration and commands (register slice)
  input  logic                                  running_i,     // counting this cycle
  input  logic                                  sat_i,         // PMU_CTRL.SAT
  input  logic [NUM_WIN-1:0]                    win_en_i,      // PMU_CTRL.WIN_EN
  input  logic                                  lat_ev_en_i,   // PMU_CTRL.LAT_EV_EN
  input  logic [NUM_WIN-1:0][AXI_ADDR_W-1:0]    win_base_i,    // window bases
  input  logic [NUM_WIN-1:0][AXI_ADDR_W-1:0]    win_limit_i,   // window limits, inclusive
  input  logic [HIST_BINS-2:0][BOUND_W-1:0]     rd_bound_i,    // read bin bounds
  input  logic [HIST_BINS-2:0][BOUND_W-1:0]     wr_bound_i,    // write bin bounds
  input  logic [BOUND_W-1:0]                    rd_thresh_i,   // read latency threshold
  input  logic [BOUND_W-1:0]                    wr_thresh_i,   // write latency threshold
  input  logic                                  snap_i,        // SNAPSHOT command pulse
  input  logic                                  clr_i,         // CLEAR command pulse
  // increments for stage 2, registered
  output logic                                  run_o,         // a running cycle
  output logic [NUM_WIN-1:0]                    rd_win_o,      // a counted read in window w
  output logic [NUM_WIN-1:0]                    wr_win_o,      // a counted write in window w
  output logic [TXN_BYTES_W-1:0]                rd_bytes_o,    // its bytes
  output logic [TXN_BYTES_W-1:0]                wr_bytes_o,    // its bytes
  output logic [HIST_BINS-1:0]                  rd_bin_o,      // read bin, one-hot or zero
  output logic [HIST_BINS-1:0]                  wr_bin_o,      // write bin, one-hot or zero
  output logic                                  rd_untrk_o,    // a counted untracked read
  output logic                                  wr_untrk_o,    // a counted untracked write
  output logic [PEAK_W-1:0]                     rd_occ_o,      // read occupancy, 0 if idle
  output logic [PEAK_W-1:0]                     wr_occ_o,      // write occupancy, 0 if idle
  output logic                                  sat_o,         // SAT for these increments
  output logic                                  snap_o,        // SNAPSHOT after these events
  output logic                                  clr_o,         // CLEAR after these events
  // events out
  output logic [NUM_WIN-1:0]                    win_hit_o,     // pulse: start in window w
  output logic                                  lat_over_o     // pulse: latency above threshold
);

  localparam int unsigned NB = HIST_BINS - 1;  // bounds per direction
  localparam int unsigned BIN_IDX_W = $clog2(HIST_BINS);

  if ((HIST_BINS < 2) || (HIST_BINS > MAX_BINS)) begin : g_param_check
    $error("idl_pmu_match: HIST_BINS must be 2 to 16");
  end

  // ---------------------------------------------------------------------------------------
  // Window compares (parallel)
  // ---------------------------------------------------------------------------------------
  function automatic logic [NUM_WIN-1:0] in_win(
    input logic [AXI_ADDR_W-1:0] a, input logic [NUM_WIN-1:0][AXI_ADDR_W-1:0] base,
    input logic [NUM_WIN-1:0][AXI_ADDR_W-1:0] limit, input logic [NUM_WIN-1:0] en);
    logic [NUM_WIN-1:0] hit;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      hit[w] = en[w] && (a >= base[w]) && (a <= limit[w]);
    end
    return hit;
  endfunction

  logic [NUM_WIN-1:0] rd_done_win;   // read done address in window w
  logic [NUM_WIN-1:0] wr_done_win;   // write done address in window w
  logic [NUM_WIN-1:0] rd_start_win;  // read start address in window w
  logic [NUM_WIN-1:0] wr_start_win;  // write start address in window w

  assign rd_done_win  = in_win(evt.rd_done_txn.addr, win_base_i, win_limit_i, win_en_i);
  assign wr_done_win  = in_win(evt.wr_done_txn.addr, win_base_i, win_limit_i, win_en_i);
  assign rd_start_win = in_win(evt.rd_start_txn.addr, win_base_i, win_limit_i, win_en_i);
  assign wr_start_win = in_win(evt.wr_start_txn.addr, win_base_i, win_limit_i, win_en_i);

  // ---------------------------------------------------------------------------------------
  // Histogram bins: the number of bounds passed, as a one-hot select
  // ---------------------------------------------------------------------------------------
  function automatic logic [HIST_BINS-1:0] bin_of(input logic [TXN_LAT_W-1:0] lat,
                                                  input logic [NB-1:0][BOUND_W-1:0] bound);
    logic [BIN_IDX_W:0] n;
    n = '0;
    for (int unsigned i = 0; i < NB; i++) begin
      n = n + (BIN_IDX_W + 1)'(lat >= bound[i]);
    end
    return HIST_BINS'(1) << n;
  endfunction

  logic rd_cnt;  // a read done is counted
  logic wr_cnt;  // a write done is counted

  assign rd_cnt = running_i && evt.rd_done_valid;
  assign wr_cnt = running_i && evt.wr_done_valid;

  // ---------------------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_o      <= 1'b0;
      rd_win_o   <= '0;
      wr_win_o   <= '0;
      rd_bin_o   <= '0;
      wr_bin_o   <= '0;
      rd_untrk_o <= 1'b0;
      wr_untrk_o <= 1'b0;
      rd_occ_o   <= '0;
      wr_occ_o   <= '0;
      sat_o      <= 1'b1;
      snap_o     <= 1'b0;
      clr_o      <= 1'b0;
      win_hit_o  <= '0;
      lat_over_o <= 1'b0;
    end else begin
      run_o      <= running_i;
      rd_win_o   <= rd_cnt ? rd_done_win : '0;
      wr_win_o   <= wr_cnt ? wr_done_win : '0;
      rd_bin_o   <= rd_cnt ? bin_of(evt.rd_done_lat, rd_bound_i) : '0;
      wr_bin_o   <= wr_cnt ? bin_of(evt.wr_done_lat, wr_bound_i) : '0;
      rd_untrk_o <= running_i && evt.rd_start_valid && !evt.rd_start_tracked;
      wr_untrk_o <= running_i && evt.wr_start_valid && !evt.wr_start_tracked;
      rd_occ_o   <= running_i ? evt.rd_occ : '0;
      wr_occ_o   <= running_i ? evt.wr_occ : '0;
      sat_o      <= sat_i;
      snap_o     <= snap_i;
      clr_o      <= clr_i;
      win_hit_o  <= running_i ? ((evt.rd_start_valid ? rd_start_win : '0) |
                                 (evt.wr_start_valid ? wr_start_win : '0)) : '0;
      lat_over_o <= lat_ev_en_i && ((rd_cnt && (evt.rd_done_lat > rd_thresh_i)) ||
                                    (wr_cnt && (evt.wr_done_lat > wr_thresh_i)));
    end
  end

  // byte counts: datapath, loaded with a counted done
  always_ff @(posedge clk_i) begin
    if (rd_cnt) begin
      rd_bytes_o <= evt.rd_done_bytes;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_cnt) begin
      wr_bytes_o <= evt.wr_done_bytes;
    end
  end

endmodule
