// idl_fifo_sync: single-clock FIFO, DEPTH words of W bits, first-word-fall-through.
// Function: flop storage with read and write indices that wrap by compare at DEPTH-1 (no
//   modulo) and a fill count register. out_valid_o and in_ready_o are decoded from the count
//   register only, so neither depends combinationally on the other side.
// Latency: a word written in cycle t is offered on out_valid_o in cycle t+1.
// Handshakes: valid/ready on both sides; a word moves when valid and ready are both high.
//   When full, in_ready_o is low even if a word leaves in the same cycle.
// count_o: words held, 0..DEPTH.
module idl_fifo_sync #(
  parameter int unsigned W     = 8,  // word width
  parameter int unsigned DEPTH = 4   // words, at least 2
) (
  // clock and reset
  input  logic                       clk_i,        // clock
  input  logic                       rst_ni,       // synchronous reset, active low
  // input side
  input  logic                       in_valid_i,   // word offered
  output logic                       in_ready_o,   // space for a word
  input  logic [W-1:0]               in_data_i,    // word
  // output side
  output logic                       out_valid_o,  // word available
  input  logic                       out_ready_i,  // word taken
  output logic [W-1:0]               out_data_o,   // oldest word
  // status
  output logic [$clog2(DEPTH+1)-1:0] count_o       // words held
);

  localparam int unsigned AW = $clog2(DEPTH);  // index width
  localparam int unsigned CW = $clog2(DEPTH + 1);  // count width
  localparam logic [AW-1:0] LAST_IDX = AW'(DEPTH - 1);
  localparam logic [CW-1:0] DEPTH_C = CW'(DEPTH);

  logic [DEPTH-1:0][W-1:0] mem_q;  // storage
  logic [AW-1:0]           wr_idx_q;
  logic [AW-1:0]           wr_idx_d;
  logic [AW-1:0]           rd_idx_q;
  logic [AW-1:0]           rd_idx_d;
  logic [CW-1:0]           count_q;
  logic [CW-1:0]           count_d;
  logic                    push;
  logic                    pop;

  if (DEPTH < 2) begin : g_param_check_depth
    $error("idl_fifo_sync: DEPTH must be at least 2");
  end
  if (W < 1) begin : g_param_check_w
    $error("idl_fifo_sync: W must be at least 1");
  end

  assign in_ready_o  = (count_q != DEPTH_C);
  assign out_valid_o = (count_q != '0);
  assign push        = in_valid_i & in_ready_o;
  assign pop         = out_valid_o & out_ready_i;

  // Index advance, wrapping by compare.
  always_comb begin
    wr_idx_d = wr_idx_q;
    if (push) begin
      wr_idx_d = (wr_idx_q == LAST_IDX) ? '0 : wr_idx_q + 1'b1;
    end
  end

  always_comb begin
    rd_idx_d = rd_idx_q;
    if (pop) begin
      rd_idx_d = (rd_idx_q == LAST_IDX) ? '0 : rd_idx_q + 1'b1;
    end
  end

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_idx_q <= '0;
      rd_idx_q <= '0;
      count_q  <= '0;
    end else begin
      wr_idx_q <= wr_idx_d;
      rd_idx_q <= rd_idx_d;
      count_q  <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_idx_q] <= in_data_i;
    end
  end

  assign out_data_o = mem_q[rd_idx_q];
  assign count_o    = count_q;

endmodule
