// idl_ts_gen_chk: concurrent assertions for idl_ts_gen, bound by dv/assert/bind_trace.sv.
// Checks: the Gray register changes at most one bit per cycle except after a load (the
//   property that makes the crossing safe), the count advances by exactly one per counting
//   cycle and holds otherwise, ts_gray_o is the Gray code of the previous count, and the
//   register bus answers with a single ack pulse per request. With the link (TS_LINK = 1):
//   the count never moves backward except at a load (its modular step is below 2^47), a
//   forward step adds exactly the announced amount, and the jump flag never toggles twice
//   within JUMP_GUARD (64) cycles.
module idl_ts_gen_chk (
  input logic                     clk_i,      // trace clock
  input logic                     rst_ni,     // trace reset
  input logic                     load_stb,   // the count takes a loaded or stepped value
  input logic                     count_en,   // counting this cycle
  input logic [idl_pkg::TS_W-1:0] ts_o,       // binary count
  input logic [idl_pkg::TS_W-1:0] ts_gray_o,  // Gray register
  input logic                     acc_q,      // ack register
  input logic                     acc_stb,    // access performed
  input logic                     apply_load, // an announced load reaches the count
  input logic                     apply_step, // an announced step reaches the count
  input logic [idl_pkg::TS_W-1:0] jval_q,     // the step amount
  input logic                     jump_q      // jump flag
);
  localparam int unsigned TS_W = idl_pkg::TS_W;
  localparam int unsigned GUARD = idl_ts_link_pkg::JUMP_GUARD;

  logic       past_valid_q;  // at least one cycle out of reset
  logic       jump_prev_q;  // jump flag in the previous cycle
  logic [7:0] since_tgl_q;  // cycles since the last flag toggle, saturating
  logic       tgl_seen_q;  // a toggle has been seen since reset

  always_ff @(posedge clk_i) begin
    jump_prev_q <= jump_q;
    if (!rst_ni) begin
      since_tgl_q <= '0;
      tgl_seen_q  <= 1'b0;
    end else if (past_valid_q && jump_q != jump_prev_q) begin
      since_tgl_q <= 8'd1;
      tgl_seen_q  <= 1'b1;
    end else if (since_tgl_q != '1) begin
      since_tgl_q <= since_tgl_q + 8'd1;
    end
  end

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

  a_count_forward: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (past_valid_q && !$past(apply_load)) |-> !(TS_W'(ts_o - $past(ts_o)) >> (TS_W - 1)))
    else $error("idl_ts_gen_chk: count moved backward without a load");

  a_step_value: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (past_valid_q && $past(apply_step)) |->
      (ts_o == $past(ts_o) + $past(jval_q) + TS_W'($past(count_en))))
    else $error("idl_ts_gen_chk: forward step is not the announced amount");

  a_jump_guard: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (past_valid_q && tgl_seen_q && jump_q != jump_prev_q) |-> (since_tgl_q >= 8'(GUARD)))
    else $error("idl_ts_gen_chk: jump flag toggled within the guard time");

  a_ack_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
    acc_q |-> !acc_stb)
    else $error("idl_ts_gen_chk: access performed in the ack cycle");
  // verilog_format: on

endmodule
