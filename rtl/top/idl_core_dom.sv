// idl_core_dom: the core-domain block of one core (flat ports, a layout unit of its own).
// Function: idl_core_trace (timestamp receiver, instruction encoder, source link into the
//   trace domain), idl_ite_seqx (the trigger sequencer's state into the core domain, for the
//   encoder's filter) and idl_runctl (run-control pins, the crossing of the hub's commands and
//   of the core's hits, events and status into the system domain). The encoder's register
//   frame 16 + i arrives flat from its bridge (core side) and is rebuilt as an idl_reg_if.
//   The data-address retirement inputs are collected here until the data-address encoder
//   is built (no function yet).
// Clocks: clk_i (core_gclk[i]) for the encoder, the receiver and the run control's core
//   side; trace_gclk_i for the source link's FIFO read side; sys_gclk_i for the run control's
//   system side and the sequencer state's system-side register; core_clk_i (before the root
//   gate) for the reset synchronizer only. Every crossing is inside idl_src_link, idl_runctl
//   or idl_ite_seqx (common cells).
// Latency: as in idl_core_trace and idl_runctl.
// Handshakes: reg_* is an idl_reg_if device (req held until the ack pulse); fifo_valid_o /
//   fifo_ready_i valid/ready on the trace clock; cmd_valid_i only while cmd_busy_o is low.
module idl_core_dom
  import idl_pkg::*;
#(
  parameter int unsigned  RETIRE_WIDTH = 2,                   // retirement slots per cycle
  parameter int unsigned  DICT_ENTRIES = 16,                  // address dictionary entries
  parameter int unsigned  W            = 64,                  // funnel word width (FUNNEL_W)
  localparam int unsigned RW           = RETIRE_WIDTH,
  localparam int unsigned NB_W         = $clog2(W / 8) + 1,   // byte count width of a word
  localparam int unsigned ITYPE_W      = $bits(itype_e)       // instruction type width
) (
  // input clock, asynchronous reset, DFT (for the reset synchronizer)
  input  logic                              core_clk_i,        // core clock, before its gate
  input  logic                              rst_ni,            // asynchronous reset
  input  logic                              dft_test_mode_i,   // reset bypass
  output logic                              rst_no,            // core synchronous reset
  // core domain
  input  logic                              clk_i,             // core clock (root-gated)
  input  logic                              scan_en_i,         // DFT: clock gates open
  input  logic                              cg_force_i,        // power policy: gate open
  // retirement ingress (core domain)
  input  logic [RW-1:0]                     rt_valid_i,        // slot valid, for run control
  input  logic [RW-1:0]                     rt_valid_iso_i,    // slot valid, isolated
  input  logic [RW-1:0][PC_W-1:0]           rt_pc_i,           // pc or epc
  input  logic [RW-1:0][ITYPE_W-1:0]        rt_itype_i,        // instruction type
  input  logic [RW-1:0][PRIV_W-1:0]         rt_priv_i,         // privilege level
  input  logic [RW-1:0][CAUSE_W-1:0]        rt_cause_i,        // trap cause
  // data-address retirement (core domain), no consumer yet
  input  logic [RW-1:0]                     rt_mem_valid_i,    // slot is a load or store
  input  logic [RW-1:0]                     rt_mem_store_i,    // store (1) or load (0)
  input  logic [RW-1:0][1:0]                rt_mem_size_i,     // log2 of the access bytes
  input  logic [RW-1:0][PC_W-1:0]           rt_mem_addr_i,     // virtual data address
  // run-control pins (core domain)
  output logic                              rc_halt_req_o,     // halt request
  input  logic                              rc_halted_i,       // core halted
  output logic                              rc_resume_req_o,   // resume request
  input  logic                              rc_running_i,      // core running
  output logic                              rc_step_o,         // single step
  input  logic [NUM_CMP-1:0]                cmp_hit_i,         // trigger comparator hits
  input  logic [1:0]                        seq_state_i,       // sequencer state (system)
  // register frame 16 + i of the encoder (core domain, device side of its bridge)
  input  logic                              reg_req_i,         // access request
  input  logic                              reg_we_i,          // write
  input  logic [FRAME_OFS_W-1:0]            reg_addr_i,        // byte offset in the frame
  input  logic [REG_DATA_W-1:0]             reg_wdata_i,       // write data
  input  logic [REG_STRB_W-1:0]             reg_wstrb_i,       // write strobes
  output logic                              reg_ack_o,         // completion pulse
  output logic [REG_DATA_W-1:0]             reg_rdata_o,       // read data, with the ack
  output logic                              reg_err_o,         // error, with the ack
  // SoC debug enables (asynchronous levels, doc/auth.rst), synchronized inside
  input  logic                              auth_dbgen_i,      // invasive: run control
  input  logic                              auth_niden_i,      // non-invasive: trace
  // status (core domain)
  output logic                              idle_o,            // encoder and packetizer idle
  // system domain: run-control commands and events (idl_runctl's system side)
  input  logic                              sys_gclk_i,        // system clock (root-gated)
  input  logic                              sys_rst_ni,        // system synchronous reset
  input  logic                              cmd_valid_i,       // hub command
  input  idl_ctm_pkg::rc_cmd_e              cmd_i,             // command, with cmd_valid_i
  output logic                              cmd_busy_o,        // command crossing in progress
  output logic [NUM_CMP-1:0]                hit_o,             // comparator hits, system
  output logic                              evt_halted_o,      // pulse: halted
  output logic                              evt_step_o,        // pulse: halted after a step
  output logic                              evt_resumed_o,     // pulse: resumed
  output idl_ctm_pkg::rc_status_t           status_o,          // status levels
  // trace domain: timestamp, flush and the source link's FIFO read side
  input  logic                              trace_gclk_i,      // trace clock (root-gated)
  input  logic                              trace_rst_ni,      // trace synchronous reset
  input  logic [TS_W-1:0]                   ts_gray_i,         // Gray timestamp register
  input  logic                              ts_jump_i,         // jump flag register
  input  logic                              flush_req_i,       // pulse: flush this source
  input  logic                              flush_sync_i,      // with SYNC (with the pulse)
  output logic                              flush_sync_busy_o, // SYNC flush in flight
  output logic                              fifo_valid_o,      // word for the funnel
  input  logic                              fifo_ready_i,      // funnel takes it
  output logic [W-1:0]                      fifo_data_o,       // word bytes
  output logic [NB_W-1:0]                   fifo_nbytes_o,     // valid bytes
  output logic                              fifo_eop_o,        // last word of a packet
  output logic                              fifo_marker_o      // flush marker
);

  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();

  // ---- reset synchronizer (test-mode bypass), 2 cycles of the input clock to leave ------
  logic rst_n;

  idl_rst_sync u_rst_sync (
    .clk_i      (core_clk_i),
    .rst_ni     (rst_ni),
    .test_mode_i(dft_test_mode_i),
    .rst_no     (rst_n)
  );

  assign rst_no = rst_n;

  assign regs.req    = reg_req_i;
  assign regs.we     = reg_we_i;
  assign regs.addr   = reg_addr_i;
  assign regs.wdata  = reg_wdata_i;
  assign regs.wstrb  = reg_wstrb_i;
  assign reg_ack_o   = regs.ack;
  assign reg_rdata_o = regs.rdata;
  assign reg_err_o   = regs.err;

  // ---- sequencer state crossing (system to core domain) ---------------------------------
  // The trigger sequencer's state for the encoder's sequencer-state filter (doc/filter.rst):
  // the system-side register and one request/acknowledge crossing into this core's clock.
  logic [idl_ite_pkg::SEQ_STATE_W-1:0] seq;  // the state as this core domain holds it

  idl_ite_seqx u_seqx (
    .sys_clk_i (sys_gclk_i),
    .sys_rst_ni(sys_rst_ni),
    .state_i   (seq_state_i),
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .seq_o     (seq)
  );

  // ---- instruction trace ---------------------------------------------------------------
  idl_core_trace #(
    .RETIRE_WIDTH(RETIRE_WIDTH),
    .DICT_ENTRIES(DICT_ENTRIES),
    .W           (W)
  ) u_core_trace (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .scan_en_i        (scan_en_i),
    .cg_force_i       (cg_force_i),
    .rt_valid_i       (rt_valid_iso_i),
    .rt_pc_i          (rt_pc_i),
    .rt_itype_i       (rt_itype_i),
    .rt_priv_i        (rt_priv_i),
    .rt_cause_i       (rt_cause_i),
    .seq_i            (seq),
    .regs             (regs),
    .niden_i          (auth_niden_i),
    .idle_o           (idle_o),
    .trace_clk_i      (trace_gclk_i),
    .trace_rst_ni     (trace_rst_ni),
    .ts_gray_i        (ts_gray_i),
    .ts_jump_i        (ts_jump_i),
    .flush_req_i      (flush_req_i),
    .flush_sync_i     (flush_sync_i),
    .flush_sync_busy_o(flush_sync_busy_o),
    .fifo_valid_o     (fifo_valid_o),
    .fifo_ready_i     (fifo_ready_i),
    .fifo_data_o      (fifo_data_o),
    .fifo_nbytes_o    (fifo_nbytes_o),
    .fifo_eop_o       (fifo_eop_o),
    .fifo_marker_o    (fifo_marker_o)
  );

  // ---- run control ---------------------------------------------------------------------
  // It takes the retirement slots before the power controller's isolation.
  idl_runctl #(
    .RETIRE_WIDTH(RETIRE_WIDTH)
  ) u_runctl (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .rt_valid_i     (rt_valid_i),
    .rt_itype_i     (rt_itype_i),
    .cmp_hit_i      (cmp_hit_i),
    .rc_halt_req_o  (rc_halt_req_o),
    .rc_halted_i    (rc_halted_i),
    .rc_resume_req_o(rc_resume_req_o),
    .rc_running_i   (rc_running_i),
    .rc_step_o      (rc_step_o),
    .dbgen_i        (auth_dbgen_i),
    .sys_clk_i      (sys_gclk_i),
    .sys_rst_ni     (sys_rst_ni),
    .cmd_valid_i    (cmd_valid_i),
    .cmd_i          (cmd_i),
    .cmd_busy_o     (cmd_busy_o),
    .hit_o          (hit_o),
    .evt_halted_o   (evt_halted_o),
    .evt_step_o     (evt_step_o),
    .evt_resumed_o  (evt_resumed_o),
    .status_o       (status_o)
  );

  // ---- data-address retirement ---------------------------------------------------------
  // The data-address encoder is not built: its inputs have no consumer (doc/known_issues.rst).
  logic unused_rt_mem;
  assign unused_rt_mem = ^{rt_mem_valid_i, rt_mem_store_i, rt_mem_size_i, rt_mem_addr_i};

endmodule
