// idl_ctm_pkg: event input numbers, output bits, run-control commands and states, the
// per-core status record and the frame 6 register map of the cross-trigger matrix (idl_ctm)
// and the per-core run control (idl_runctl), as defined in doc/ctm.rst.
package idl_ctm_pkg;
  import idl_pkg::*;

  // verilog_format: off

  // ---------------------------------------------------------------------------------------
  // Event inputs of the matrix: bit e of the event vector and of CTM_IN_CH
  // ---------------------------------------------------------------------------------------
  localparam int unsigned CTM_NUM_EVT   = 32;
  localparam int unsigned CTM_EVT_CMP0  = 0;   // 0..7: comparator k direct hit
  localparam int unsigned CTM_EVT_TRIG  = 8;   // trigger output
  localparam int unsigned CTM_EVT_HALT0 = 12;  // 12..15: core i halted (not at a step's end)
  localparam int unsigned CTM_EVT_MON0  = 16;  // 16..19: monitor j counter overflow
  // implemented inputs: comparators, trigger, core halted, monitor overflow
  localparam logic [CTM_NUM_EVT-1:0] CTM_EVT_IMPL = 32'h000F_F1FF;

  // ---------------------------------------------------------------------------------------
  // Outputs of one channel: bit of CTM_OUT_CH
  // ---------------------------------------------------------------------------------------
  localparam int unsigned CTM_OUT_HALT0 = 0;   // 0..3: halt core i
  localparam int unsigned CTM_OUT_RES0  = 4;   // 4..7: resume core i
  localparam int unsigned CTM_OUT_EXT   = 8;   // trigger unit ext_trig_i[ch]
  localparam int unsigned CTM_OUT_IRQ   = 9;   // interrupt
  localparam int unsigned CTM_OUT_W     = 10;

  // ---------------------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------------------
  // Command from the hub to idl_runctl (payload of the command crossing).
  typedef enum logic [1:0] {
    RC_CMD_NONE   = 2'd0,  // no command (command register empty)
    RC_CMD_HALT   = 2'd1,  // halt the core
    RC_CMD_RESUME = 2'd2,  // resume the core
    RC_CMD_STEP   = 2'd3   // resume for one instruction, then halt
  } rc_cmd_e;

  // State of the run-control handshake of one core.
  typedef enum logic [1:0] {
    RC_ST_RUN    = 2'd0,  // no handshake open, core not halted
    RC_ST_HALT   = 2'd1,  // rc_halt_req_o high, waiting for rc_halted_i
    RC_ST_HALTED = 2'd2,  // core halted, no handshake open
    RC_ST_RESUME = 2'd3   // rc_resume_req_o high, waiting for rc_running_i
  } rc_state_e;

  localparam int unsigned GRP_W      = 2;  // halt or resume group number
  localparam int unsigned STEP_RET_W = 2;  // instructions retired by a step, saturating

  // Status of one core, from core-domain registers through idl_sync_2ff; bit order is that
  // of RC_STATUS_i[7:0] (halted is bit 0).
  typedef struct packed {
    logic [STEP_RET_W-1:0] step_ret;     // instructions retired by the last step
    logic                  busy;         // handshake open, step flag or command held
    logic                  step_open;    // step flag
    logic                  resume_open;  // rc_resume_req_o
    logic                  halt_open;    // rc_halt_req_o
    logic                  running;      // rc_running_i, registered
    logic                  halted;       // rc_halted_i, registered
  } rc_status_t;

  localparam int unsigned RC_STATUS_W = $bits(rc_status_t);

  // ---------------------------------------------------------------------------------------
  // Frame 6 register offsets and fields
  // ---------------------------------------------------------------------------------------
  localparam logic [FRAME_OFS_W-1:0] COFS_GATE       = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] COFS_SWPULSE    = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] COFS_CH_STATUS  = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] COFS_INT_STATUS = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] COFS_IN0        = 12'h010;  // + 4 ch
  localparam logic [FRAME_OFS_W-1:0] COFS_OUT0       = 12'h020;  // + 4 ch
  localparam logic [FRAME_OFS_W-1:0] COFS_RC0        = 12'h100;  // + 0x10 i
  // word inside a per-core block (offset[3:2])
  localparam logic [1:0] RCW_CTRL   = 2'd0;
  localparam logic [1:0] RCW_CMD    = 2'd1;
  localparam logic [1:0] RCW_STATUS = 2'd2;
  localparam logic [1:0] RCW_EVENT  = 2'd3;

  // RC_CTRL_i
  localparam int unsigned RCC_HGRP    = 0;  // [1:0]
  localparam int unsigned RCC_HGRP_EN = 2;
  localparam int unsigned RCC_RGRP    = 4;  // [5:4]
  localparam int unsigned RCC_RGRP_EN = 6;
  // RC_CMD_i
  localparam int unsigned RCM_HALT    = 0;
  localparam int unsigned RCM_RESUME  = 1;
  localparam int unsigned RCM_STEP    = 2;
  // RC_STATUS_i: [7:0] rc_status_t, then the hub's own state
  localparam int unsigned RCS_BUSY    = 5;
  localparam int unsigned RCS_Q_GRANT = 8;
  localparam int unsigned RCS_Q_DENY  = 9;
  localparam int unsigned RCS_Q_ACT   = 10;
  localparam int unsigned RCS_WAKE    = 11;
  // RC_EVENT_i
  localparam int unsigned RCE_HALTED  = 0;
  localparam int unsigned RCE_STEP    = 1;
  localparam int unsigned RCE_RESUMED = 2;
  localparam int unsigned RCE_W       = 3;

  // verilog_format: on

endpackage
