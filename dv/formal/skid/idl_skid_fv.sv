// idl_skid_fv: formal harness and properties of idl_skid (SymbiYosys, skid.sby).
// Environment: every input is free in every cycle; rst_ni is low in the first cycle and free
//   afterwards (reset under traffic). The input side is not constrained.
// Properties (doc/common_cells.rst, idl_skid): at most two words held; out_valid_o high
//   exactly when a word is held; in_ready_o low exactly when two words are held; after a
//   cycle with out_ready_i high in_ready_o is high (full throughput); a word taken while
//   nothing is held is the output word in the next cycle (latency 1); an offered output word
//   is held with stable data until taken; data order: a tracked word, chosen by the free
//   input track_i when it is taken, stays inside until the words ahead of it have left and
//   is then the output word with the value it was taken with (no loss, no duplication, no
//   reorder).
// Form: clocked assert property of one expression (sampled values, as in SVA), $past kept in
//   explicit registers. The harness relies on initial values of its own registers only.
module idl_skid_fv #(
  parameter int unsigned W = 4  // word width
) (
  // clock and reset
  input logic         clk_i,        // clock
  input logic         rst_ni,       // synchronous reset, active low
  // buffer inputs (free)
  input logic         in_valid_i,   // word offered
  input logic [W-1:0] in_data_i,    // word
  input logic         out_ready_i,  // word taken
  // tracking (free)
  input logic         track_i       // the word taken in this cycle is tracked
);

  localparam int unsigned HW = 3;  // width of the words-held count: room to see a third

  logic         in_ready_o;
  logic         out_valid_o;
  logic [W-1:0] out_data_o;

  idl_skid #(
    .W(W)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o)
  );

  // ---- reset in the first cycle --------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // ---- reference: words held, tracked word, previous cycle -----------------------------
  logic          push;
  logic          pop;
  logic [HW-1:0] held_q;        // words taken minus words left
  logic          armed_q;       // a tracked word is inside
  logic [W-1:0]  track_data_q;  // its value
  logic [HW-1:0] ahead_q;       // words ahead of it
  logic          stall_q;       // output offered and not taken in the previous cycle
  logic [W-1:0]  stall_data_q;  // the word offered then
  logic          drain_q;       // out_ready_i high in the previous cycle, out of reset
  logic          direct_q;      // a word taken into an empty buffer in the previous cycle
  logic [W-1:0]  direct_data_q; // that word
  logic          run_q = 1'b0;  // out of reset in the previous cycle

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HW'(push) - HW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (!armed_q) begin
      if (push && track_i) begin
        armed_q      <= 1'b1;
        track_data_q <= in_data_i;
        ahead_q      <= held_q - HW'(pop);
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
    stall_q       <= rst_ni && out_valid_o && !out_ready_i;
    stall_data_q  <= out_data_o;
    drain_q       <= rst_ni && out_ready_i;
    direct_q      <= rst_ni && push && held_q == '0;
    direct_data_q <= in_data_i;
    run_q         <= rst_ni;
  end

  // ---- properties ----------------------------------------------------------------------
  // verilog_format: off
  a_held_bound: assert property (@(posedge clk_i) !rst_ni || held_q <= HW'(2));
  a_valid_held: assert property (@(posedge clk_i) !rst_ni || out_valid_o == (held_q != '0));
  a_ready_full: assert property (@(posedge clk_i) !rst_ni || in_ready_o == (held_q != HW'(2)));
  a_ready_drain: assert property (@(posedge clk_i) !rst_ni || !drain_q || in_ready_o);
  a_latency: assert property (@(posedge clk_i) !rst_ni || !direct_q ||
    (out_valid_o && out_data_o == direct_data_q));
  a_out_held: assert property (@(posedge clk_i) !rst_ni || !stall_q ||
    (out_valid_o && out_data_o == stall_data_q));
  a_track_inside: assert property (@(posedge clk_i) !rst_ni || !armed_q || ahead_q < held_q);
  a_track_order: assert property (@(posedge clk_i) !rst_ni || !armed_q || ahead_q != '0 ||
    (out_valid_o && out_data_o == track_data_q));

  // ---- covers: the properties are not vacuous ------------------------------------------
  c_skid_full: cover property (@(posedge clk_i) rst_ni && held_q == HW'(2) && !in_ready_o);
  c_track_skid: cover property (@(posedge clk_i) rst_ni && armed_q && pop && ahead_q == HW'(1));
  c_stream: cover property (@(posedge clk_i) rst_ni && drain_q && push && pop);
  c_reset_full: cover property (@(posedge clk_i) run_q && !rst_ni && held_q == HW'(2));
  // verilog_format: on

endmodule
