// idl_sram_sp (synthesis body for make synth-unit): the single-port SRAM wrapper of
//   rtl/common built from ASAP7 fakeram macros, 256 words each (fakeram_256x64 at W 64,
//   fakeram7_256x32 at W 32), DEPTH / 256 banks. Read by the flow in place of the
//   behavioural body of rtl/common for units that hold the sink's SRAM; not simulated.
// Function: one access per cycle on the bank addressed by the high address bits; the other
//   banks are not enabled. rdata_o is the addressed bank's output, selected by the bank
//   index registered at the read.
// Latency: 1 cycle read, as the behavioural body. Difference: a macro drives its output on
//   every enabled access, so a later write to the same bank changes rdata_o here, where the
//   behavioural body holds it until the next read; only the timing of this body is used.
// Handshakes: none; one access per cycle, never stalled.
module idl_sram_sp #(
  parameter  int unsigned W       = 32,                        // word width, 32 or 64
  parameter  int unsigned DEPTH   = 1024,                      // words, multiple of 256
  localparam int unsigned AW      = $clog2(DEPTH),             // word address width
  localparam int unsigned ROWS    = 256,                       // words per macro
  localparam int unsigned ROW_W   = $clog2(ROWS),              // row address width
  localparam int unsigned BANKS   = DEPTH / ROWS,              // macros
  localparam int unsigned BANK_W  = (BANKS > 1) ? $clog2(BANKS) : 1  // bank index width
) (
  // clock
  input  logic          clk_i,    // clock
  // access port
  input  logic          req_i,    // access this cycle
  input  logic          we_i,     // write (1) or read (0)
  input  logic [AW-1:0] addr_i,   // word address
  input  logic [W-1:0]  wdata_i,  // write data
  output logic [W-1:0]  rdata_o   // read data, 1 cycle after a read
);

  logic [BANKS-1:0][W-1:0] bank_rdata;  // macro outputs
  logic [BANK_W-1:0]       bank_sel;    // bank addressed now
  logic [BANK_W-1:0]       rd_bank_q;   // bank of the last read (datapath)

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_sram_sp (synthesis body): W must be 32 or 64");
  end
  if (DEPTH < ROWS || DEPTH % ROWS != 0) begin : g_param_check_depth
    $error("idl_sram_sp (synthesis body): DEPTH must be a multiple of 256");
  end

  if (BANKS > 1) begin : g_bank_sel
    assign bank_sel = addr_i[AW-1:ROW_W];
  end else begin : g_one_bank
    assign bank_sel = '0;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic ce;
    assign ce = req_i && (bank_sel == BANK_W'(b));
    if (W == 64) begin : g_w64
      fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (ce),
        .we_in  (we_i),
        .addr_in(addr_i[ROW_W-1:0]),
        .wd_in  (wdata_i),
        .rd_out (bank_rdata[b])
      );
    end else begin : g_w32
      fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (ce),
        .we_in  (we_i),
        .addr_in(addr_i[ROW_W-1:0]),
        .wd_in  (wdata_i),
        .rd_out (bank_rdata[b])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rd_bank_q <= bank_sel;
    end
  end

  assign rdata_o = bank_rdata[rd_bank_q];

endmodule
