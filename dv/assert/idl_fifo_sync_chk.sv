// idl_fifo_sync_chk: bound checker of idl_fifo_sync.
// Checks: count_o within 0..DEPTH and equal to a shadow count of words moved; in_ready_o
//   low exactly when full, out_valid_o high exactly when not empty; in_valid_i held with
//   stable in_data_i until taken (input rule); out_valid_o held with stable out_data_o until
//   taken; indices stay below DEPTH; every output word is the oldest word pushed and not yet
//   taken (a reference queue: order and values, no loss, no duplication).
module idl_fifo_sync_chk #(
  parameter int unsigned W     = 8,  // word width
  parameter int unsigned DEPTH = 4   // words
) (
  input logic                       clk_i,        // clock
  input logic                       rst_ni,       // reset
  input logic                       in_valid_i,   // word offered
  input logic                       in_ready_o,   // space
  input logic [W-1:0]               in_data_i,    // word in
  input logic                       out_valid_o,  // word available
  input logic                       out_ready_i,  // word taken
  input logic [W-1:0]               out_data_o,   // word out
  input logic [$clog2(DEPTH+1)-1:0] count_o,      // fill
  input logic [$clog2(DEPTH)-1:0]   wr_idx_q,     // write index
  input logic [$clog2(DEPTH)-1:0]   rd_idx_q      // read index
);

  localparam int unsigned CW = $clog2(DEPTH + 1);

  int unsigned shadow_q;  // words written minus words read
  logic [W-1:0] ref_q[$];  // words pushed and not yet taken, oldest first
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
      shadow_q <= 0;
    end else begin
      shadow_q <= shadow_q + 32'(in_valid_i && in_ready_o) - 32'(out_valid_o && out_ready_i);
    end
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_count_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    shadow_q <= DEPTH)
    else $error("idl_fifo_sync_chk: more than DEPTH words held");

  a_count_shadow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_o) == shadow_q)
    else $error("idl_fifo_sync_chk: count_o differs from words moved");

  a_ready_full: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_o == (count_o != CW'(DEPTH)))
    else $error("idl_fifo_sync_chk: in_ready_o disagrees with the fill");

  a_valid_empty: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o == (count_o != '0))
    else $error("idl_fifo_sync_chk: out_valid_o disagrees with the fill");

  a_in_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_valid_i && !in_ready_o) |=> (in_valid_i && $stable(in_data_i)))
    else $error("idl_fifo_sync_chk: in_valid_i dropped or in_data_i changed before taken");

  a_out_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_data_o)))
    else $error("idl_fifo_sync_chk: out_valid_o dropped or out_data_o changed before taken");

  a_out_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> (ref_any && out_data_o == ref_head))
    else $error("idl_fifo_sync_chk: output word is not the oldest word pushed");

  a_idx_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(wr_idx_q) < DEPTH) && (32'(rd_idx_q) < DEPTH))
    else $error("idl_fifo_sync_chk: index at or above DEPTH");
  // verilog_format: on

endmodule
