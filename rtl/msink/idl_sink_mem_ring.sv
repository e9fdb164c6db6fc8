// idl_sink_mem_ring: ring rules, write pointer, fill, threshold and the stop-on-full space
// check of the memory sink (system domain, doc/sink_mem.rst, Ring and Capture).
// Function: checks MSINK_BASE and MSINK_SIZE continuously into a registered start code
//   (1 base alignment, 2 size, 3 address range, else 0); keeps the write pointer (end of the
//   last burst written with OKAY) and its wrapped flag; derives the fill and the threshold
//   level; in mode 2 decides whether the next burst fits before the software read pointer.
// Latency: start code one cycle behind the registers (accesses are at least three cycles
//   apart); write pointer one cycle after a response; fill one more, threshold one more.
//   Space check: the used bytes and the free bytes are two pipeline registers behind the issue
//   pointer, so after each issue, start or read-pointer write space_ok_o stays low for two
//   cycles and never reports space that a burst issued meanwhile has taken.
module idl_sink_mem_ring
  import idl_pkg::*;
  import idl_sink_mem_pkg::*;
(
  // clock and reset (system domain)
  input  logic                  clk_i,            // system clock
  input  logic                  rst_ni,           // synchronous reset, active low
  // configuration
  input  logic [AXI_ADDR_W-1:0] cfg_base_i,       // MSINK_BASE
  input  logic [REG_DATA_W-1:0] cfg_size_i,       // MSINK_SIZE
  input  logic [MODE_W-1:0]     cfg_mode_i,       // MSINK_CTRL.MODE
  input  logic [OFS_W-1:0]      cfg_rptr_i,       // MSINK_RPTR
  input  logic                  cfg_rptr_wr_i,    // pulse: MSINK_RPTR written
  input  logic [REG_DATA_W-1:0] cfg_threshold_i,  // MSINK_THRESHOLD
  output logic [CODE_W-1:0]     cfg_code_o,       // ring start code (0, 1, 2 or 3)
  output logic [OFS_W-1:0]      mask_o,           // MSINK_SIZE - 1
  // events
  input  logic                  start_i,          // pulse: capture starts
  input  logic                  issue_i,          // pulse: a burst is issued
  input  logic [OFS_W-1:0]      issue_end_ofs_i,  // its end offset
  input  logic                  commit_i,         // pulse: a burst completed with OKAY
  input  logic [OFS_W-1:0]      commit_end_i,     // its end offset
  input  logic                  commit_wraps_i,   // it ends at the ring's end
  // space check of the burst at the head of the descriptor queue
  input  logic [NBYTES_W-1:0]   head_nbytes_i,    // its bytes
  output logic                  space_ok_o,       // it may be issued
  // status
  output logic [OFS_W-1:0]      wptr_o,           // write pointer
  output logic                  wrapped_o,        // write pointer has wrapped
  output logic [REG_DATA_W-1:0] fill_o,           // fill in bytes
  output logic                  thresh_o          // fill at or above the threshold
);

  localparam int unsigned SUM_W = AXI_ADDR_W + 1;  // base + size, with carry
  localparam int unsigned FREE_W = REG_DATA_W + 1;  // free bytes, with sign
  localparam int unsigned HOLD_W = 2;
  localparam logic [HOLD_W-1:0] HOLD_CYCLES = 2'd2;  // pipeline depth of the space check

  logic                  bad_base;
  logic                  bad_size;
  logic                  bad_range;
  logic [REG_DATA_W-1:0] size_dec;
  logic [SUM_W-1:0]      ring_end;
  logic [CODE_W-1:0]     code_q;
  logic [CODE_W-1:0]     code_d;
  logic [OFS_W-1:0]      mask_q;
  logic [OFS_W-1:0]      rptr_m;          // read pointer inside the ring
  logic [OFS_W-1:0]      wptr_q;
  logic [OFS_W-1:0]      wptr_d;
  logic                  wrapped_q;
  logic                  wrapped_d;
  logic [REG_DATA_W-1:0] fill_q;
  logic [REG_DATA_W-1:0] fill_d;
  logic                  thresh_q;
  logic                  thresh_d;
  logic                  mode_full;
  logic [OFS_W-1:0]      issue_end_q;     // end of the last burst issued
  logic [OFS_W-1:0]      issue_end_d;
  logic [OFS_W-1:0]      used_q;          // (issue_end - rptr) mod size
  logic [OFS_W-1:0]      used_d;
  logic [FREE_W-1:0]     free_q;          // size - 8 - used, negative if overrun
  logic [FREE_W-1:0]     free_d;
  logic [HOLD_W-1:0]     hold_q;          // cycles until used_q and free_q are current
  logic [HOLD_W-1:0]     hold_d;
  logic                  free_big;        // at least one block free
  logic                  free_fits;

  // ---- ring rules (registered) ---------------------------------------------------------
  assign size_dec  = cfg_size_i - REG_DATA_W'(1);
  assign bad_base  = (cfg_base_i[BLOCK_LSB-1:0] != '0);
  assign bad_size  = (cfg_size_i[REG_DATA_W-1:SIZE_MIN_LOG2] == '0) ||
                     ((cfg_size_i & size_dec) != '0);
  assign ring_end  = SUM_W'(cfg_base_i) + SUM_W'(cfg_size_i);
  assign bad_range = ring_end[AXI_ADDR_W] && (ring_end[AXI_ADDR_W-1:0] != '0);

  always_comb begin
    code_d = CODE_OK;
    if (bad_base) begin
      code_d = CODE_BASE_ALIGN;
    end else if (bad_size) begin
      code_d = CODE_SIZE;
    end else if (bad_range) begin
      code_d = CODE_RANGE;
    end
  end

  assign mode_full = (cfg_mode_i == MODE_FULL);
  assign rptr_m    = cfg_rptr_i & mask_q;

  // ---- write pointer -------------------------------------------------------------------
  always_comb begin
    wptr_d    = wptr_q;
    wrapped_d = wrapped_q;
    if (start_i) begin
      wptr_d    = '0;
      wrapped_d = 1'b0;
    end else if (commit_i) begin
      wptr_d    = commit_end_i;
      wrapped_d = wrapped_q || commit_wraps_i;
    end
  end

  // Fill: modes 0, 1, 3 count written bytes up to the size (the ring is written from 0);
  // mode 2 counts the bytes between the read and the write pointer.
  always_comb begin
    if (mode_full) begin
      fill_d = REG_DATA_W'((wptr_q - rptr_m) & mask_q);
    end else if (wrapped_q) begin
      fill_d = cfg_size_i;
    end else begin
      fill_d = REG_DATA_W'(wptr_q);
    end
  end

  // The threshold compares the registered fill, so thresh_o trails MSINK_FILL by one cycle.
  assign thresh_d = (fill_q >= cfg_threshold_i);

  // ---- stop-on-full space check --------------------------------------------------------
  always_comb begin
    issue_end_d = issue_end_q;
    if (start_i) begin
      issue_end_d = '0;
    end else if (issue_i) begin
      issue_end_d = issue_end_ofs_i;
    end
  end

  always_comb begin
    used_d = (issue_end_q - rptr_m) & mask_q;
    free_d = FREE_W'(cfg_size_i) - FREE_W'(BEAT_BYTES) - FREE_W'(used_q);
    hold_d = (hold_q != '0) ? hold_q - HOLD_W'(1) : hold_q;
    if (start_i || issue_i || cfg_rptr_wr_i) begin
      hold_d = HOLD_CYCLES;
    end
  end

  assign free_big   = (free_q[REG_DATA_W-1:NBYTES_W-1] != '0);
  assign free_fits  = free_big || ((free_q[NBYTES_W-2:0] >= head_nbytes_i[NBYTES_W-2:0]) &&
                                   !head_nbytes_i[NBYTES_W-1]);
  assign space_ok_o = !mode_full || ((hold_q == '0) && !free_q[FREE_W-1] && free_fits);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      code_q      <= CODE_OK;
      mask_q      <= '0;
      wptr_q      <= '0;
      wrapped_q   <= 1'b0;
      fill_q      <= '0;
      thresh_q    <= 1'b0;
      issue_end_q <= '0;
      used_q      <= '0;
      free_q      <= '0;
      hold_q      <= HOLD_CYCLES;
    end else begin
      code_q      <= code_d;
      mask_q      <= OFS_W'(size_dec);
      wptr_q      <= wptr_d;
      wrapped_q   <= wrapped_d;
      fill_q      <= fill_d;
      thresh_q    <= thresh_d;
      issue_end_q <= issue_end_d;
      used_q      <= used_d;
      free_q      <= free_d;
      hold_q      <= hold_d;
    end
  end

  assign cfg_code_o = code_q;
  assign mask_o     = mask_q;
  assign wptr_o     = wptr_q;
  assign wrapped_o  = wrapped_q;
  assign fill_o     = fill_q;
  assign thresh_o   = thresh_q;

endmodule
