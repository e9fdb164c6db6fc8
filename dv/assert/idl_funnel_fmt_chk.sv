// idl_funnel_fmt_chk: concurrent assertions for idl_funnel_fmt, bound by bind_trace.sv.
// Checks: output word held stable until taken and offered exactly when a full word is held;
//   accumulator count within capacity, reduced by one word per word out and increased by
//   exactly the vector appended; bytes above the count zero, in the accumulator and in the
//   vector register; appended bytes placed at the count; the pack stage's stream position
//   equals the bytes held and pending modulo a word; a slot 1 comes only behind a partial
//   slot 0 that is not a marker; a split pair stays offered; sync frames start at a word
//   boundary and are followed by an ID byte; no packet start is packed while a sync frame is
//   due; a marker leaves the position at a word boundary; marker_done_o pulses for an input
//   exactly when the output word count, the word taken in that cycle included, reaches the
//   words that were ahead of its marker point (counted here from the output words,
//   independently of the formatter's counters).
module idl_funnel_fmt_chk #(
  parameter  int unsigned NUM_CORES   = 4,
  parameter  int unsigned NUM_TAPS    = 4,
  parameter  int unsigned W           = 64,
  localparam int unsigned NUM_SOURCES = NUM_CORES + NUM_TAPS + 1,
  localparam int unsigned NB_W        = $clog2(W / 8) + 1,
  localparam int unsigned WB          = W / 8,
  localparam int unsigned POS_W       = $clog2(WB),
  localparam int unsigned PAIR_B      = 2 * WB + 1,
  localparam int unsigned SYNC_B      = WB - 1 + 8,
  localparam int unsigned VEC_B       = (PAIR_B > SYNC_B) ? PAIR_B : SYNC_B,
  localparam int unsigned VN_W        = $clog2(VEC_B + 1),
  localparam int unsigned ACC_B       = WB - 1 + VEC_B,
  localparam int unsigned ACCN_W      = $clog2(ACC_B + 1),
  localparam int unsigned SRC_W       = $clog2(NUM_SOURCES)
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   in_valid_i,
  input logic                   in_ready_o,
  input logic [NB_W-1:0]        in_nbytes0_i,
  input logic                   in_marker0_i,
  input logic                   in_valid1_i,
  input logic                   out_valid_o,
  input logic                   out_ready_i,
  input logic [W-1:0]           out_data_o,
  input logic [NUM_SOURCES-1:0] marker_done_o,
  input logic                   half_q,
  input logic [POS_W-1:0]       pos_q,
  input logic                   due_now,
  input logic                   due_after_f,
  input logic                   f_sop,
  input logic                   f_id,
  input logic                   s_inc,
  input logic [1:0]             item,
  input logic [POS_W:0]         pad_n,
  input logic [8*VEC_B-1:0]     pack_vec,
  input logic [VN_W-1:0]        pack_n,
  input logic                   pack_go,
  input logic                   vec_valid_q,
  input logic [8*VEC_B-1:0]     vec_q,
  input logic [VN_W-1:0]        vec_n_q,
  input logic [8*ACC_B-1:0]     acc_q,
  input logic [ACCN_W-1:0]      acc_n_q,
  input logic [ACCN_W-1:0]      sh_n,
  input logic                   emit,
  input logic                   acc_take,
  input logic                   vec_marker_q,
  input logic [SRC_W-1:0]       vec_src_q
);
  localparam logic [1:0] IT_DATA = 2'd0;
  localparam logic [1:0] IT_SYNC = 2'd1;
  localparam logic [1:0] IT_MARK = 2'd2;

  logic               after_sync_q;  // a sync vector was packed and no data vector since
  logic [8*ACC_B-1:0] vec_mask_q;    // bit mask of the bytes appended in the previous cycle
  logic [ACCN_W:0]    pending;       // bytes held and in the vector register
  longint unsigned    words_q;       // output words taken so far
  logic               mk_acc_q;      // a marker's pad was appended in the previous cycle
  logic [SRC_W-1:0]   mk_src_q;
  logic [NUM_SOURCES-1:0] mk_pend_q;      // marker point not yet reached, per input
  logic [NUM_SOURCES-1:0] mk_pend_now;
  longint unsigned    mk_tgt_q       [NUM_SOURCES];  // words out when the point has left
  longint unsigned    mk_tgt_now     [NUM_SOURCES];

  // Marker points: after the pad the count is at a word boundary, so the words ahead of the
  // marker are the count's whole words in the cycle after the pad was appended.
  always_comb begin
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      mk_pend_now[k] = mk_pend_q[k];
      mk_tgt_now[k]  = mk_tgt_q[k];
      if (mk_acc_q && mk_src_q == SRC_W'(k)) begin
        mk_pend_now[k] = 1'b1;
        mk_tgt_now[k]  = words_q + longint'(acc_n_q) / WB;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      words_q   <= 0;
      mk_acc_q  <= 1'b0;
      mk_src_q  <= '0;
      mk_pend_q <= '0;
      for (int unsigned k = 0; k < NUM_SOURCES; k++) mk_tgt_q[k] <= 0;
    end else begin
      words_q   <= words_q + longint'(emit);
      mk_acc_q  <= acc_take & vec_marker_q;
      mk_src_q  <= vec_src_q;
      mk_pend_q <= mk_pend_now & ~marker_done_o;
      for (int unsigned k = 0; k < NUM_SOURCES; k++) mk_tgt_q[k] <= mk_tgt_now[k];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      after_sync_q <= 1'b0;
    end else if (pack_go && item == IT_SYNC) begin
      after_sync_q <= 1'b1;
    end else if (pack_go && item == IT_DATA) begin
      after_sync_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    vec_mask_q <= ((8 * ACC_B)'(1) << {vec_n_q, 3'b000}) - (8 * ACC_B)'(1);
  end

  assign pending = (ACCN_W + 1)'(acc_n_q) + (ACCN_W + 1)'(vec_valid_q ? vec_n_q : '0);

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_n_q <= ACCN_W'(ACC_B))
  else $error("idl_funnel_fmt_chk: accumulator over capacity");

  a_zero_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (acc_q >> {acc_n_q, 3'b000}) == '0)
  else $error("idl_funnel_fmt_chk: accumulator bytes above the count are not zero");

  a_vec_zero_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vec_valid_q |-> vec_n_q <= VN_W'(VEC_B) && (vec_q >> {vec_n_q, 3'b000}) == '0)
  else $error("idl_funnel_fmt_chk: vector bytes above its count are not zero");

  a_emit_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sh_n == (emit ? acc_n_q - ACCN_W'(WB) : acc_n_q))
  else $error("idl_funnel_fmt_chk: word out not subtracted");

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> acc_n_q == $past(
    sh_n
  ) + ($past(
    acc_take
  ) ? ACCN_W'($past(
    vec_n_q
  )) : '0))
  else $error("idl_funnel_fmt_chk: byte count not conserved");

  a_append_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_take |=> ((acc_q >> {$past(
    sh_n
  ), 3'b000}) & vec_mask_q) == ((8 * ACC_B)'($past(
    vec_q
  )) & vec_mask_q))
  else $error("idl_funnel_fmt_chk: appended bytes not at the count");

  a_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending[POS_W-1:0] == pos_q)
  else $error("idl_funnel_fmt_chk: stream position differs from the bytes held");

  a_pair_form :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_valid1_i |-> !in_marker0_i && in_nbytes0_i < NB_W'(WB))
  else $error("idl_funnel_fmt_chk: slot 1 behind a full word or a marker");

  a_split_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) half_q |-> in_valid_i && in_valid1_i)
  else $error("idl_funnel_fmt_chk: split pair withdrawn");

  a_sync_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pack_go && item == IT_SYNC |-> ((POS_W + 1)'(pos_q) + pad_n) % (POS_W + 1)'(WB) == '0 &&
    pack_n == VN_W'(pad_n) + VN_W'(8) &&
    (pack_vec >> {pad_n, 3'b000}) == (8 * VEC_B)'(64'hFFFF_FFFF_FFFF_FFFF))
  else $error("idl_funnel_fmt_chk: sync frame not at a word boundary");

  a_id_after_sync :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pack_go && item == IT_DATA && after_sync_q |-> f_id)
  else $error("idl_funnel_fmt_chk: no ID byte after a sync frame");

  a_sync_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pack_go && item == IT_DATA |-> !(f_sop && due_now) && !(s_inc && due_after_f))
  else $error("idl_funnel_fmt_chk: packet started while a sync frame is due");

  a_sync_consumes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pack_go && item == IT_SYNC |-> !in_ready_o)
  else $error("idl_funnel_fmt_chk: pair taken with a sync vector");

  a_marker_pad :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pack_go && item == IT_MARK |=> pos_q == '0)
  else $error("idl_funnel_fmt_chk: current word not padded at a marker");

  for (genvar k = 0; k < NUM_SOURCES; k++) begin : g_mk
    a_done_point :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      marker_done_o[k] |-> mk_pend_now[k] && words_q + longint'(emit) >= mk_tgt_now[k])
    else $error("idl_funnel_fmt_chk: marker %0d done before its words left", k);

    a_done_due :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mk_pend_now[k] && words_q + longint'(emit) >= mk_tgt_now[k] |-> marker_done_o[k])
    else $error("idl_funnel_fmt_chk: marker %0d not done when its words had left", k);
  end

endmodule
