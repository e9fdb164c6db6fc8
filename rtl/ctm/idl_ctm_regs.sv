// idl_ctm_regs: register slice of the cross-trigger matrix and run control (frame 6, system
//   clock).
// Function: CTM_GATE, CTM_SWPULSE, CTM_CH_STATUS, CTM_INT_STATUS, CTM_IN_CH, CTM_OUT_CH and
//   per core RC_CTRL, RC_CMD, RC_STATUS, RC_EVENT, as in doc/ctm.rst; writes honour the byte
//   strobes; an unmapped offset, a per-core register of an absent core and an RC_CMD write
//   with more than one command bit answer err and change nothing. Sticky status bits: an
//   event in the cycle of a clearing write stays set.
// Latency: ack one cycle after req rises, with rdata and err; a write takes effect at that
//   edge, and the software pulses and commands it issues are high in the ack cycle.
// Handshakes: reg_* is the idl_reg_if device side (req held until ack).
module idl_ctm_regs
  import idl_pkg::*;
  import idl_ctm_pkg::*;
#(
  parameter int unsigned  NUM_CORES = 4,  // cores, 1 to 4
  localparam int unsigned NC        = NUM_CORES
) (
  // clock and reset
  input  logic                                  clk_i,          // system clock
  input  logic                                  rst_ni,         // synchronous reset
  // register bus (device)
  input  logic                                  reg_req_i,      // request, held until ack
  input  logic                                  reg_we_i,       // write
  /* verilator lint_off UNUSEDSIGNAL */ // addr[1:0]: registers are word aligned
  input  logic [FRAME_OFS_W-1:0]                reg_addr_i,     // byte offset in the frame
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [REG_DATA_W-1:0]                 reg_wdata_i,    // write data
  input  logic [REG_STRB_W-1:0]                 reg_wstrb_i,    // byte strobes
  output logic                                  reg_ack_o,      // one-cycle completion
  output logic [REG_DATA_W-1:0]                 reg_rdata_o,    // read data
  output logic                                  reg_err_o,      // unmapped or refused
  // matrix configuration out
  output logic [NUM_CTI_CH-1:0]                 gate_o,         // CTM_GATE
  output logic [NUM_CTI_CH-1:0][CTM_NUM_EVT-1:0] in_mask_o,     // CTM_IN_CH
  output logic [NUM_CTI_CH-1:0][CTM_OUT_W-1:0]  out_mask_o,     // CTM_OUT_CH
  output logic [NC-1:0][GRP_W-1:0]              hgrp_o,         // RC_CTRL.HGRP
  output logic [NC-1:0]                         hgrp_en_o,      // RC_CTRL.HGRP_EN
  output logic [NC-1:0][GRP_W-1:0]              rgrp_o,         // RC_CTRL.RGRP
  output logic [NC-1:0]                         rgrp_en_o,      // RC_CTRL.RGRP_EN
  // software pulses and commands out (one-cycle, in the ack cycle)
  output logic [NUM_CTI_CH-1:0]                 swpulse_o,      // CTM_SWPULSE
  output logic [NC-1:0]                         sw_halt_o,      // RC_CMD.HALT
  output logic [NC-1:0]                         sw_resume_o,    // RC_CMD.RESUME
  output logic [NC-1:0]                         sw_step_o,      // RC_CMD.STEP
  // status in
  input  logic [NUM_CTI_CH-1:0]                 chan_i,         // channel events, gated
  input  logic [NUM_CTI_CH-1:0]                 irq_chan_i,     // events routed to the irq
  input  rc_status_t [NC-1:0]                   status_i,       // synchronized core status
  input  logic [NC-1:0]                         rc_busy_i,      // hub: run control busy
  input  logic [NC-1:0]                         q_grant_i,      // quiesce granted
  input  logic [NC-1:0]                         q_deny_i,       // quiesce denied
  input  logic [NC-1:0]                         q_active_i,     // core quiesced
  input  logic [NC-1:0]                         wake_i,         // halt held, wake asked
  input  logic [NC-1:0]                         evt_halted_i,   // pulse: halted
  input  logic [NC-1:0]                         evt_step_i,     // pulse: step done
  input  logic [NC-1:0]                         evt_resumed_i   // pulse: resumed
);

  localparam int unsigned CHI_W = $clog2(NUM_CTI_CH);  // channel index
  localparam int unsigned CI_W = $clog2(MAX_CORES);  // core index
  localparam int unsigned NCMD = 3;  // RC_CMD command bits
  localparam int unsigned RCC_W = RCC_RGRP_EN + 1;  // RC_CTRL bits stored

  if (RCE_W > NUM_CTI_CH) begin : g_check_w1c
    $error("idl_ctm_regs: RC_EVENT must fit the W1C field width");
  end
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : g_check_cores
    $error("idl_ctm_regs: NUM_CORES must be 1 to 4");
  end

  // ---------------------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------------------
  logic                   ack_q;
  logic [REG_DATA_W-1:0]  rdata_q;
  logic                   err_q;
  logic                   acc;      // access accepted this cycle
  logic                   wr;       // mapped, accepted write
  logic                   mapped;   // offset is a register
  logic                   cmd_bad;  // RC_CMD write with more than one command bit
  logic [FRAME_OFS_W-1:0] ofs;      // word-aligned offset
  logic                   is_glob;  // CTM_GATE .. CTM_INT_STATUS
  logic                   is_in;    // CTM_IN_CH
  logic                   is_out;   // CTM_OUT_CH
  logic                   is_rc;    // per-core block of a present core
  logic [CHI_W-1:0]       ch_i;     // channel of CTM_IN_CH / CTM_OUT_CH
  logic [CI_W-1:0]        core_i;   // core of the per-core block
  logic [1:0]             rc_w;     // word in the per-core block
  logic [REG_DATA_W-1:0]  bmask;    // byte strobes as a bit mask
  logic [NUM_CTI_CH-1:0]  w1c;      // bits a W1C write clears (every W1C field is in [3:0])

  assign acc     = reg_req_i && !ack_q;
  assign ofs     = {reg_addr_i[FRAME_OFS_W-1:2], 2'b00};
  assign is_glob = ofs[FRAME_OFS_W-1:4] == COFS_GATE[FRAME_OFS_W-1:4];
  assign is_in   = ofs[FRAME_OFS_W-1:4] == COFS_IN0[FRAME_OFS_W-1:4];
  assign is_out  = ofs[FRAME_OFS_W-1:4] == COFS_OUT0[FRAME_OFS_W-1:4];
  assign ch_i    = ofs[2+:CHI_W];
  assign core_i  = ofs[4+:CI_W];
  assign rc_w    = ofs[3:2];
  assign is_rc   = (ofs[FRAME_OFS_W-1:6] == COFS_RC0[FRAME_OFS_W-1:6])
                   && (32'(core_i) < NC);
  assign mapped  = is_glob || is_in || is_out || is_rc;

  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      bmask[b*8+:8] = {8{reg_wstrb_i[b]}};
    end
  end

  assign w1c     = reg_wdata_i[NUM_CTI_CH-1:0] & bmask[NUM_CTI_CH-1:0];
  assign cmd_bad = is_rc && (rc_w == RCW_CMD) && reg_wstrb_i[0]
                   && ($countones(reg_wdata_i[NCMD-1:0]) > 1);
  assign wr      = acc && reg_we_i && mapped && !cmd_bad;

  function automatic logic [REG_DATA_W-1:0] wr32(input logic [REG_DATA_W-1:0] old,
                                                 input logic [REG_DATA_W-1:0] data,
                                                 input logic [REG_DATA_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Registers written by software
  // ---------------------------------------------------------------------------------------
  logic [NUM_CTI_CH-1:0]                  gate_q;
  logic [NUM_CTI_CH-1:0]                  gate_new;  // CTM_GATE after the write
  logic [NUM_CTI_CH-1:0][CTM_NUM_EVT-1:0] in_q;
  logic [NUM_CTI_CH-1:0][CTM_OUT_W-1:0]   out_q;
  logic [NC-1:0][RCC_W-1:0]               rc_ctrl_q;  // RC_CTRL_i [6:0]
  logic [RCC_W-1:0]                       rc_ctrl_new;  // RC_CTRL addressed, after the write
  localparam logic [REG_DATA_W-1:0] RC_CTRL_BITS =
      REG_DATA_W'((((1 << GRP_W) - 1) << RCC_HGRP) | (1 << RCC_HGRP_EN)
                  | (((1 << GRP_W) - 1) << RCC_RGRP) | (1 << RCC_RGRP_EN));
  localparam logic [REG_DATA_W-1:0] OUT_BITS = REG_DATA_W'((1 << CTM_OUT_W) - 1);

  logic wr_gate;
  logic wr_swpulse;
  logic wr_ch_status;
  logic wr_int_status;

  assign wr_gate       = wr && (ofs == COFS_GATE);
  assign wr_swpulse    = wr && (ofs == COFS_SWPULSE);
  assign wr_ch_status  = wr && (ofs == COFS_CH_STATUS);
  assign wr_int_status = wr && (ofs == COFS_INT_STATUS);

  assign gate_new = (gate_q & ~bmask[NUM_CTI_CH-1:0]) | (reg_wdata_i[NUM_CTI_CH-1:0]
                                                      & bmask[NUM_CTI_CH-1:0]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gate_q <= '0;
    end else if (wr_gate) begin
      gate_q <= gate_new;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_q  <= '0;
      out_q <= '0;
    end else if (wr && is_in) begin
      in_q[ch_i] <= wr32(in_q[ch_i], reg_wdata_i, bmask) & CTM_EVT_IMPL;
    end else if (wr && is_out) begin
      out_q[ch_i] <= CTM_OUT_W'(wr32(REG_DATA_W'(out_q[ch_i]), reg_wdata_i, bmask) & OUT_BITS);
    end
  end

  // The core addressed, by parallel compare (no index wider than the array).
  always_comb begin
    rc_ctrl_new = '0;
    for (int unsigned i = 0; i < NC; i++) begin
      if (32'(core_i) == i) begin
        rc_ctrl_new = RCC_W'(wr32(REG_DATA_W'(rc_ctrl_q[i]), reg_wdata_i, bmask) & RC_CTRL_BITS);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rc_ctrl_q <= '0;
    end else if (wr && is_rc && (rc_w == RCW_CTRL)) begin
      for (int unsigned i = 0; i < NC; i++) begin
        if (32'(core_i) == i) begin
          rc_ctrl_q[i] <= rc_ctrl_new;
        end
      end
    end
  end

  // ---- software pulses and commands, high in the ack cycle -----------------------------
  logic [NUM_CTI_CH-1:0] swpulse_q;
  logic [NC-1:0]         sw_halt_q;
  logic [NC-1:0]         sw_resume_q;
  logic [NC-1:0]         sw_step_q;
  logic                  wr_cmd;

  assign wr_cmd = wr && is_rc && (rc_w == RCW_CMD) && reg_wstrb_i[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      swpulse_q   <= '0;
      sw_halt_q   <= '0;
      sw_resume_q <= '0;
      sw_step_q   <= '0;
    end else begin
      swpulse_q <= (wr_swpulse && reg_wstrb_i[0]) ? reg_wdata_i[NUM_CTI_CH-1:0] : '0;
      for (int unsigned i = 0; i < NC; i++) begin
        sw_halt_q[i]   <= wr_cmd && (32'(core_i) == i) && reg_wdata_i[RCM_HALT];
        sw_resume_q[i] <= wr_cmd && (32'(core_i) == i) && reg_wdata_i[RCM_RESUME];
        sw_step_q[i]   <= wr_cmd && (32'(core_i) == i) && reg_wdata_i[RCM_STEP];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sticky status (W1C): an event wins over a clear in the same cycle
  // ---------------------------------------------------------------------------------------
  logic [NUM_CTI_CH-1:0]     ch_status_q;
  logic [NUM_CTI_CH-1:0]     int_status_q;
  logic [NC-1:0][RCE_W-1:0]  rc_event_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ch_status_q  <= '0;
      int_status_q <= '0;
    end else begin
      ch_status_q  <= (ch_status_q & ~(wr_ch_status ? w1c : '0)) | chan_i;
      int_status_q <= (int_status_q & ~(wr_int_status ? w1c : '0))
                      | irq_chan_i;
    end
  end

  for (genvar i = 0; i < NC; i++) begin : g_event
    logic             wr_event;  // W1C write of RC_EVENT_i
    logic [RCE_W-1:0] set;

    assign wr_event = wr && is_rc && (rc_w == RCW_EVENT) && (32'(core_i) == i);

    always_comb begin
      set              = '0;
      set[RCE_HALTED]  = evt_halted_i[i];
      set[RCE_STEP]    = evt_step_i[i];
      set[RCE_RESUMED] = evt_resumed_i[i];
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rc_event_q[i] <= '0;
      end else begin
        rc_event_q[i] <= (rc_event_q[i] & ~(wr_event ? w1c[RCE_W-1:0] : '0)) | set;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------
  logic [REG_DATA_W-1:0] rd_glob;
  logic [REG_DATA_W-1:0] rd_rc;
  logic [REG_DATA_W-1:0] rd_status;  // RC_STATUS of the core addressed
  logic [REG_DATA_W-1:0] rdata_d;

  always_comb begin
    unique case (ofs[3:2])
      COFS_GATE[3:2]:       rd_glob = REG_DATA_W'(gate_q);
      COFS_CH_STATUS[3:2]:  rd_glob = REG_DATA_W'(ch_status_q);
      COFS_INT_STATUS[3:2]: rd_glob = REG_DATA_W'(int_status_q);
      default:              rd_glob = '0;  // CTM_SWPULSE is write-only
    endcase
  end

  // Per-core read: parallel compare of the core index (no index wider than the array).
  always_comb begin
    rd_rc     = '0;
    rd_status = '0;
    for (int unsigned i = 0; i < NC; i++) begin
      if (32'(core_i) == i) begin
        rd_status[RC_STATUS_W-1:0] = status_i[i];
        rd_status[RCS_BUSY]        = rc_busy_i[i];
        rd_status[RCS_Q_GRANT]     = q_grant_i[i];
        rd_status[RCS_Q_DENY]      = q_deny_i[i];
        rd_status[RCS_Q_ACT]       = q_active_i[i];
        rd_status[RCS_WAKE]        = wake_i[i];
        unique case (rc_w)
          RCW_CTRL:   rd_rc = REG_DATA_W'(rc_ctrl_q[i]);
          RCW_STATUS: rd_rc = rd_status;
          RCW_EVENT:  rd_rc = REG_DATA_W'(rc_event_q[i]);
          default:    rd_rc = '0;  // RC_CMD is write-only
        endcase
      end
    end
  end

  always_comb begin
    rdata_d = '0;
    if (is_glob) begin
      rdata_d = rd_glob;
    end else if (is_in) begin
      rdata_d = in_q[ch_i];
    end else if (is_out) begin
      rdata_d = REG_DATA_W'(out_q[ch_i]);
    end else if (is_rc) begin
      rdata_d = rd_rc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      rdata_q <= '0;
      err_q   <= 1'b0;
    end else begin
      ack_q <= acc;
      if (acc) begin
        rdata_q <= reg_we_i ? '0 : rdata_d;
        err_q   <= !mapped || (reg_we_i && cmd_bad);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < NC; i++) begin
      hgrp_o[i]    = rc_ctrl_q[i][RCC_HGRP+:GRP_W];
      hgrp_en_o[i] = rc_ctrl_q[i][RCC_HGRP_EN];
      rgrp_o[i]    = rc_ctrl_q[i][RCC_RGRP+:GRP_W];
      rgrp_en_o[i] = rc_ctrl_q[i][RCC_RGRP_EN];
    end
  end

  assign gate_o      = gate_q;
  assign in_mask_o   = in_q;
  assign out_mask_o  = out_q;
  assign swpulse_o   = swpulse_q;
  assign sw_halt_o   = sw_halt_q;
  assign sw_resume_o = sw_resume_q;
  assign sw_step_o   = sw_step_q;
  assign reg_ack_o   = ack_q;
  assign reg_rdata_o = rdata_q;
  assign reg_err_o   = err_q;

endmodule
