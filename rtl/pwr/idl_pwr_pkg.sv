// idl_pwr_pkg: channel states, register offsets, fields and reset values of the power and
// clock controller (idl_pwr, doc/pwr.rst).
package idl_pwr_pkg;
  import idl_pkg::*;

  // verilog_format: off

  // Device-side Q-Channel states (doc/pwr.rst, Q-Channel state machine). Q_CONTINUE of the
  // low-power interface specification is the time between QREQn rising and the edge that
  // leaves Q_DENIED; it has no state of its own.
  typedef enum logic [2:0] {
    Q_RUN     = 3'd0,  // QREQn high, QACCEPTn high, QDENY low
    Q_REQUEST = 3'd1,  // QREQn low, preparing (or held)
    Q_STOPPED = 3'd2,  // QACCEPTn low: quiesced
    Q_EXIT    = 3'd3,  // QREQn high again, restoring; QACCEPTn still low
    Q_DENIED  = 3'd4   // QDENY high until QREQn rises
  } pwr_qstate_e;

  // System stop of the system always-on part (idl_pwr_sys, doc/pwr.rst, Subsystem quiesce).
  typedef enum logic {
    SSTOP_RUN = 1'b0,  // system root gate open (or open on activity): no stop acknowledged
    SSTOP_ACK = 1'b1   // stop acknowledged: no APB access open, no AXI write outstanding
  } pwr_sstate_e;

  localparam int unsigned TMO_W    = 16;  // PWR_TIMEOUT width (trace cycles)
  localparam int unsigned IDLE_W   = 16;  // PWR_SRC_IDLE width and idle counter width
  localparam int unsigned EVCNT_W  = 8;   // accept and deny counters, modulo 256
  localparam int unsigned WAKE_W   = 4;   // wake source classes of PWR_WAKE_EN
  localparam int unsigned OUTST_W  = 3;   // outstanding AXI writes of the memory sink, 0..7

  // Register offsets of frame 7
  localparam logic [FRAME_OFS_W-1:0] OFS_CTRL     = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] OFS_WAKE_EN  = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] OFS_TIMEOUT  = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] OFS_SRC_IDLE = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] OFS_STATUS   = 12'h010;
  localparam logic [FRAME_OFS_W-1:0] OFS_QREQ     = 12'h014;
  localparam logic [FRAME_OFS_W-1:0] OFS_CORE_CNT = 12'h020;  // + 4 i
  localparam logic [FRAME_OFS_W-1:0] OFS_SYS_CNT  = 12'h030;

  // PWR_CTRL fields
  localparam int unsigned CTRL_CORE_Q_EN = 0;
  localparam int unsigned CTRL_SYS_Q_EN  = 1;
  localparam int unsigned CTRL_SRC_CG_EN = 2;
  localparam int unsigned CTRL_W         = 3;

  // PWR_WAKE_EN fields
  localparam int unsigned WAKE_TAP    = 0;  // jtag_active
  localparam int unsigned WAKE_HALTED = 1;  // a core's halted input changed
  localparam int unsigned WAKE_QREQ   = 2;  // a core's Q-Channel request changed
  localparam int unsigned WAKE_APB    = 3;  // APB select

  // PWR_STATUS fields (core fields at base + i)
  localparam int unsigned ST_CORE_ACC  = 0;
  localparam int unsigned ST_CORE_DENY = 4;
  localparam int unsigned ST_SYS_ACC   = 8;
  localparam int unsigned ST_SYS_DENY  = 9;
  localparam int unsigned ST_CORE_TMO  = 12;
  localparam int unsigned ST_SYS_TMO   = 16;
  localparam int unsigned ST_SINK_CG   = 17;
  localparam int unsigned ST_MSINK_CG  = 18;
  localparam int unsigned ST_CORE_GATE = 20;

  // PWR_QREQ fields
  localparam int unsigned QREQ_CORE = 0;
  localparam int unsigned QREQ_SYS  = 8;

  // Reset values
  localparam logic [CTRL_W-1:0] CTRL_RESET     = 3'b111;
  localparam logic [WAKE_W-1:0] WAKE_EN_RESET  = 4'hF;
  localparam logic [TMO_W-1:0]  TIMEOUT_RESET  = 16'd1024;
  localparam logic [IDLE_W-1:0] SRC_IDLE_RESET = 16'd16;

  // verilog_format: on

endpackage
