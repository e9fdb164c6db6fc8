// idl_pmu_chk: bound checker of idl_pmu (system domain).
// Checks: each direction's bin select is one-hot or zero, and nonzero exactly after a
//   counted done; regs.ack is a one-cycle pulse given only while req is high; win_hit_o[w]
//   only with window w enabled and lat_over_o only with latency events enabled, both in
//   the cycle after; the snapshot copy changes only at the edge of a SNAPSHOT from stage 1;
//   a peak is never below the occupancy counted in the cycle before (unless cleared);
//   idle_o is low while the monitor runs.
module idl_pmu_chk
  import idl_pkg::*;
  import idl_pmu_pkg::*;
#(
  parameter int unsigned HIST_BINS = 16  // bins per direction
) (
  input logic                                  clk_i,       // system clock
  input logic                                  rst_ni,      // reset
  input logic                                  reg_req,     // register request
  input logic                                  reg_ack,     // register ack
  input logic                                  running,     // counting
  input logic                                  rd_done,     // read done at evt
  input logic                                  wr_done,     // write done at evt
  input logic [NUM_WIN-1:0]                    win_en,      // window enables
  input logic                                  lat_ev_en,   // latency events enabled
  input logic [HIST_BINS-1:0]                  s1_rd_bin,   // stage-1 read bin
  input logic [HIST_BINS-1:0]                  s1_wr_bin,   // stage-1 write bin
  input logic                                  s1_snap,     // SNAPSHOT in stage 1
  input logic                                  s1_clr,      // CLEAR in stage 1
  input logic [PEAK_W-1:0]                     s1_rd_occ,   // stage-1 read occupancy
  input logic [PEAK_W-1:0]                     s1_wr_occ,   // stage-1 write occupancy
  input logic [PEAK_W-1:0]                     rd_peak_q,   // read peak
  input logic [PEAK_W-1:0]                     wr_peak_q,   // write peak
  input logic [SNAP_WORDS-1:0][REG_DATA_W-1:0] snap_words,  // snapshot copy
  input logic [NUM_WIN-1:0]                    win_hit_o,   // window-hit pulses
  input logic                                  lat_over_o,  // latency pulse
  input logic                                  idle_o       // idle
);

  // the previous cycle's values
  logic               rd_cnt_q;   // a read done was counted
  logic               wr_cnt_q;   // a write done was counted
  logic [NUM_WIN-1:0] win_en_q;
  logic               lat_en_q;
  logic               snap_q;     // a SNAPSHOT was in stage 1
  logic               clr_q;      // a CLEAR was in stage 1
  logic [PEAK_W-1:0]  rd_occ_q;
  logic [PEAK_W-1:0]  wr_occ_q;

  always_ff @(posedge clk_i) begin
    rd_cnt_q <= running && rd_done;
    wr_cnt_q <= running && wr_done;
    win_en_q <= win_en;
    lat_en_q <= lat_ev_en;
    snap_q   <= s1_snap;
    clr_q    <= s1_clr;
    rd_occ_q <= s1_rd_occ;
    wr_occ_q <= s1_wr_occ;
  end

  logic bins_ok;  // both bin selects one-hot or zero
  logic peak_ok;  // both peaks at least the occupancy counted

  assign bins_ok = $onehot0(s1_rd_bin) && $onehot0(s1_wr_bin);
  assign peak_ok = (rd_peak_q >= rd_occ_q) && (wr_peak_q >= wr_occ_q);

  a_bin_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bins_ok)
  else $error("idl_pmu_chk: histogram bin select not one-hot");

  a_rd_bin_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 ((s1_rd_bin != '0) == rd_cnt_q))
  else $error("idl_pmu_chk: read bin selected without a counted done, or missing");

  a_wr_bin_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 ((s1_wr_bin != '0) == wr_cnt_q))
  else $error("idl_pmu_chk: write bin selected without a counted done, or missing");

  a_ack_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_ack |-> (reg_req ##1 !reg_ack))
  else $error("idl_pmu_chk: ack not a one-cycle pulse during a request");

  a_win_hit_en :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 ((win_hit_o & ~win_en_q) == '0))
  else $error("idl_pmu_chk: window hit from a disabled window");

  a_lat_en :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 (lat_over_o |-> lat_en_q))
  else $error("idl_pmu_chk: latency event while disabled");

  a_snap_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 (!snap_q |-> $stable(snap_words)))
  else $error("idl_pmu_chk: snapshot copy changed without a SNAPSHOT");

  a_peak :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 (!clr_q |-> peak_ok))
  else $error("idl_pmu_chk: peak below a counted occupancy");

  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running |-> !idle_o)
  else $error("idl_pmu_chk: idle while running");

endmodule
