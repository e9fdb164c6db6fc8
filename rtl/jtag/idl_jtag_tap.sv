// idl_jtag_tap: IEEE 1149.1 TAP controller with a 5-bit instruction register and the data
//   registers IDCODE, BYPASS, DPACC and DPCSR (doc/jtag.rst); TCK domain.
// Function: the sixteen-state controller follows TMS on the rising edge of TCK. Capture-xR
//   loads the selected register on the edge that leaves it, Shift-xR shifts it towards bit 0
//   with TDI entering at the top, Update-IR loads the instruction on the edge that leaves it.
//   Test-Logic-Reset selects IDCODE. TDO and its enable are registers on the falling edge.
// Handshakes: dpacc_capture_o and dpacc_update_o (dpcsr_update_o) are high in the cycle
//   whose rising edge captures or updates; the port samples dpacc_o (dpcsr_o) at that edge
//   and must hold dpacc_capture_i (dpcsr_capture_i) valid in that cycle.
// Latency: TDO shows bit 0 of the selected register from the falling edge after the capture
//   or shift edge; tdo_oe_o is high from the falling edge after entering a shift state until
//   the falling edge after leaving it.
// Reset: rst_ni is TRST* through idl_rst_sync on TCK (asynchronous assertion, deassertion on
//   the second TCK edge), used synchronously; it also forces tdo_oe_o low at once, so TDO is
//   released without TCK. The shift registers are datapath: always captured before shifting.
module idl_jtag_tap
  import idl_jtag_pkg::*;
#(
  parameter logic [IDCODE_W-1:0] IDCODE = IDCODE_DEFAULT  // JEDEC identification
) (
  // JTAG (TCK domain)
  input  logic               tck_i,            // test clock
  input  logic               rst_ni,           // TRST*, deassertion synchronized to TCK
  input  logic               tms_i,            // test mode select
  input  logic               tdi_i,            // test data in
  output logic               tdo_o,            // test data out (falling-edge register)
  output logic               tdo_oe_o,         // test data out enable
  // controller state
  output logic               reset_state_o,    // state is Test-Logic-Reset
  // DPACC data register
  output logic               dpacc_capture_o,  // this edge captures dpacc_capture_i
  input  logic [DPACC_W-1:0] dpacc_capture_i,  // value to capture: last operation's result
  output logic               dpacc_update_o,   // this edge updates: dpacc_o is the operation
  output logic [DPACC_W-1:0] dpacc_o,          // shifted-in value
  // DPCSR data register
  input  logic [DPCSR_W-1:0] dpcsr_capture_i,  // value to capture: port status
  output logic               dpcsr_update_o,   // this edge updates: dpcsr_o is the control
  output logic [DPCSR_W-1:0] dpcsr_o           // shifted-in value
);

  tap_state_e          state_q;      // controller state
  tap_state_e          state_d;
  logic [IR_W-1:0]     ir_q;         // instruction register
  logic [IR_W-1:0]     ir_d;
  logic [IR_W-1:0]     ir_sr_q;      // instruction shift register
  logic [IR_W-1:0]     ir_sr_d;
  logic                ir_sr_en;
  logic                sel_idcode;   // data register selected by the instruction
  logic                sel_dpacc;
  logic                sel_dpcsr;
  logic                sel_bypass;
  logic                capture_dr;   // controller state decodes
  logic                shift_dr;
  logic                update_dr;
  logic                capture_ir;
  logic                shift_ir;
  logic [IDCODE_W-1:0] idcode_sr_q;  // IDCODE shift register
  logic [IDCODE_W-1:0] idcode_sr_d;
  logic                idcode_sr_en;
  logic                bypass_q;     // BYPASS register
  logic                bypass_en;
  logic [DPACC_W-1:0]  dpacc_sr_q;   // DPACC shift register
  logic [DPACC_W-1:0]  dpacc_sr_d;
  logic                dpacc_sr_en;
  logic [DPCSR_W-1:0]  dpcsr_sr_q;   // DPCSR shift register
  logic [DPCSR_W-1:0]  dpcsr_sr_d;
  logic                dpcsr_sr_en;
  logic                dr_tdo;       // bit 0 of the selected data register
  logic                tdo_d;
  logic                tdo_q;        // falling-edge TDO register
  logic                tdo_oe_q;     // falling-edge TDO enable register

  if (IDCODE[0] != 1'b1) begin : g_check_idcode_lsb
    $error("idl_jtag_tap: IDCODE bit 0 must be 1");
  end
  if (IDCODE[IDCODE_MANUF_LSB+:IDCODE_MANUF_W] == IDCODE_MANUF_RESERVED) begin : g_check_manuf
    $error("idl_jtag_tap: IDCODE manufacturer 11'h07F is reserved");
  end

  // ---- controller (IEEE 1149.1 state diagram) ------------------------------------------
  always_comb begin
    unique case (state_q)
      TAP_RESET:      state_d = tms_i ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       state_d = tms_i ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  state_d = tms_i ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: state_d = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   state_d = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   state_d = tms_i ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   state_d = tms_i ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   state_d = tms_i ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  state_d = tms_i ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  state_d = tms_i ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: state_d = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   state_d = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   state_d = tms_i ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   state_d = tms_i ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   state_d = tms_i ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:  state_d = tms_i ? TAP_SELECT_DR : TAP_IDLE;
      default:        state_d = TAP_RESET;
    endcase
  end

  always_ff @(posedge tck_i) begin
    if (!rst_ni) begin
      state_q <= TAP_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  assign capture_dr    = (state_q == TAP_CAPTURE_DR);
  assign shift_dr      = (state_q == TAP_SHIFT_DR);
  assign update_dr     = (state_q == TAP_UPDATE_DR);
  assign capture_ir    = (state_q == TAP_CAPTURE_IR);
  assign shift_ir      = (state_q == TAP_SHIFT_IR);
  assign reset_state_o = (state_q == TAP_RESET);

  // ---- instruction register ------------------------------------------------------------
  assign ir_sr_en = capture_ir | shift_ir;
  assign ir_sr_d  = capture_ir ? IR_CAPTURE : {tdi_i, ir_sr_q[IR_W-1:1]};

  always_comb begin
    ir_d = ir_q;
    if (state_q == TAP_RESET) begin
      ir_d = IR_IDCODE;
    end else if (state_q == TAP_UPDATE_IR) begin
      ir_d = ir_sr_q;
    end
  end

  always_ff @(posedge tck_i) begin
    if (!rst_ni) begin
      ir_q <= IR_IDCODE;
    end else begin
      ir_q <= ir_d;
    end
  end

  always_ff @(posedge tck_i) begin
    if (ir_sr_en) begin
      ir_sr_q <= ir_sr_d;
    end
  end

  // Every code other than IDCODE, DPCSR and DPACC selects BYPASS.
  assign sel_idcode = (ir_q == IR_IDCODE);
  assign sel_dpacc  = (ir_q == IR_DPACC);
  assign sel_dpcsr  = (ir_q == IR_DPCSR);
  assign sel_bypass = ~(sel_idcode | sel_dpacc | sel_dpcsr);

  // ---- data registers ------------------------------------------------------------------
  assign idcode_sr_en = sel_idcode & (capture_dr | shift_dr);
  assign idcode_sr_d  = capture_dr ? IDCODE : {tdi_i, idcode_sr_q[IDCODE_W-1:1]};
  assign bypass_en    = sel_bypass & (capture_dr | shift_dr);
  assign dpacc_sr_en  = sel_dpacc & (capture_dr | shift_dr);
  assign dpacc_sr_d   = capture_dr ? dpacc_capture_i : {tdi_i, dpacc_sr_q[DPACC_W-1:1]};
  assign dpcsr_sr_en  = sel_dpcsr & (capture_dr | shift_dr);
  assign dpcsr_sr_d   = capture_dr ? dpcsr_capture_i : {tdi_i, dpcsr_sr_q[DPCSR_W-1:1]};

  always_ff @(posedge tck_i) begin
    if (idcode_sr_en) begin
      idcode_sr_q <= idcode_sr_d;
    end
  end

  always_ff @(posedge tck_i) begin
    if (bypass_en) begin
      bypass_q <= shift_dr & tdi_i;  // captures 0
    end
  end

  always_ff @(posedge tck_i) begin
    if (dpacc_sr_en) begin
      dpacc_sr_q <= dpacc_sr_d;
    end
  end

  always_ff @(posedge tck_i) begin
    if (dpcsr_sr_en) begin
      dpcsr_sr_q <= dpcsr_sr_d;
    end
  end

  assign dpacc_capture_o = sel_dpacc & capture_dr;
  assign dpacc_update_o  = sel_dpacc & update_dr;
  assign dpacc_o         = dpacc_sr_q;
  assign dpcsr_update_o  = sel_dpcsr & update_dr;
  assign dpcsr_o         = dpcsr_sr_q;

  // ---- TDO on the falling edge ---------------------------------------------------------
  always_comb begin
    unique case (1'b1)
      sel_idcode: dr_tdo = idcode_sr_q[0];
      sel_dpacc:  dr_tdo = dpacc_sr_q[0];
      sel_dpcsr:  dr_tdo = dpcsr_sr_q[0];
      default:    dr_tdo = bypass_q;
    endcase
  end

  always_comb begin
    tdo_d = 1'b0;
    if (shift_ir) begin
      tdo_d = ir_sr_q[0];
    end else if (shift_dr) begin
      tdo_d = dr_tdo;
    end
  end

  // Half-cycle paths from the rising-edge registers; rst_ni deasserts on a rising edge, half
  // a period before these registers first sample it.
  always_ff @(negedge tck_i) begin
    if (!rst_ni) begin
      tdo_q    <= 1'b0;
      tdo_oe_q <= 1'b0;
    end else begin
      tdo_q    <= tdo_d;
      tdo_oe_q <= shift_ir | shift_dr;
    end
  end

  assign tdo_o    = tdo_q;
  assign tdo_oe_o = tdo_oe_q & rst_ni;

endmodule
