// idl_rf_1r1w: register file, one write port and one read port, each on its own clock.
// Function: wr_en_i writes wr_data_i at wr_addr_i on wr_clk_i; rd_en_i reads rd_addr_i on
//   rd_clk_i into a read register, held until the next read.
// Latency: rd_data_o valid 1 rd_clk_i cycle after rd_en_i.
// Handshakes: none; one write and one read per cycle of their clocks, never stalled.
// Hazards: a read of the word being written in the same cycle (same clock) returns the old
//   word; with two asynchronous clocks the caller must not read a word while it is written
//   (a FIFO protects this with its pointers).
// Behavioural model and technology wrapper: synthesis maps it to the PDK's 1R1W register
//   file macro or to flops. No reset: storage and read register are datapath.
module idl_rf_1r1w #(
  parameter int unsigned W     = 8,   // word width
  parameter int unsigned DEPTH = 16   // words, at least 2
) (
  // write port
  input  logic                     wr_clk_i,   // write clock
  input  logic                     wr_en_i,    // write this cycle
  input  logic [$clog2(DEPTH)-1:0] wr_addr_i,  // write address
  input  logic [W-1:0]             wr_data_i,  // write data
  // read port
  input  logic                     rd_clk_i,   // read clock
  input  logic                     rd_en_i,    // read this cycle
  input  logic [$clog2(DEPTH)-1:0] rd_addr_i,  // read address
  output logic [W-1:0]             rd_data_o   // read data, 1 cycle after rd_en_i
);

  logic [W-1:0] mem_q [DEPTH];  // storage array
  logic [W-1:0] rd_data_q;      // read register

  if (DEPTH < 2) begin : g_param_check_depth
    $error("idl_rf_1r1w: DEPTH must be at least 2");
  end
  if (W < 1) begin : g_param_check_w
    $error("idl_rf_1r1w: W must be at least 1");
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  always_ff @(posedge rd_clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

endmodule
