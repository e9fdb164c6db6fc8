// idl_fifo_async: dual-clock FIFO, DEPTH words of W bits, first-word-fall-through.
// Function: flop storage written in the write domain; binary and registered Gray pointers of
//   AW+1 bits per side; each Gray pointer crosses through idl_sync_2ff and is converted back
//   to binary on the other side. wr_ready_o, wr_count_o, rd_valid_o, rd_count_o and
//   rd_data_o are registers: the read side registers the word at the next read pointer,
//   chosen between the words at the read pointer and the one after it (both selected by
//   registered pointers), so only a 2:1 select on rd_ready_i sits in front of the register.
// Latency: a word written at a write edge is offered on rd_valid_o 3 read edges later
//   (3 to 4 read cycles); a word read frees its place for wr_ready_o 3 write edges later.
// Handshakes: valid/ready on both sides; a word moves when valid and ready are both high.
//   wr_count_o never reads below the true fill, rd_count_o never above it.
// Reset: both resets come from one rst_ni through per-domain idl_rst_sync, so they assert
//   together; they may deassert at different times, and a clock may never run. Each reset
//   crosses to the other side through idl_sync_2ff; until a side sees the other out of reset
//   it takes the other's pointer as 0, so a side that leaves reset first sees an empty FIFO
//   (a writer may fill it) and a side still in reset never moves a word.
//   Resetting one side alone while the other holds words is not allowed.
// Timing: each Gray bus needs a max-delay of one destination period and skew below one source
//   period; storage to the read data register is a crossing held stable by the pointer
//   synchronizer (a word is read only once its write pointer has crossed).
module idl_fifo_async #(
  parameter int unsigned W     = 8,   // word width
  parameter int unsigned DEPTH = 16   // words, a power of two, at least 4
) (
  // write domain
  input  logic                     wr_clk_i,    // write clock
  input  logic                     wr_rst_ni,   // write synchronous reset, active low
  input  logic                     wr_valid_i,  // word offered
  output logic                     wr_ready_o,  // space for a word (registered)
  input  logic [W-1:0]             wr_data_i,   // word
  output logic [$clog2(DEPTH):0]   wr_count_o,  // words written, not yet known read
  // read domain
  input  logic                     rd_clk_i,    // read clock
  input  logic                     rd_rst_ni,   // read synchronous reset, active low
  output logic                     rd_valid_o,  // word available (registered)
  input  logic                     rd_ready_i,  // word taken
  output logic [W-1:0]             rd_data_o,   // oldest word
  output logic [$clog2(DEPTH):0]   rd_count_o   // words known written, not yet read
);

  localparam int unsigned AW = $clog2(DEPTH);  // storage index width
  localparam int unsigned PW = AW + 1;  // pointer width (one wrap bit)
  localparam logic [PW-1:0] DEPTH_P = PW'(DEPTH);

  logic [DEPTH-1:0][W-1:0] mem_q;  // storage, written in the write domain

  // write domain
  logic          wr_push;
  logic [PW-1:0] wr_ptr_q;         // binary write pointer
  logic [PW-1:0] wr_ptr_d;
  logic [PW-1:0] wr_gray_q;        // registered Gray write pointer, crosses to read
  logic [PW-1:0] wr_gray_d;
  logic [PW-1:0] wr_rgray_sync;    // read Gray pointer in the write domain
  logic          wr_rd_up;         // the read side is out of reset, seen in the write domain
  logic          wr_rd_up_q;       // wr_rd_up one write cycle later
  logic [PW-1:0] wr_rptr_bin;      // read pointer in the write domain
  logic [PW-1:0] wr_count_q;
  logic [PW-1:0] wr_count_d;
  logic          wr_ready_q;
  logic          wr_ready_d;
  // read domain
  logic          rd_pop;
  logic [PW-1:0] rd_ptr_q;         // binary read pointer
  logic [AW-1:0] rd_ptr_inc_q;     // index after rd_ptr_q, registered for the data select
  logic [W-1:0]  rd_data_q;        // word at rd_ptr_q (datapath)
  logic [W-1:0]  rd_data_d;
  logic [PW-1:0] rd_ptr_d;
  logic [PW-1:0] rd_gray_q;        // registered Gray read pointer, crosses to write
  logic [PW-1:0] rd_gray_d;
  logic [PW-1:0] rd_wgray_sync;    // write Gray pointer in the read domain
  logic          rd_wr_up;         // the write side is out of reset, seen in the read domain
  logic          rd_wr_up_q;       // rd_wr_up one read cycle later
  logic [PW-1:0] rd_wptr_bin;      // write pointer in the read domain
  logic [PW-1:0] rd_count_q;
  logic [PW-1:0] rd_count_d;
  logic          rd_valid_q;
  logic          rd_valid_d;

  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : g_param_check_depth
    $error("idl_fifo_async: DEPTH must be a power of two, at least 4");
  end
  if (W < 1) begin : g_param_check_w
    $error("idl_fifo_async: W must be at least 1");
  end

  // A side's pointer registers reset only at edges of its own clock: while its reset is
  // asserted and its clock has not run they hold power-up values, and its Gray pointer crosses
  // as garbage. Its idl_rst_sync output is asserted without a clock and released only after at
  // least one edge with reset asserted, at which the pointer becomes 0; so the other side takes
  // the pointer as 0 until the release has crossed. The pointer settled one source cycle before
  // the release, which can be less than one destination cycle: both may reach the two flops
  // in the same cycle, and the pointer's first flop may resolve one cycle later than the
  // reset's. The released reset therefore passes one more register (*_up_q) after its
  // synchronizer, so the pointer's synchronizer holds the true value before it is used.
  // The reset crosses from the idl_rst_sync register, not from logic.

  // ---- write domain --------------------------------------------------------------------
  assign wr_push = wr_valid_i & wr_ready_q;

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b0)
  ) u_sync_rrst (
    .clk_i (wr_clk_i),
    .rst_ni(wr_rst_ni),
    .d_i   (rd_rst_ni),
    .q_o   (wr_rd_up)
  );

  always_ff @(posedge wr_clk_i) begin
    if (!wr_rst_ni) begin
      wr_rd_up_q <= 1'b0;
    end else begin
      wr_rd_up_q <= wr_rd_up;
    end
  end

  always_comb begin
    wr_rptr_bin = '0;
    for (int unsigned i = 0; i < PW; i++) begin
      wr_rptr_bin[i] = wr_rd_up_q & (^(wr_rgray_sync >> i));
    end
  end

  // The read pointer seen here lags the true one, so the count is an upper bound.
  always_comb begin
    wr_ptr_d   = wr_ptr_q + PW'(wr_push);
    wr_gray_d  = wr_ptr_d ^ (wr_ptr_d >> 1);
    wr_count_d = wr_ptr_d - wr_rptr_bin;
    wr_ready_d = (wr_count_d != DEPTH_P);
  end

  always_ff @(posedge wr_clk_i) begin
    if (!wr_rst_ni) begin
      wr_ptr_q   <= '0;
      wr_gray_q  <= '0;
      wr_count_q <= '0;
      wr_ready_q <= 1'b0;
    end else begin
      wr_ptr_q   <= wr_ptr_d;
      wr_gray_q  <= wr_gray_d;
      wr_count_q <= wr_count_d;
      wr_ready_q <= wr_ready_d;
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_push) begin
      mem_q[wr_ptr_q[AW-1:0]] <= wr_data_i;
    end
  end

  idl_sync_2ff #(
    .W(PW)
  ) u_sync_rptr (
    .clk_i (wr_clk_i),
    .rst_ni(wr_rst_ni),
    .d_i   (rd_gray_q),
    .q_o   (wr_rgray_sync)
  );

  assign wr_ready_o = wr_ready_q;
  assign wr_count_o = wr_count_q;

  // ---- read domain ---------------------------------------------------------------------
  assign rd_pop = rd_valid_q & rd_ready_i;

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b0)
  ) u_sync_wrst (
    .clk_i (rd_clk_i),
    .rst_ni(rd_rst_ni),
    .d_i   (wr_rst_ni),
    .q_o   (rd_wr_up)
  );

  always_ff @(posedge rd_clk_i) begin
    if (!rd_rst_ni) begin
      rd_wr_up_q <= 1'b0;
    end else begin
      rd_wr_up_q <= rd_wr_up;
    end
  end

  always_comb begin
    rd_wptr_bin = '0;
    for (int unsigned i = 0; i < PW; i++) begin
      rd_wptr_bin[i] = rd_wr_up_q & (^(rd_wgray_sync >> i));
    end
  end

  // The write pointer seen here lags the true one, so the count is a lower bound.
  always_comb begin
    rd_ptr_d   = rd_ptr_q + PW'(rd_pop);
    rd_gray_d  = rd_ptr_d ^ (rd_ptr_d >> 1);
    rd_count_d = rd_wptr_bin - rd_ptr_d;
    rd_valid_d = (rd_count_d != '0);
  end

  always_ff @(posedge rd_clk_i) begin
    if (!rd_rst_ni) begin
      rd_ptr_q     <= '0;
      rd_ptr_inc_q <= AW'(1);
      rd_gray_q    <= '0;
      rd_count_q   <= '0;
      rd_valid_q   <= 1'b0;
    end else begin
      rd_ptr_q     <= rd_ptr_d;
      rd_ptr_inc_q <= rd_ptr_d[AW-1:0] + AW'(1);
      rd_gray_q    <= rd_gray_d;
      rd_count_q   <= rd_count_d;
      rd_valid_q   <= rd_valid_d;
    end
  end

  // The word at rd_ptr_d is loaded whenever one is known written there (rd_valid_d): the one
  // after the current word when it is taken, else the current word (held while not taken).
  // Both candidates come through muxes selected by registered pointers.
  assign rd_data_d = rd_pop ? mem_q[rd_ptr_inc_q] : mem_q[rd_ptr_q[AW-1:0]];

  always_ff @(posedge rd_clk_i) begin
    if (rd_valid_d) begin
      rd_data_q <= rd_data_d;
    end
  end

  idl_sync_2ff #(
    .W(PW)
  ) u_sync_wptr (
    .clk_i (rd_clk_i),
    .rst_ni(rd_rst_ni),
    .d_i   (wr_gray_q),
    .q_o   (rd_wgray_sync)
  );

  assign rd_valid_o = rd_valid_q;
  assign rd_data_o  = rd_data_q;
  assign rd_count_o = rd_count_q;

endmodule
