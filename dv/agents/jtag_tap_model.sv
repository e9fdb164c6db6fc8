// jtag_tap_model: pin-level reference of the Idyll-DTS TAP, written from IEEE 1149.1 and
// doc/jtag.rst. jtag_bfm calls clock_edge() at every rising edge of TCK with the pins it drove, and
// check() just before it with TDO and TDO_OE as sampled there. The model tracks the sixteen
// TAP states, the 5-bit instruction register (capture 00001, IDCODE after Test-Logic-Reset)
// and the IDCODE and BYPASS shift registers, so it predicts TDO_OE on every edge (high exactly
// when the state is Shift-DR or Shift-IR) and TDO in Shift-IR and in Shift-DR of IDCODE and
// BYPASS (0 outside the shift states). The DPACC and DPCSR contents are not modelled: their
// TDO is not predicted (the tests check what those scans return).
// TRST*: the TAP state is reset on every rising edge while TRST* is low and on the first two
// after it rises (its synchronizer), and TDO_OE is low from the moment TRST* falls until then.
// Five rising edges with TMS high also reach Test-Logic-Reset from any state, so the model
// starts checking after a TRST* or after five TMS ones. It also counts states and arcs.
class jtag_tap_model;
  typedef enum int unsigned {
    TLR,       // Test-Logic-Reset
    RTI,       // Run-Test/Idle
    SEL_DR,    // Select-DR-Scan
    CAP_DR,    // Capture-DR
    SHIFT_DR,  // Shift-DR
    EXIT1_DR,  // Exit1-DR
    PAUSE_DR,  // Pause-DR
    EXIT2_DR,  // Exit2-DR
    UPD_DR,    // Update-DR
    SEL_IR,    // Select-IR-Scan
    CAP_IR,    // Capture-IR
    SHIFT_IR,  // Shift-IR
    EXIT1_IR,  // Exit1-IR
    PAUSE_IR,  // Pause-IR
    EXIT2_IR,  // Exit2-IR
    UPD_IR     // Update-IR
  } state_e;

  localparam int unsigned NUM_STATES = 16;
  localparam int unsigned IR_LEN = 5;
  localparam logic [IR_LEN-1:0] IR_CAPTURE = 5'b00001;
  localparam logic [IR_LEN-1:0] IR_IDCODE = 5'b00001;
  localparam logic [IR_LEN-1:0] IR_DPCSR = 5'b10000;
  localparam logic [IR_LEN-1:0] IR_DPACC = 5'b10001;
  localparam logic [IR_LEN-1:0] IR_BYPASS = 5'b11111;
  localparam int unsigned IDCODE_LEN = 32;
  localparam int unsigned DPCSR_LEN = 8;
  localparam int unsigned DPACC_LEN = 50;
  localparam int unsigned RST_SYNC_EDGES = 2;  // edges after TRST* rises that still reset

  logic [31:0]       idcode;     // expected IDCODE
  state_e            state;      // state after the last rising edge
  bit                known;      // state known (after TRST* or five TMS ones)
  bit                in_reset;   // the TAP's reset is active (TRST* low or not yet synchronized)
  int unsigned       rst_edges;  // reset edges still to come after TRST* rose
  int unsigned       tms_ones;   // consecutive edges with TMS high
  logic [IR_LEN-1:0] ir;         // instruction register
  logic [IR_LEN-1:0] ir_sr;      // instruction shift register
  logic [31:0]       dr_sr;      // IDCODE or BYPASS shift register (bit 0 drives TDO)
  int unsigned       state_hits[NUM_STATES];
  int unsigned       arc_hits[NUM_STATES][2];
  int unsigned       n_checked;  // edges whose TDO_OE was checked
  int unsigned       n_tdo_checked;  // edges whose TDO value was checked

  // One bin per state (explicit: Verilator's automatic bins of an enum span its base type).
  covergroup cg_tap with function sample (state_e s, bit tms);
    cp_state: coverpoint s {bins st[] = {[TLR : UPD_IR]};}
    cp_tms: coverpoint tms {bins v[] = {0, 1};}
    cx_arc: cross cp_state, cp_tms;
  endgroup

  function new(logic [31:0] idcode);
    this.idcode = idcode;
    known = 0;
    in_reset = 0;
    rst_edges = 0;
    tms_ones = 0;
    state = TLR;
    ir = IR_IDCODE;
    ir_sr = '0;
    dr_sr = '0;
    cg_tap = new();
  endfunction

  // IEEE 1149.1 state transition on a rising edge of TCK.
  static function state_e next_state(state_e s, bit tms);
    case (s)
      TLR:      return tms ? TLR : RTI;
      RTI:      return tms ? SEL_DR : RTI;
      SEL_DR:   return tms ? SEL_IR : CAP_DR;
      CAP_DR:   return tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: return tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: return tms ? UPD_DR : PAUSE_DR;
      PAUSE_DR: return tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: return tms ? UPD_DR : SHIFT_DR;
      UPD_DR:   return tms ? SEL_DR : RTI;
      SEL_IR:   return tms ? TLR : CAP_IR;
      CAP_IR:   return tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: return tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: return tms ? UPD_IR : PAUSE_IR;
      PAUSE_IR: return tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: return tms ? UPD_IR : SHIFT_IR;
      default:  return tms ? SEL_DR : RTI;  // UPD_IR
    endcase
  endfunction

  static function bit is_shift(state_e s);
    return s == SHIFT_DR || s == SHIFT_IR;
  endfunction

  // States the TAP stays in while TMS holds a value (TMS 1 for Test-Logic-Reset, else 0).
  static function bit is_stable(state_e s);
    return s == TLR || s == RTI || s == SHIFT_DR || s == PAUSE_DR || s == SHIFT_IR || s == PAUSE_IR;
  endfunction

  // Data register selected by an instruction.
  static function int unsigned dr_len(logic [IR_LEN-1:0] code);
    case (code)
      IR_IDCODE: return IDCODE_LEN;
      IR_DPCSR:  return DPCSR_LEN;
      IR_DPACC:  return DPACC_LEN;
      default:   return 1;  // BYPASS: every other code
    endcase
  endfunction

  // The model's TDO is predicted in this state (not a DPACC or DPCSR shift).
  function bit tdo_predicted();
    if (state == SHIFT_DR) return ir != IR_DPCSR && ir != IR_DPACC;
    return 1;
  endfunction

  function logic exp_tdo();
    if (state == SHIFT_IR) return ir_sr[0];
    if (state == SHIFT_DR) return dr_sr[0];
    return 1'b0;
  endfunction

  // TRST* fell (asynchronous): TDO_OE goes low at once, the state resets on the next edges.
  function void trst_assert();
    in_reset = 1;
    rst_edges = RST_SYNC_EDGES;
    known = 1;
  endfunction

  // Pins sampled at a rising edge, before clock_edge(): "" when they match the prediction.
  function string check(logic tdo, logic tdo_oe);
    bit exp_oe;
    if (!known) return "";
    exp_oe = !in_reset && is_shift(state);
    n_checked++;
    if (tdo_oe !== exp_oe)
      return $sformatf("TDO_OE is %b in %s, expected %b", tdo_oe, state.name(), exp_oe);
    if (in_reset || !tdo_predicted()) begin
      if (exp_oe && tdo !== 1'b0 && tdo !== 1'b1)
        return $sformatf("TDO is %b in %s", tdo, state.name());
      return "";
    end
    n_tdo_checked++;
    if (tdo !== exp_tdo())
      return $sformatf("TDO is %b in %s (IR %05b), expected %b", tdo, state.name(), ir, exp_tdo());
    return "";
  endfunction

  // One rising edge of TCK with the pins as driven.
  function void clock_edge(logic trst_n, logic tms, logic tdi);
    state_e nxt;
    tms_ones = (tms === 1'b1) ? tms_ones + 1 : 0;
    if (trst_n !== 1'b1) begin
      trst_assert();
      enter_reset();
      return;
    end
    if (in_reset) begin
      enter_reset();
      rst_edges--;
      if (rst_edges == 0) in_reset = 0;
      return;
    end
    if (!known) begin
      if (tms_ones >= 5) begin
        known = 1;
        enter_reset();
      end
      return;
    end
    state_hits[state]++;
    arc_hits[state][tms]++;
    cg_tap.sample(state, tms);
    nxt = next_state(state, tms === 1'b1);
    // Register actions of the state being left (doc/jtag.rst, Edges and pins).
    case (state)
      CAP_IR:   ir_sr = IR_CAPTURE;
      SHIFT_IR: ir_sr = {tdi, ir_sr[IR_LEN-1:1]};
      UPD_IR:   ir = ir_sr;
      CAP_DR:   dr_sr = (ir == IR_IDCODE) ? idcode : 32'h0;
      SHIFT_DR: begin
        if (dr_len(ir) == 1) dr_sr[0] = tdi;
        else dr_sr = {tdi, dr_sr[31:1]};
      end
      default:  ;
    endcase
    state = nxt;
    if (state == TLR) ir = IR_IDCODE;
  endfunction

  function void enter_reset();
    state = TLR;
    ir = IR_IDCODE;
  endfunction

  function int unsigned states_missed();
    int unsigned n;
    n = 0;
    for (int s = 0; s < NUM_STATES; s++) if (state_hits[s] == 0) n++;
    return n;
  endfunction

  function int unsigned arcs_missed();
    int unsigned n;
    n = 0;
    for (int s = 0; s < NUM_STATES; s++) for (int t = 0; t < 2; t++) if (arc_hits[s][t] == 0) n++;
    return n;
  endfunction
endclass
