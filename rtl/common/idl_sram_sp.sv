// idl_sram_sp: single-port synchronous SRAM, DEPTH words of W bits, no write mask.
// Function: one access per cycle: req_i & we_i writes wdata_i at addr_i; req_i & !we_i reads
//   addr_i. rdata_o is the read word, valid the cycle after the read request and held until
//   the next read (writes do not change it).
// Latency: 1 cycle read.
// Handshakes: none; one access per cycle, never stalled.
// Behavioural model and technology wrapper: synthesis maps this module to the PDK's one-port
//   memory macro (arrays over 4096 bits) or to flops. A read of a word never written returns
//   X in four-state simulation (random in Verilator); the design must not depend on it.
//   There is no reset: the array and the read register are datapath.
module idl_sram_sp #(
  parameter int unsigned W     = 32,   // word width
  parameter int unsigned DEPTH = 1024  // words, at least 2
) (
  // clock
  input  logic                     clk_i,    // clock
  // access port
  input  logic                     req_i,    // access this cycle
  input  logic                     we_i,     // write (1) or read (0)
  input  logic [$clog2(DEPTH)-1:0] addr_i,   // word address
  input  logic [W-1:0]             wdata_i,  // write data
  output logic [W-1:0]             rdata_o   // read data, 1 cycle after a read
);

  logic [W-1:0] mem_q [DEPTH];  // storage array
  logic [W-1:0] rdata_q;        // read register

  if (DEPTH < 2) begin : g_param_check_depth
    $error("idl_sram_sp: DEPTH must be at least 2");
  end
  if (W < 1) begin : g_param_check_w
    $error("idl_sram_sp: W must be at least 1");
  end

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule
