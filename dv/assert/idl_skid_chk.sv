// idl_skid_chk: bound checker of idl_skid.
// Checks: in_valid_i held with stable in_data_i until taken (input rule); out_valid_o held
//   with stable out_data_o until taken; in_ready_o low only while the skid register is full,
//   which happens only with out_valid_o high, and exactly then; in_ready_o high after a cycle
//   with out_ready_i high (full throughput); a word taken into an empty buffer is the output
//   word in the next cycle (latency 1); words held never exceed two; every output word is the
//   oldest word taken and not yet passed on (a reference queue: order and values, no loss, no
//   duplication).
module idl_skid_chk #(
  parameter int unsigned W = 8  // word width
) (
  input logic         clk_i,        // clock
  input logic         rst_ni,       // reset
  input logic         in_valid_i,   // word offered
  input logic         in_ready_o,   // space
  input logic [W-1:0] in_data_i,    // word in
  input logic         out_valid_o,  // word available
  input logic         out_ready_i,  // word taken
  input logic [W-1:0] out_data_o    // word out
);

  int unsigned  held_q;    // words inside the buffer
  logic [W-1:0] ref_q[$];  // words taken and not yet passed on, oldest first
  logic         ref_any;   // the reference holds a word
  logic [W-1:0] ref_head;  // its oldest word

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_q.delete();
    end else begin
      if (out_valid_o && out_ready_i && ref_q.size() != 0) void'(ref_q.pop_front());
      if (in_valid_i && in_ready_o) ref_q.push_back(in_data_i);
    end
  end

  always_comb begin
    ref_any  = ref_q.size() != 0;
    ref_head = ref_any ? ref_q[0] : '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= 0;
    end else begin
      held_q <= held_q + 32'(in_valid_i && in_ready_o) - 32'(out_valid_o && out_ready_i);
    end
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_in_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_valid_i && !in_ready_o) |=> (in_valid_i && $stable(in_data_i)))
    else $error("idl_skid_chk: in_valid_i dropped or in_data_i changed before taken");

  a_out_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_data_o)))
    else $error("idl_skid_chk: out_valid_o dropped or out_data_o changed before taken");

  a_not_ready_means_full: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !in_ready_o |-> (out_valid_o && held_q == 2))
    else $error("idl_skid_chk: in_ready_o low without two words held");

  a_ready_exact: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_o == (held_q != 2))
    else $error("idl_skid_chk: in_ready_o disagrees with the words held");

  a_ready_drain: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_ready_i |=> in_ready_o)
    else $error("idl_skid_chk: in_ready_o low after a cycle with out_ready_i high");

  a_latency: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_valid_i && in_ready_o && held_q == 0) |=> (out_valid_o && out_data_o == $past(in_data_i)))
    else $error("idl_skid_chk: a word taken into an empty buffer is not out in the next cycle");

  a_out_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> (ref_any && out_data_o == ref_head))
    else $error("idl_skid_chk: output word is not the oldest word taken");

  a_held_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q <= 2)
    else $error("idl_skid_chk: more than two words held");

  a_valid_means_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o == (held_q != 0))
    else $error("idl_skid_chk: out_valid_o disagrees with words held");
  // verilog_format: on

endmodule
