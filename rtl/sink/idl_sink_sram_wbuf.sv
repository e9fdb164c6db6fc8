// idl_sink_sram_wbuf: write buffer of the on-chip sink, NE entries of {word address, word}.
// Function: captured words wait here for their SRAM write cycle, in order. A register read
//   of the SRAM takes the RAM port for one cycle; the buffer holds the words that arrive
//   meanwhile, so capture at full rate continues until the buffer is full.
// Latency: a word pushed in cycle t is at the head from cycle t + 1 (no bypass).
// Handshakes: push_i only while full_o is low, pop_i only while empty_o is low (asserted
//   by the bound checker of idl_sink_sram). full_o and empty_o are decoded from the entry
//   valid flops only, so they carry no combinational path from push_i or pop_i.
// match_o: some buffered entry targets match_addr_i; a RAM read of that word waits until
//   the entry has been written, so a read never returns a word older than one captured.
module idl_sink_sram_wbuf #(
  parameter int unsigned W    = 64,  // word width
  parameter int unsigned AW   = 12,  // word address width
  parameter int unsigned NE   = 4,   // entries, a power of two, 2 to 4
  localparam int unsigned IW  = $clog2(NE)  // entry index width
) (
  // clock and reset (trace domain)
  input  logic          clk_i,         // trace clock
  input  logic          rst_ni,        // synchronous reset, active low
  // push side (capture)
  input  logic          push_i,        // store a captured word
  input  logic [AW-1:0] push_addr_i,   // its word address in the SRAM
  input  logic [W-1:0]  push_data_i,   // the word
  output logic          full_o,        // no free entry
  // pop side (SRAM write port)
  input  logic          pop_i,         // the head entry is written to the SRAM this cycle
  output logic          empty_o,       // no entry
  output logic [AW-1:0] head_addr_o,   // address of the oldest entry
  output logic [W-1:0]  head_data_o,   // word of the oldest entry
  // read hazard check
  input  logic [AW-1:0] match_addr_i,  // word address a register read wants
  output logic          match_o        // a buffered entry targets match_addr_i
);

  logic [NE-1:0]         valid_q;   // entry holds a word not yet written
  logic [NE-1:0]         valid_d;
  logic [IW-1:0]         wr_idx_q;  // next entry to fill
  logic [IW-1:0]         wr_idx_d;
  logic [IW-1:0]         rd_idx_q;  // oldest entry
  logic [IW-1:0]         rd_idx_d;
  logic [AW-1:0]         addr_q [NE];  // datapath: written on push
  logic [W-1:0]          data_q [NE];  // datapath: written on push
  logic [NE-1:0]         addr_eq;      // per entry: address equals match_addr_i

  if (NE < 2 || NE > 4 || (NE & (NE - 1)) != 0) begin : g_param_check_ne
    $error("idl_sink_sram_wbuf: NE must be 2 or 4");
  end
  if (W < 1 || AW < 1) begin : g_param_check_w
    $error("idl_sink_sram_wbuf: W and AW must be at least 1");
  end

  // ---- occupancy -----------------------------------------------------------------------
  always_comb begin
    valid_d = valid_q;
    if (pop_i) begin
      valid_d[rd_idx_q] = 1'b0;
    end
    if (push_i) begin
      valid_d[wr_idx_q] = 1'b1;
    end
  end

  always_comb begin
    wr_idx_d = wr_idx_q + IW'(push_i);
    rd_idx_d = rd_idx_q + IW'(pop_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      wr_idx_q <= '0;
      rd_idx_q <= '0;
    end else begin
      valid_q  <= valid_d;
      wr_idx_q <= wr_idx_d;
      rd_idx_q <= rd_idx_d;
    end
  end

  // ---- storage -------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      addr_q[wr_idx_q] <= push_addr_i;
      data_q[wr_idx_q] <= push_data_i;
    end
  end

  // ---- outputs -------------------------------------------------------------------------
  always_comb begin
    for (int unsigned e = 0; e < NE; e++) begin
      addr_eq[e] = valid_q[e] && (addr_q[e] == match_addr_i);
    end
  end

  assign full_o      = &valid_q;
  assign empty_o     = ~|valid_q;
  assign head_addr_o = addr_q[rd_idx_q];
  assign head_data_o = data_q[rd_idx_q];
  assign match_o     = |addr_eq;

endmodule
