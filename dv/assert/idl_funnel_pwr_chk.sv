// idl_funnel_pwr_chk: concurrent assertions for the power controller's status outputs of
//   idl_funnel (doc/funnel.rst, Power-controller status), bound by bind_trace.sv.
// Usable: FUN_CTRL.EN, FUN_SRC_EN[k] and SRC_PRESENT[k] set and, for a core's input,
//   pwr_core_off_i[k] low, all in force in the cycle; pwr_usable_o equals it every cycle.
// Checks: pwr_tail_o (from registers, one cycle after a take, masked by the enables and
//   pwr_core_off_i of its own cycle) reads 0 for an input that is not usable, and for a core
//   marked off; it reads 1 after a word of a usable input that is not its marker was taken,
//   and 0 after the input's marker was taken alone; it equals a model of the rule: a word
//   taken that is not its marker sets the tail and its marker clears it, and when the last
//   item taken was not a marker and no usable input has its own tail (the last bytes came
//   from an input disabled or a core marked off since), every usable input reads 1.
//   pwr_empty_o implies that no input that may start a packet (enabled or in flush, whatever
//   pwr_core_off_i) offers a word, no packet is open, the skid buffer is empty and no full word
//   is offered, and, with an input usable, that the formatter holds nothing; it is high
//   whenever empty_o is, and whenever nothing a grant will take is offered and the pipeline
//   holds nothing, or (with no input usable) at most a partial word with no marker point.
module idl_funnel_pwr_chk #(
  parameter  int unsigned                NUM_CORES   = 4,
  parameter  int unsigned                NUM_TAPS    = 4,
  parameter  logic [NUM_CORES+NUM_TAPS:0] SRC_PRESENT = '1,
  localparam int unsigned                NUM_SOURCES = NUM_CORES + NUM_TAPS + 1
) (
  input logic                   clk_i,        // trace clock
  input logic                   rst_ni,       // synchronous reset
  input logic [NUM_SOURCES-1:0] in_valid,     // FIFO words offered
  input logic [NUM_SOURCES-1:0] in_ready,     // FIFO words taken
  input logic [NUM_SOURCES-1:0] in_marker,    // the offered word is a flush marker
  input logic                   en,           // FUN_CTRL.EN
  input logic [NUM_SOURCES-1:0] src_en,       // FUN_SRC_EN
  input logic [NUM_SOURCES-1:0] flush_busy,   // flush in progress per input
  input logic [NUM_CORES-1:0]   core_off,     // pwr_core_off_i: core i's channel quiesced
  input logic                   arb_locked,   // the arbiter is inside a packet
  input logic                   fmt_valid,    // the skid buffer holds a pair
  input logic                   fmt_empty,    // pack stage, vector register, accumulator empty
  input logic                   fmt_part,     // at most a partial word, no marker point
  input logic                   out_valid,    // a full word offered
  input logic                   empty_o,      // FUN_STATUS[0]
  input logic                   pwr_empty_o,  // nothing a grant will take
  input logic [NUM_SOURCES-1:0] pwr_tail_o,   // input needs a flush
  input logic [NUM_SOURCES-1:0] pwr_usable_o  // a flush of the input returns a marker
);
  logic [NUM_SOURCES-1:0] off_src;      // the input is a core marked off
  logic [NUM_SOURCES-1:0] usable;       // a flush of the input returns a marker
  logic [NUM_SOURCES-1:0] grantable;    // the input may start a packet
  logic [NUM_SOURCES-1:0] data_taken;   // a word of the input that is not a marker is taken
  logic [NUM_SOURCES-1:0] mark_taken;   // the input's marker is taken
  logic [NUM_SOURCES-1:0] own_q;        // model: bytes of the input taken after its marker
  logic [NUM_SOURCES-1:0] own_d;
  logic                   last_data_q;  // model: the last item taken was not a marker
  logic                   last_data_d;
  logic                   orphan;       // model: the last bytes belong to no usable tail
  logic [NUM_SOURCES-1:0] tail_exp;     // model: pwr_tail_o of this cycle

  assign off_src     = {{(NUM_SOURCES - NUM_CORES) {1'b0}}, core_off};
  assign usable      = {NUM_SOURCES{en}} & src_en & SRC_PRESENT & ~off_src;
  assign grantable   = ({NUM_SOURCES{en}} & src_en) | flush_busy;
  assign data_taken  = in_valid & in_ready & ~in_marker;
  assign mark_taken  = in_valid & in_ready & in_marker;
  // A marker is taken alone in slot 0, so a word taken with it (slot 1) is the later item.
  assign own_d       = (own_q & ~mark_taken) | data_taken;
  assign last_data_d = (data_taken != '0) || (last_data_q && (mark_taken == '0));
  assign orphan      = last_data_q && ((own_q & usable) == '0);
  assign tail_exp    = usable & (own_q | {NUM_SOURCES{orphan}});

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      own_q       <= '0;
      last_data_q <= 1'b0;
    end else begin
      own_q       <= own_d;
      last_data_q <= last_data_d;
    end
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  for (genvar k = 0; k < NUM_SOURCES; k++) begin : g_src
    a_tail_unusable: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !usable[k] |-> !pwr_tail_o[k])
      else $error("idl_funnel_pwr_chk: tail %0d set for an input that is not usable", k);

    a_tail_set: assert property (@(posedge clk_i) disable iff (!rst_ni)
      ($past(data_taken[k]) && usable[k]) |-> pwr_tail_o[k])
      else $error("idl_funnel_pwr_chk: tail %0d clear after a word of the input was taken", k);

    // With the marker as the last item taken the orphan rule does not apply.
    a_tail_clear: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(mark_taken[k] && (data_taken == '0)) |-> !pwr_tail_o[k])
      else $error("idl_funnel_pwr_chk: tail %0d set after the input's marker was taken", k);
  end

  // A quiesced core's clock is gated: a flush of its input would never complete.
  for (genvar i = 0; i < NUM_CORES; i++) begin : g_core
    a_tail_core_off: assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_off[i] |-> !pwr_tail_o[i])
      else $error("idl_funnel_pwr_chk: tail %0d set for a core marked off", i);
  end

  a_usable_exact: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pwr_usable_o == usable)
    else $error("idl_funnel_pwr_chk: usable %h, the rule gives %h", pwr_usable_o, usable);

  a_tail_exact: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pwr_tail_o == tail_exp)
    else $error("idl_funnel_pwr_chk: tails %h, the rule gives %h", pwr_tail_o, tail_exp);

  a_pempty_word: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pwr_empty_o |-> (((in_valid & grantable) == '0) && !arb_locked && !fmt_valid && !out_valid))
    else $error("idl_funnel_pwr_chk: power empty with a word a grant will take or a word held");

  a_pempty_usable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pwr_empty_o && (usable != '0)) |-> fmt_empty)
    else $error("idl_funnel_pwr_chk: power empty with bytes held and an input usable");

  a_pempty_of_empty: assert property (@(posedge clk_i) disable iff (!rst_ni)
    empty_o |-> pwr_empty_o)
    else $error("idl_funnel_pwr_chk: funnel empty but not power empty");

  a_pempty_set: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (((in_valid & grantable) == '0) && !arb_locked && !fmt_valid &&
     (fmt_empty || (fmt_part && (usable == '0)))) |-> pwr_empty_o)
    else $error("idl_funnel_pwr_chk: nothing a grant will take, but not power empty");
  // verilog_format: on

endmodule
