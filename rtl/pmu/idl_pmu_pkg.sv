// idl_pmu_pkg: widths, register offsets and field positions of the bus performance monitor
// (idl_pmu, frame 24 + j, doc/pmu.rst).
package idl_pmu_pkg;
  import idl_pkg::*;

  // Counter widths
  localparam int unsigned CNT_W = 32;  // transfer, histogram and untracked counts
  localparam int unsigned BYTES_W = 48;  // byte counts
  localparam int unsigned CYC_W = 48;  // running cycles
  localparam int unsigned PEAK_W = TXN_OCC_W;  // peak occupancy
  localparam int unsigned BOUND_W = TXN_LAT_W;  // histogram bounds and thresholds
  localparam int unsigned MAX_BINS = 16;  // largest HIST_BINS
  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - REG_DATA_W;  // address bits above 31

  // Register offsets (byte offsets in the frame)
  localparam logic [FRAME_OFS_W-1:0] OFS_CTRL = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] OFS_CMD = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] OFS_STATUS = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] OFS_OVF = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] OFS_RD_THRESH = 12'h010;
  localparam logic [FRAME_OFS_W-1:0] OFS_WR_THRESH = 12'h014;
  localparam logic [FRAME_OFS_W-1:0] OFS_WIN_BASE = 12'h020;  // + 0x10 w: BASE_LO,
  localparam int unsigned WIN_STRIDE = 16;  //   BASE_HI, LIMIT_LO, LIMIT_HI
  localparam logic [FRAME_OFS_W-1:0] OFS_RD_BOUND = 12'h080;  // + 4 i
  localparam logic [FRAME_OFS_W-1:0] OFS_WR_BOUND = 12'h0C0;  // + 4 i
  localparam logic [FRAME_OFS_W-1:0] OFS_SNAP = 12'h100;  // + 4 k: snapshot word k

  // PMU_CTRL fields
  localparam int unsigned CTRL_SAT = 0;
  localparam int unsigned CTRL_WIN_EN = 1;  // [3:1]
  localparam int unsigned CTRL_LAT_EV_EN = 4;
  localparam int unsigned CTRL_EN = 5;

  // PMU_CMD fields
  localparam int unsigned CMD_START = 0;
  localparam int unsigned CMD_STOP = 1;
  localparam int unsigned CMD_CLEAR = 2;
  localparam int unsigned CMD_SNAPSHOT = 3;

  // PMU_STATUS fields
  localparam int unsigned ST_RUNNING = 0;
  localparam int unsigned ST_EN = 1;
  localparam int unsigned ST_OVF = 2;
  localparam int unsigned ST_SNAP = 3;

  // Overflow flags (PMU_OVF, PMU_SNAP_OVF)
  localparam int unsigned OVF_RD_COUNT = 0;  // + w
  localparam int unsigned OVF_WR_COUNT = 3;  // + w
  localparam int unsigned OVF_RD_BYTES = 6;  // + w
  localparam int unsigned OVF_WR_BYTES = 9;  // + w
  localparam int unsigned OVF_RD_HIST = 12;
  localparam int unsigned OVF_WR_HIST = 13;
  localparam int unsigned OVF_CYCLE = 14;
  localparam int unsigned OVF_RD_UNTRK = 15;
  localparam int unsigned OVF_WR_UNTRK = 16;
  localparam int unsigned OVF_W = 17;

  // Snapshot words: offset OFS_SNAP + 4 k
  localparam int unsigned SNAP_WORDS = 64;
  localparam int unsigned SNAP_IDX_W = 6;
  localparam int unsigned SW_CYCLE_LO = 0;
  localparam int unsigned SW_CYCLE_HI = 1;
  localparam int unsigned SW_PEAK = 2;
  localparam int unsigned SW_OVF = 3;
  localparam int unsigned SW_RD_UNTRK = 4;
  localparam int unsigned SW_WR_UNTRK = 5;
  localparam int unsigned SW_WIN = 8;  // + 6 w + field
  localparam int unsigned SW_WIN_STRIDE = 6;
  localparam int unsigned SWF_RD_COUNT = 0;
  localparam int unsigned SWF_WR_COUNT = 1;
  localparam int unsigned SWF_RD_BYTES_LO = 2;
  localparam int unsigned SWF_RD_BYTES_HI = 3;
  localparam int unsigned SWF_WR_BYTES_LO = 4;
  localparam int unsigned SWF_WR_BYTES_HI = 5;
  localparam int unsigned SW_RD_HIST = 32;  // + k
  localparam int unsigned SW_WR_HIST = 48;  // + k
  localparam int unsigned PEAK_WR_POS = 16;  // PMU_SNAP_PEAK: write peak position

  // Snapshot word k is a register of a monitor with hist_bins bins.
  function automatic logic snap_mapped(input int unsigned k, input int unsigned hist_bins);
    if (k <= SW_WR_UNTRK) return 1'b1;
    if ((k >= SW_WIN) && (k < SW_WIN + NUM_WIN * SW_WIN_STRIDE)) return 1'b1;
    if ((k >= SW_RD_HIST) && (k < SW_RD_HIST + hist_bins)) return 1'b1;
    if ((k >= SW_WR_HIST) && (k < SW_WR_HIST + hist_bins)) return 1'b1;
    return 1'b0;
  endfunction

endpackage
