// idl_ts_gen_chk: concurrent assertions for idl_ts_gen, bound by dv/assert/bind_trace.sv.
// Checks: the Gray register changes at most one bit per cycle except after a load (the
//   property that makes the crossing safe), the count advances by exactly one per counting
//   cycle and holds otherwise, ts_gray_o is the Gray code of the previous count, and the
//   register bus answers with a single ack pulse per request.
module idl_ts_gen_chk (
  input logic                     clk_i,      // trace clock
  input logic                     rst_ni,     // trace reset
  input logic                     load_stb,   // TS_CTRL.LOAD written
  input logic                     count_en,   // counting this cycle
  input logic [idl_pkg::TS_W-1:0] ts_o,       // binary count
  input logic [idl_pkg::TS_W-1:0] ts_gray_o,  // Gray register
  input logic                     acc_q,      // ack register
  input logic                     acc_stb     // access performed
);
  logic past_valid_q;  // at least one cycle out of reset

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_gray_one_bit: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (past_valid_q && !$past(load_stb, 2)) |-> ($countones(ts_gray_o ^ $past(ts_gray_o)) <= 1))
    else $error("idl_ts_gen_chk: Gray code changed more than one bit");

  a_gray_value: assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q |-> (ts_gray_o == ($past(ts_o) ^ ($past(ts_o) >> 1))))
    else $error("idl_ts_gen_chk: Gray register is not the code of the count");

  a_count_step: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (past_valid_q && $past(count_en) && !$past(load_stb)) |->
      (ts_o == $past(ts_o) + idl_pkg::TS_W'(1)))
    else $error("idl_ts_gen_chk: count did not advance by one");

  a_count_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (past_valid_q && !$past(count_en) && !$past(load_stb)) |-> (ts_o == $past(ts_o)))
    else $error("idl_ts_gen_chk: count moved while stopped");

  a_ack_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
    acc_q |-> !acc_stb)
    else $error("idl_ts_gen_chk: access performed in the ack cycle");
  // verilog_format: on

endmodule
