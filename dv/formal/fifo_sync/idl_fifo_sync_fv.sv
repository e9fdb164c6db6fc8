// idl_fifo_sync_fv: formal harness and properties of idl_fifo_sync (SymbiYosys, fifo_sync.sby).
// Environment: every input is free in every cycle; rst_ni is low in the first cycle and free
//   afterwards (reset under traffic). The input side is not constrained: the properties hold
//   whatever in_valid_i, in_data_i and out_ready_i do.
// Properties (doc/common_cells.rst, idl_fifo_sync): the fill count equals the words moved and
//   stays within DEPTH; in_ready_o is low exactly when DEPTH words are held (no overflow),
//   out_valid_o is high exactly when a word is held (no underflow); an offered output word is
//   held with stable data until taken; data order: a tracked word, chosen by the free input
//   track_i when it is pushed, stays inside until the words ahead of it have left and is then
//   the output word with the value it was pushed with (no loss, no duplication, no reorder).
// Form: clocked assert property of one expression (sampled values, as in SVA), $past kept in
//   explicit registers. The harness relies on initial values of its own registers only.
module idl_fifo_sync_fv #(
  parameter int unsigned W     = 4,  // word width
  parameter int unsigned DEPTH = 3   // words
) (
  // clock and reset
  input logic         clk_i,        // clock
  input logic         rst_ni,       // synchronous reset, active low
  // FIFO inputs (free)
  input logic         in_valid_i,   // word offered
  input logic [W-1:0] in_data_i,    // word
  input logic         out_ready_i,  // word taken
  // tracking (free)
  input logic         track_i       // the word pushed in this cycle is tracked
);

  localparam int unsigned CW = $clog2(DEPTH + 1);  // count width
  localparam int unsigned SW = CW + 1;  // shadow width: room to see an overflow

  logic          in_ready_o;
  logic          out_valid_o;
  logic [W-1:0]  out_data_o;
  logic [CW-1:0] count_o;

  idl_fifo_sync #(
    .W    (W),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (count_o)
  );

  // ---- reset in the first cycle --------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // ---- reference: words held, tracked word ---------------------------------------------
  logic          push;
  logic          pop;
  logic [SW-1:0] held_q;        // words pushed minus words popped
  logic          armed_q;       // a tracked word is inside
  logic [W-1:0]  track_data_q;  // its value
  logic [SW-1:0] ahead_q;       // words ahead of it
  logic          stall_q;       // output offered and not taken in the previous cycle
  logic          run_q = 1'b0;  // out of reset in the previous cycle
  logic [W-1:0]  stall_data_q;  // the word offered then

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + SW'(push) - SW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (!armed_q) begin
      if (push && track_i) begin
        armed_q      <= 1'b1;
        track_data_q <= in_data_i;
        ahead_q      <= held_q - SW'(pop);
      end
    end else if (pop) begin
      if (ahead_q == '0) begin
        armed_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stall_q      <= rst_ni && out_valid_o && !out_ready_i;
    run_q        <= rst_ni;
    stall_data_q <= out_data_o;
  end

  // ---- properties ----------------------------------------------------------------------
  // verilog_format: off
  a_count_range: assert property (@(posedge clk_i) !rst_ni || held_q <= SW'(DEPTH));
  a_count_moved: assert property (@(posedge clk_i) !rst_ni || SW'(count_o) == held_q);
  a_no_overflow: assert property (@(posedge clk_i) !rst_ni ||
    in_ready_o == (held_q != SW'(DEPTH)));
  a_no_underflow: assert property (@(posedge clk_i) !rst_ni ||
    out_valid_o == (held_q != '0));
  a_out_held: assert property (@(posedge clk_i) !rst_ni || !stall_q ||
    (out_valid_o && out_data_o == stall_data_q));
  a_track_inside: assert property (@(posedge clk_i) !rst_ni || !armed_q || ahead_q < held_q);
  a_track_order: assert property (@(posedge clk_i) !rst_ni || !armed_q || ahead_q != '0 ||
    (out_valid_o && out_data_o == track_data_q));

  // ---- covers: the properties are not vacuous ------------------------------------------
  c_full: cover property (@(posedge clk_i) rst_ni && held_q == SW'(DEPTH));
  c_full_pop: cover property (@(posedge clk_i) rst_ni && !in_ready_o && pop && in_valid_i);
  c_track_last: cover property (@(posedge clk_i) rst_ni && armed_q && pop &&
    ahead_q == '0 && push && held_q == SW'(DEPTH - 1));
  c_reset_full: cover property (@(posedge clk_i) run_q && !rst_ni && held_q == SW'(DEPTH));
  // verilog_format: on

endmodule
