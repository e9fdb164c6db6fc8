// idl_tport_pat: bring-up pattern generator of the trace port (doc/tport.rst, Pattern
//   generator), port clock domain.
// Function: while en_i is high, gives per cycle the pins of two beats (rise, fall) of the
//   selected pattern on the active width 2**width_i: walking one, walking zero, AA/55 or
//   FF/00. Counted (cont_i low): count_i cycles, then done_o; continuous: until en_i falls.
//   The first enabled cycle takes count_i and beat position 0 directly (the idle gate may
//   have stopped clk_i while en_i was low, so nothing is preloaded while disabled).
// Latency: rise_o, fall_o and valid_o are combinational from registers, for the output
//   registers of idl_tport_tx; the first pattern cycle is the first cycle with en_i high.
// Handshakes: none. width_i, sel_i, cont_i and count_i are quasi-static (stable while en_i).
module idl_tport_pat
  import idl_pkg::*;
  import idl_tport_pkg::*;
#(
  parameter int unsigned TP_MAX_W = 16,  // data pins, a power of two, 4 to 16
  localparam int unsigned LW = $clog2(TP_MAX_W)  // beat position bits
) (
  // clock and reset (port domain)
  input  logic                      clk_i,    // port clock (idle-gated)
  input  logic                      rst_ni,   // synchronous reset, active low
  // configuration
  input  logic                      en_i,     // pattern mode running
  input  logic [TP_WIDTH_W-1:0]     width_i,  // log2 of the active pins, at most LW
  input  logic [TP_PAT_SEL_W-1:0]   sel_i,    // tp_pat_e
  input  logic                      cont_i,   // continuous (1) or counted (0)
  input  logic [REG_DATA_W-1:0]     count_i,  // cycles of a counted pattern
  // pins of this cycle
  output logic [TP_MAX_W-1:0]       rise_o,   // rise beat
  output logic [TP_MAX_W-1:0]       fall_o,   // fall beat
  output logic                      valid_o,  // a pattern cycle (control pins 1)
  output logic                      done_o    // counted pattern complete
);

  logic [LW-1:0]         pos_q;    // rise beat's position modulo the active width
  logic [LW-1:0]         pos_d;
  logic [LW-1:0]         pos_mask; // active width - 1
  logic [LW-1:0]         pos_fall; // fall beat's position
  logic [REG_DATA_W-1:0] left_q;   // cycles left of a counted pattern
  logic [REG_DATA_W-1:0] left_d;
  logic                  done_q;
  logic                  done_d;
  logic                  run_q;    // a cycle with en_i high was seen since en_i rose
  logic                  run_d;
  logic [LW-1:0]         pos;      // this cycle's rise position
  logic [REG_DATA_W-1:0] left;     // this cycle's cycles left
  logic                  done;     // this cycle's done flag
  logic [TP_MAX_W-1:0]   act;      // active pins
  logic [TP_MAX_W-1:0]   one_rise; // walking-one pins of the two beats
  logic [TP_MAX_W-1:0]   one_fall;
  logic [TP_MAX_W-1:0]   odd_pins; // pins with an odd index

  if (TP_MAX_W < 4 || TP_MAX_W > 16 || (TP_MAX_W & (TP_MAX_W - 1)) != 0) begin : g_param_check
    $error("idl_tport_pat: TP_MAX_W must be 4, 8 or 16");
  end

  // ---- active width ----------------------------------------------------------------------
  // 2**width_i pins (width_i is at most LW)
  assign act      = TP_MAX_W'((33'd1 << (6'd1 << width_i)) - 33'd1);
  assign pos_mask = LW'((6'd1 << width_i) - 6'd1);

  always_comb begin
    for (int unsigned j = 0; j < TP_MAX_W; j++) begin
      odd_pins[j] = (j % 2) == 1;
    end
  end

  // ---- pins --------------------------------------------------------------------------------
  // Until the first enabled edge the registers hold whatever the last clocked cycle left.
  assign pos      = run_q ? pos_q : '0;
  assign left     = run_q ? left_q : count_i;
  assign done     = run_q && done_q;
  assign valid_o  = en_i && !done && (cont_i || left != '0);
  assign pos_fall = (pos + LW'(1)) & pos_mask;
  assign one_rise = TP_MAX_W'(1) << pos;
  assign one_fall = TP_MAX_W'(1) << pos_fall;

  always_comb begin
    rise_o = '0;
    fall_o = '0;
    unique case (tp_pat_e'(sel_i))
      PAT_WALK1: begin
        rise_o = one_rise;
        fall_o = one_fall;
      end
      PAT_WALK0: begin
        rise_o = ~one_rise;
        fall_o = ~one_fall;
      end
      PAT_AA55: begin
        rise_o = odd_pins;
        fall_o = ~odd_pins;
      end
      PAT_FF00: begin
        rise_o = '1;
        fall_o = '0;
      end
      default: ;
    endcase
    rise_o = valid_o ? (rise_o & act) : '0;
    fall_o = valid_o ? (fall_o & act) : '0;
  end

  // ---- sequence ----------------------------------------------------------------------------
  always_comb begin
    pos_d  = pos;
    left_d = left;
    done_d = done;
    run_d  = en_i;
    if (en_i && !done) begin
      if (!cont_i && left == '0) begin
        done_d = 1'b1;
      end else begin
        pos_d  = (pos + LW'(2)) & pos_mask;
        left_d = cont_i ? left : left - REG_DATA_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pos_q  <= '0;
      left_q <= '0;
      done_q <= 1'b0;
      run_q  <= 1'b0;
    end else begin
      pos_q  <= pos_d;
      left_q <= left_d;
      done_q <= done_d;
      run_q  <= run_d;
    end
  end

  assign done_o = done;

endmodule
