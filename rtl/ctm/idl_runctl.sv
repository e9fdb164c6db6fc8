// idl_runctl: run control of one core (core domain) and its crossings to the hub (doc/ctm.rst).
// Function: four-phase halt handshake (rc_halt_req_o held until rc_halted_i, then released),
//   resume handshake (rc_resume_req_o held until rc_running_i), single step (rc_step_o with
//   the resume; one retired instruction on rt_valid_i ends it with a halt request). Commands
//   from the hub arrive through idl_cdc_req_ack into a command register that a newer command
//   overwrites; comparator hits and the halted, step-done and resumed events cross into the
//   system domain through idl_sync_pulse (pending flag while busy), the status levels through
//   idl_sync_2ff. With the SoC's invasive debug enable low (its own idl_sync_2ff) no halt
//   or resume handshake starts and every command is dropped; an open handshake completes.
// Latency: hub request register to rc_halt_req_o 3 core cycles (2 to 3 to the delivery, then
//   the output register); hit to hit_o, event to evt_*_o 1 core plus 3 to 4 system cycles
//   when the synchronizer is free; status 2 to 3 system cycles.
// Handshakes: cmd_valid_i only while cmd_busy_o is low; the command is answered in the cycle
//   it arrives. Core pins: the protocol of doc/ctm.rst (Run control of one core).
module idl_runctl
  import idl_pkg::*;
  import idl_ctm_pkg::*;
#(
  parameter int unsigned  RETIRE_WIDTH = 2,              // retirement slots, 1 or 2
  localparam int unsigned RW           = RETIRE_WIDTH,
  localparam int unsigned ITYPE_W      = $bits(itype_e)  // retirement instruction type
) (
  // core domain: clock, reset, retirement and comparator hits
  input  logic                      clk_i,            // core clock
  input  logic                      rst_ni,           // core synchronous reset
  input  logic [RW-1:0]             rt_valid_i,       // retirement slot valid
  input  logic [RW-1:0][ITYPE_W-1:0] rt_itype_i,      // retirement instruction type
  input  logic [NUM_CMP-1:0]        cmp_hit_i,        // comparator hit pulses of this core
  // core domain: run-control pins
  output logic                      rc_halt_req_o,    // halt request
  input  logic                      rc_halted_i,      // core halted
  output logic                      rc_resume_req_o,  // resume request
  input  logic                      rc_running_i,     // core running
  output logic                      rc_step_o,        // with the resume: single step
  input  logic                      dbgen_i,          // auth_dbgen_i (asynchronous)
  // system domain: clock and reset
  input  logic                      sys_clk_i,        // system clock
  input  logic                      sys_rst_ni,       // system synchronous reset
  // system domain: command from the hub
  input  logic                      cmd_valid_i,      // one-cycle request, only while not busy
  input  rc_cmd_e                   cmd_i,            // command, with cmd_valid_i
  output logic                      cmd_busy_o,       // command crossing in progress
  // system domain: hits, events and status to the hub
  output logic [NUM_CMP-1:0]        hit_o,            // comparator hit pulses
  output logic                      evt_halted_o,     // pulse: halted, not at a step's end
  output logic                      evt_step_o,       // pulse: halted at the end of a step
  output logic                      evt_resumed_o,    // pulse: resumed
  output rc_status_t                status_o          // status levels, synchronized
);

  if (RETIRE_WIDTH < 1 || RETIRE_WIDTH > 2) begin : g_check_retire
    $error("idl_runctl: RETIRE_WIDTH must be 1 or 2");
  end

  // Run-control events in crossing order: resumed first when both are pending.
  localparam int unsigned EV_RES = 0;  // resumed
  localparam int unsigned EV_HLT = 1;  // halted, not at a step's end
  localparam int unsigned EV_STP = 2;  // halted at the end of a step
  localparam int unsigned NUM_EV = 3;

  // ---------------------------------------------------------------------------------------
  // Command crossing (system -> core)
  // ---------------------------------------------------------------------------------------
  logic                        cmd_arrive;  // core domain: a command is delivered this cycle
  logic [$bits(rc_cmd_e)-1:0]  cmd_data;    // its payload, stable while delivered
  logic    unused_rsp;
  logic    unused_rsp_data;

  idl_cdc_req_ack #(
    .REQ_W($bits(rc_cmd_e)),
    .RSP_W(1)
  ) u_cmd_cdc (
    .src_clk_i     (sys_clk_i),
    .src_rst_ni    (sys_rst_ni),
    .src_req_i     (cmd_valid_i),
    .src_req_data_i(cmd_i),
    .src_busy_o    (cmd_busy_o),
    .src_rsp_o     (unused_rsp),
    .src_rsp_data_o(unused_rsp_data),
    .dst_clk_i     (clk_i),
    .dst_rst_ni    (rst_ni),
    .dst_req_o     (cmd_arrive),
    .dst_req_data_o(cmd_data),
    .dst_rsp_i     (cmd_arrive),
    .dst_rsp_data_i(1'b0)
  );

  // ---------------------------------------------------------------------------------------
  // Core-domain state
  // ---------------------------------------------------------------------------------------
  rc_state_e             state_q;
  rc_state_e             state_d;
  rc_state_e             state_fsm;    // next state of the handshake rules
  logic                  consume_fsm;  // their consume
  logic                  dbgen;        // invasive debug enable, synchronized
  rc_cmd_e               cmd_q;        // command register: last command not yet acted on
  rc_cmd_e               cmd_d;
  rc_cmd_e               cmd_cur;      // command register with this cycle's arrival
  logic                  consume;      // the FSM acts on or drops cmd_cur this cycle
  logic                  halted_q;     // rc_halted_i of the previous cycle
  logic                  running_q;    // rc_running_i of the previous cycle
  logic                  halt_req_q;   // rc_halt_req_o register
  logic                  resume_req_q; // rc_resume_req_o register
  logic                  step_out_q;   // rc_step_o register
  logic                  step_q;       // step flag: from a step's resume to the next halt
  logic                  step_d;
  logic [STEP_RET_W-1:0] step_ret_q;   // retirements counted in the current or last step
  logic [STEP_RET_W-1:0] step_ret_d;
  logic                  busy_q;       // status: handshake open, step flag or command held
  logic                  busy_d;
  logic                  ev_idle;      // no run-control event pending or crossing

  assign cmd_cur = cmd_arrive ? rc_cmd_e'(cmd_data) : cmd_q;

  // ---- step count: retired slots (trap slots are not retirements) ------------------------
  logic [STEP_RET_W:0] retired;  // slots retired this cycle, 0 to 2
  logic [STEP_RET_W:0] ret_sum;  // count with this cycle, one bit for saturation
  logic                step_done_ret;  // the step has retired at least one instruction

  always_comb begin
    retired = '0;
    for (int unsigned s = 0; s < RW; s++) begin
      if (rt_valid_i[s] && (itype_e'(rt_itype_i[s]) != ITYPE_EXC)
          && (itype_e'(rt_itype_i[s]) != ITYPE_INT)) begin
        retired = retired + 1'b1;
      end
    end
    ret_sum = {1'b0, step_ret_q} + retired;
  end

  assign step_done_ret = step_q && (ret_sum != '0);

  // ---- handshake state machine ---------------------------------------------------------
  always_comb begin
    state_fsm   = state_q;
    consume_fsm = 1'b0;
    unique case (state_q)
      RC_ST_RUN: begin
        if (rc_halted_i) begin
          state_fsm = RC_ST_HALTED;  // halted by itself; the command is acted on in HALTED
        end else begin
          consume_fsm = cmd_cur != RC_CMD_NONE;  // halt acts; resume and step are dropped
          if (cmd_cur == RC_CMD_HALT || step_done_ret) begin
            state_fsm = RC_ST_HALT;
          end
        end
      end
      RC_ST_HALT: begin
        consume_fsm = cmd_cur == RC_CMD_HALT;  // merged; resume and step wait for the halt
        if (rc_halted_i) begin
          state_fsm = RC_ST_HALTED;
        end
      end
      RC_ST_HALTED: begin
        if (!rc_halted_i) begin
          state_fsm = RC_ST_RUN;  // left the halt without a resume request (core reset)
        end else if (cmd_cur == RC_CMD_HALT) begin
          consume_fsm = 1'b1;  // already halted
        end else if (cmd_cur != RC_CMD_NONE && ev_idle) begin
          consume_fsm = 1'b1;
          state_fsm = RC_ST_RESUME;
        end
      end
      RC_ST_RESUME: begin
        // A halt waits for the resume to complete; resume and step are dropped.
        consume_fsm = (cmd_cur == RC_CMD_RESUME) || (cmd_cur == RC_CMD_STEP);
        if (rc_running_i) begin
          state_fsm = RC_ST_RUN;
        end
      end
      default: state_fsm = RC_ST_RUN;
    endcase
  end

  // ---- invasive debug gate (doc/auth.rst) -----------------------------------------------
  // With the enable low no handshake starts (RUN to HALT, HALTED to RESUME) and every command
  // is dropped in every state, so none waits for the enable to return; a handshake already
  // open completes by the rules above (the core protocol has no withdrawal).
  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b1)
  ) u_sync_dbgen (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (dbgen_i),
    .q_o   (dbgen)
  );

  always_comb begin
    state_d = state_fsm;
    consume = consume_fsm;
    if (!dbgen) begin
      consume = cmd_cur != RC_CMD_NONE;
      if ((state_q == RC_ST_RUN) && (state_fsm == RC_ST_HALT)) begin
        state_d = RC_ST_RUN;
      end
      if ((state_q == RC_ST_HALTED) && (state_fsm == RC_ST_RESUME)) begin
        state_d = RC_ST_HALTED;
      end
    end
  end

  assign cmd_d = consume ? RC_CMD_NONE : cmd_cur;

  // ---- step flag and count -------------------------------------------------------------
  always_comb begin
    step_d     = step_q;
    step_ret_d = step_ret_q;
    if (state_q == RC_ST_HALTED && state_d == RC_ST_RESUME) begin
      // Only a step clears the count: after a plain resume STEP_RET keeps the last step's.
      step_d = cmd_cur == RC_CMD_STEP;
      if (cmd_cur == RC_CMD_STEP) begin
        step_ret_d = '0;
      end
    end else if ((state_d == RC_ST_HALTED) || (state_q == RC_ST_HALTED)) begin
      step_d = 1'b0;  // any halt ends the step; so does leaving the halt without a resume
    end else if (!dbgen && (state_q == RC_ST_RUN)) begin
      step_d = 1'b0;  // the step's halt will not be requested: the step is abandoned
    end
    if (step_q) begin
      step_ret_d = ret_sum[STEP_RET_W] ? '1 : ret_sum[STEP_RET_W-1:0];
    end
  end

  assign busy_d = (state_d == RC_ST_HALT) || (state_d == RC_ST_RESUME) || step_d
                  || (cmd_d != RC_CMD_NONE);

  // ---- registers -----------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= RC_ST_RUN;
      cmd_q        <= RC_CMD_NONE;
      halted_q     <= 1'b0;
      running_q    <= 1'b0;
      halt_req_q   <= 1'b0;
      resume_req_q <= 1'b0;
      step_out_q   <= 1'b0;
      step_q       <= 1'b0;
      step_ret_q   <= '0;
      busy_q       <= 1'b0;
    end else begin
      state_q      <= state_d;
      cmd_q        <= cmd_d;
      halted_q     <= rc_halted_i;
      running_q    <= rc_running_i;
      halt_req_q   <= state_d == RC_ST_HALT;
      resume_req_q <= state_d == RC_ST_RESUME;
      step_out_q   <= (state_d == RC_ST_RESUME) && step_d;
      step_q       <= step_d;
      step_ret_q   <= step_ret_d;
      busy_q       <= busy_d;
    end
  end

  assign rc_halt_req_o   = halt_req_q;
  assign rc_resume_req_o = resume_req_q;
  assign rc_step_o       = step_out_q;

  // ---------------------------------------------------------------------------------------
  // Run-control events (core -> system), one synchronizer each, offered one at a time
  // ---------------------------------------------------------------------------------------
  logic [NUM_EV-1:0] ev_new;   // edges of this cycle
  logic [NUM_EV-1:0] ev_pend_q;
  logic [NUM_EV-1:0] ev_pend_d;
  logic [NUM_EV-1:0] ev_want;  // pending or new
  logic [NUM_EV-1:0] ev_send;  // into the synchronizer this cycle (at most one)
  logic [NUM_EV-1:0] ev_busy;
  logic [NUM_EV-1:0] ev_dst;   // system-domain pulses

  always_comb begin
    ev_new         = '0;
    ev_new[EV_RES] = rc_running_i && !running_q;
    ev_new[EV_HLT] = rc_halted_i && !halted_q && !step_q;
    ev_new[EV_STP] = rc_halted_i && !halted_q && step_q;
    ev_want        = ev_pend_q | ev_new;
  end

  // Resumed before halted: when both wait, the resume is the older (a resume does not start
  // while a halted event waits, but a halt can follow a resume at once).
  always_comb begin
    ev_send = '0;
    if (ev_busy == '0) begin
      if (ev_want[EV_RES]) begin
        ev_send[EV_RES] = 1'b1;
      end else if (ev_want[EV_HLT]) begin
        ev_send[EV_HLT] = 1'b1;
      end else if (ev_want[EV_STP]) begin
        ev_send[EV_STP] = 1'b1;
      end
    end
    ev_pend_d = ev_want & ~ev_send;
  end

  assign ev_idle = (ev_busy == '0) && (ev_pend_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ev_pend_q <= '0;
    end else begin
      ev_pend_q <= ev_pend_d;
    end
  end

  for (genvar e = 0; e < NUM_EV; e++) begin : g_ev
    idl_sync_pulse u_sync_ev (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_pulse_i(ev_send[e]),
      .src_busy_o (ev_busy[e]),
      .dst_clk_i  (sys_clk_i),
      .dst_rst_ni (sys_rst_ni),
      .dst_pulse_o(ev_dst[e])
    );
  end

  assign evt_resumed_o = ev_dst[EV_RES];
  assign evt_halted_o  = ev_dst[EV_HLT];
  assign evt_step_o    = ev_dst[EV_STP];

  // ---------------------------------------------------------------------------------------
  // Comparator hits (core -> system): pending flag while the synchronizer is busy
  // ---------------------------------------------------------------------------------------
  logic [NUM_CMP-1:0] hit_pend_q;
  logic [NUM_CMP-1:0] hit_want;
  logic [NUM_CMP-1:0] hit_busy;

  assign hit_want = cmp_hit_i | hit_pend_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hit_pend_q <= '0;
    end else begin
      hit_pend_q <= hit_want & hit_busy;
    end
  end

  for (genvar k = 0; k < NUM_CMP; k++) begin : g_hit
    idl_sync_pulse u_sync_hit (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_pulse_i(hit_want[k] && !hit_busy[k]),
      .src_busy_o (hit_busy[k]),
      .dst_clk_i  (sys_clk_i),
      .dst_rst_ni (sys_rst_ni),
      .dst_pulse_o(hit_o[k])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Status levels (core -> system); every bit is a core-domain register
  // ---------------------------------------------------------------------------------------
  rc_status_t status_core;

  always_comb begin
    status_core.step_ret    = step_ret_q;
    status_core.busy        = busy_q;
    status_core.step_open   = step_q;
    status_core.resume_open = resume_req_q;
    status_core.halt_open   = halt_req_q;
    status_core.running     = running_q;
    status_core.halted      = halted_q;
  end

  idl_sync_2ff #(
    .W(RC_STATUS_W)
  ) u_sync_status (
    .clk_i (sys_clk_i),
    .rst_ni(sys_rst_ni),
    .d_i   (status_core),
    .q_o   (status_o)
  );

  logic unused;
  assign unused = ^{unused_rsp, unused_rsp_data};

endmodule
