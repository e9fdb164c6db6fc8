// idl_funnel_arb_chk: concurrent assertions for idl_funnel_arb, bound by bind_trace.sv.
// Checks: each input holds its FIFO word stable until taken; a word is taken only when
//   offered; the first word of a packet is taken only from an input that is enabled or in
//   flush; at most two words a cycle, and two only as the open packet's last word and the
//   first word of another input's packet; while a packet is open no other input is taken
//   except in the cycle of its eop; the picks of both levels and the winner are one-hot or
//   zero and name only requesting inputs, and some input is picked whenever one requests;
//   an input in flush that requests wins the grant, and while the intake is held (hold_i) only
//   an input in flush starts a packet; a pair is pushed only into a skid buffer
//   with room; inside a packet slot 0 carries the open packet's word; slot 1 follows a
//   partial last word, belongs to another input and is never a marker; after the open input
//   won its own slot-1 pick (grant held), no packet is open and the next grant goes to that
//   input when it offers a word and may start one, unless an input in flush requests. At the
//   ports: every word taken is in a slot of the pushed pair and every slot names a word taken;
//   slot 0 and slot 1 carry their input's word with the bytes above nbytes cleared, its byte
//   count and flags; one packet start a cycle; a packet start passes over an input in flush
//   offering one only for a lower input in flush; locked_o exactly while a packet is open.
module idl_funnel_arb_chk #(
  parameter  int unsigned NUM_CORES   = 4,
  parameter  int unsigned NUM_TAPS    = 4,
  parameter  int unsigned W           = 64,
  localparam int unsigned NUM_SOURCES = NUM_CORES + NUM_TAPS + 1,
  localparam int unsigned SRC_W       = $clog2(NUM_SOURCES),
  localparam int unsigned NB_W        = $clog2(W / 8) + 1
) (
  input logic                             clk_i,
  input logic                             rst_ni,
  input logic [NUM_SOURCES-1:0]           flush_busy_i,
  input logic                             hold_i,
  input logic [NUM_SOURCES-1:0]           in_valid_i,
  input logic [NUM_SOURCES-1:0]           in_ready_o,
  input logic [NUM_SOURCES-1:0][W-1:0]    in_data_i,
  input logic [NUM_SOURCES-1:0][NB_W-1:0] in_nbytes_i,
  input logic [NUM_SOURCES-1:0]           in_eop_i,
  input logic [NUM_SOURCES-1:0]           in_marker_i,
  input logic                             out_valid_o,
  input logic                             out_ready_i,
  input logic [NB_W-1:0]                  out_nbytes0_o,
  input logic                             out_marker0_o,
  input logic                             out_sop0_o,
  input logic [SRC_W-1:0]                 out_src0_o,
  input logic                             out_valid1_o,
  input logic [SRC_W-1:0]                 out_src1_o,
  input logic [W-1:0]                     out_data0_o,
  input logic [W-1:0]                     out_data1_o,
  input logic [NB_W-1:0]                  out_nbytes1_o,
  input logic                             locked_o,
  input logic [NUM_SOURCES-1:0]           start_ok,
  input logic                             locked_q,
  input logic                             hold_q,
  input logic [SRC_W-1:0]                 cur_q,
  input logic [NUM_SOURCES-1:0]           bl,
  input logic [2:0]                       greq,
  input logic [2:0]                       gpick,
  input logic [NUM_SOURCES-1:0]           drr_win,
  input logic [NUM_SOURCES-1:0]           win,
  input logic                             win_marker,
  input logic                             grant
);
  localparam int unsigned WB = W / 8;

  logic [NUM_SOURCES-1:0] take;
  logic [NUM_SOURCES-1:0] mid_q;    // per input: a word without eop was taken last
  logic                   held_q;   // a packet is open
  logic [NUM_SOURCES-1:0] owner_q;  // input of the open packet, one-hot

  assign take = in_valid_i & in_ready_o;

  // Word with the bytes above nbytes cleared (Intake).
  function automatic logic [W-1:0] masked(input logic [W-1:0] data, input logic [NB_W-1:0] nb);
    logic [W-1:0] m;
    for (int unsigned b = 0; b < WB; b++) begin
      m[8*b+:8] = (b < 32'(nb)) ? data[8*b+:8] : 8'h00;
    end
    return m;
  endfunction

  logic [NUM_SOURCES-1:0] slots;      // inputs named by the pushed slots
  logic [NUM_SOURCES-1:0] pkt_start;  // a packet's first word (or a marker) taken
  logic                   flush_ok;   // the packet start taken respects flush priority

  assign pkt_start = take & ~mid_q;

  always_comb begin
    slots = '0;
    if (out_valid_o) slots[out_src0_o] = 1'b1;
    if (out_valid1_o) slots[out_src1_o] = 1'b1;
    flush_ok = 1'b1;
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      for (int unsigned j = 0; j < NUM_SOURCES; j++) begin
        if (pkt_start[k] && j != k && flush_busy_i[j] && in_valid_i[j] && !mid_q[j] &&
            !(flush_busy_i[k] && k < j)) begin
          flush_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mid_q   <= '0;
      held_q  <= 1'b0;
      owner_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
        if (take[k]) mid_q[k] <= ~in_eop_i[k];
      end
      // The packet open after this cycle: the new packet's input when one was started.
      if (take != '0) begin
        held_q  <= (take & ~in_eop_i) != '0;
        owner_q <= ((take & ~mid_q) != '0) ? (take & ~mid_q) : take;
      end
    end
  end

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_ready_i)
  else $error("idl_funnel_arb_chk: pair pushed without room in the skid buffer");

  a_ready_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_ready_o & ~in_valid_i) == '0)
  else $error("idl_funnel_arb_chk: ready without a word");

  a_two_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$onehot0(
    take
  ) |-> $countones(
    take
  ) == 2 && held_q && (take & owner_q) != '0 && (in_eop_i & owner_q) != '0 &&
    (take & ~owner_q & mid_q) == '0)
  else $error("idl_funnel_arb_chk: two words not at a packet end and another packet start");

  a_held_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q && take != '0 |-> (take & owner_q) != '0)
  else $error("idl_funnel_arb_chk: grant moved inside a packet");

  a_gpick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gpick) && (gpick & ~greq) == '0)
  else $error("idl_funnel_arb_chk: group pick not one-hot or not requesting");

  a_win_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    win
  ) && $onehot0(
    drr_win
  ) && (win & ~bl) == '0)
  else $error("idl_funnel_arb_chk: winner not one-hot or not requesting");

  a_win_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bl != '0 |-> win != '0)
  else $error("idl_funnel_arb_chk: inputs request but none is picked");

  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_i |-> (pkt_start & ~flush_busy_i) == '0)
  else $error("idl_funnel_arb_chk: packet of an input not in flush started, intake held");

  a_flush_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant && (bl & flush_busy_i) != '0 |-> (win & flush_busy_i) != '0)
  else $error("idl_funnel_arb_chk: requesting input in flush passed over");

  a_held_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && locked_q |-> out_src0_o == cur_q && !out_sop0_o)
  else $error("idl_funnel_arb_chk: slot 0 left the open packet");

  a_new_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !locked_q |-> out_sop0_o && grant)
  else $error("idl_funnel_arb_chk: slot 0 neither continues nor starts a packet");

  a_slot1_after_partial :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid1_o |-> out_valid_o && locked_q && in_eop_i[cur_q] && !out_marker0_o &&
    out_nbytes0_o < NB_W'(WB) && out_src1_o != out_src0_o && !win_marker)
  else $error("idl_funnel_arb_chk: slot 1 not a packet of another input behind a partial word");

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_take_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take == slots)
  else $error("idl_funnel_arb_chk: words taken %b, slots name %b", take, slots);

  a_slot0_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> out_data0_o == masked(in_data_i[out_src0_o], in_nbytes_i[out_src0_o]) &&
    out_nbytes0_o == in_nbytes_i[out_src0_o] && out_marker0_o == in_marker_i[out_src0_o] &&
    out_sop0_o == !mid_q[out_src0_o])
  else $error("idl_funnel_arb_chk: slot 0 is not the word of input %0d", out_src0_o);

  a_slot1_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid1_o |-> out_data1_o == masked(in_data_i[out_src1_o], in_nbytes_i[out_src1_o]) &&
    out_nbytes1_o == in_nbytes_i[out_src1_o] && !mid_q[out_src1_o] && !in_marker_i[out_src1_o])
  else $error("idl_funnel_arb_chk: slot 1 is not the packet start of input %0d", out_src1_o);

  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pkt_start))
  else $error("idl_funnel_arb_chk: more than one packet start in a cycle");

  a_flush_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_ok)
  else $error("idl_funnel_arb_chk: packet start passed over an input in flush");

  a_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) locked_o == held_q)
  else $error("idl_funnel_arb_chk: locked_o disagrees with the open packet");
  // verilog_format: on

  a_hold_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> !locked_q)
  else $error("idl_funnel_arb_chk: grant held while a packet is open");

  a_hold_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_q && grant && in_valid_i[cur_q] && start_ok[cur_q] && (bl & flush_busy_i) == '0 |->
    win == (NUM_SOURCES'(1) << cur_q))
  else $error("idl_funnel_arb_chk: held grant of input %0d not taken", cur_q);

  for (genvar k = 0; k < NUM_SOURCES; k++) begin : g_in
    a_in_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i[k] && !in_ready_o[k] |=> in_valid_i[k] && $stable(
      in_data_i[k]
    ) && $stable(
      in_nbytes_i[k]
    ) && $stable(
      in_eop_i[k]
    ) && $stable(
      in_marker_i[k]
    ))
    else $error("idl_funnel_arb_chk: input %0d word withdrawn or changed", k);

    a_start_allowed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take[k] && !mid_q[k] |-> start_ok[k])
    else $error("idl_funnel_arb_chk: packet of input %0d taken while disabled", k);
  end

endmodule
