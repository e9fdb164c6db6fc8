// idl_funnel_fmt_chk: concurrent assertions for idl_funnel_fmt, bound by bind_trace.sv.
// Checks: output word held stable until taken; the byte count of the accumulator is
//   conserved (next count = count - word out + bytes appended, or rounded up to a word at a
//   pad), never above two words; bytes above the count are zero (padding relies on it);
//   appended bytes land at the current count; a sync frame starts at a word boundary and is
//   followed by an ID byte; no packet starts while a sync frame is due; a marker's done
//   pulse comes only with the accumulator empty.
module idl_funnel_fmt_chk #(
  parameter int unsigned NUM_CORES = 4,
  parameter int unsigned NUM_TAPS  = 4,
  parameter int unsigned W         = 64,
  localparam int unsigned NUM_SOURCES = NUM_CORES + NUM_TAPS + 1,
  localparam int unsigned WB          = W / 8,
  localparam int unsigned ACCN_W      = $clog2(2 * WB + 1)
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   out_valid_o,
  input logic                   out_ready_i,
  input logic [W-1:0]           out_data_o,
  input logic [2*W-1:0]         acc_q,
  input logic [ACCN_W-1:0]      acc_n_q,
  input logic [ACCN_W-1:0]      sh_n,
  input logic [ACCN_W-1:0]      vec_n,
  input logic [W+7:0]           vec,
  input logic                   emit,
  input logic                   app_in,
  input logic                   app_sync,
  input logic                   need_id,
  input logic                   in_valid_i,
  input logic                   in_ready_o,
  input logic                   in_marker_i,
  input logic                   in_sop_i,
  input logic                   sync_due_q,
  input logic [NUM_SOURCES-1:0] marker_done_o
);
  logic           after_sync_q;  // a sync frame was appended and no input word since
  logic [2*W-1:0] vec_mask_q;    // bit mask of the bytes appended in the previous cycle

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      after_sync_q <= 1'b0;
    end else if (app_sync) begin
      after_sync_q <= 1'b1;
    end else if (app_in) begin
      after_sync_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    vec_mask_q <= ((2 * W)'(1) << {vec_n, 3'b000}) - (2 * W)'(1);
  end

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
    out_data_o
  ))
  else $error("idl_funnel_fmt_chk: output word changed before taken");

  a_out_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (acc_n_q >= ACCN_W'(WB)))
  else $error("idl_funnel_fmt_chk: output valid without a full word");

  a_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_n_q <= ACCN_W'(2 * WB))
  else $error("idl_funnel_fmt_chk: accumulator over capacity");

  a_zero_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (acc_q >> {acc_n_q, 3'b000}) == '0)
  else $error("idl_funnel_fmt_chk: bytes above the count are not zero");

  a_emit_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sh_n == (emit ? acc_n_q - ACCN_W'(WB) : acc_n_q))
  else $error("idl_funnel_fmt_chk: word out not subtracted");

  a_append_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_in |=> acc_n_q == $past(
    sh_n
  ) + $past(
    vec_n
  ))
  else $error("idl_funnel_fmt_chk: appended byte count lost");

  a_append_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_in |=> ((acc_q >> {$past(
    sh_n
  ), 3'b000}) & vec_mask_q) == ((2 * W)'($past(
    vec
  )) & vec_mask_q))
  else $error("idl_funnel_fmt_chk: appended bytes not at the count");

  a_idle_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !app_in && !app_sync |=> acc_n_q == $past(
    sh_n
  ) || (acc_n_q > $past(
    sh_n
  ) && acc_n_q - $past(
    sh_n
  ) < ACCN_W'(WB) && acc_n_q[$clog2(
    WB
  )-1:0] == '0))
  else $error("idl_funnel_fmt_chk: byte count changed other than by a pad");

  a_sync_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_sync |-> sh_n[$clog2(WB)-1:0] == '0)
  else $error("idl_funnel_fmt_chk: sync frame not at a word boundary");

  a_id_after_sync :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_in && after_sync_q |-> need_id)
  else $error("idl_funnel_fmt_chk: no ID byte after a sync frame");

  a_sync_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_in && in_sop_i |-> !sync_due_q)
  else $error("idl_funnel_fmt_chk: packet started while a sync frame is due");

  a_marker_pad :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_ready_o && in_marker_i |=> acc_n_q[$clog2(
    WB
  )-1:0] == '0)
  else $error("idl_funnel_fmt_chk: current word not padded at a marker");

  a_done_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marker_done_o != '0 |-> $onehot(
    marker_done_o
  ) && acc_n_q == '0)
  else $error("idl_funnel_fmt_chk: flush done with bytes held");

endmodule
