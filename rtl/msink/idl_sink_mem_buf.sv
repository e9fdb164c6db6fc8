// idl_sink_mem_buf: burst buffer of the memory sink (system domain).
// Function: BUF_BEATS beats of 64 bits in idl_rf_1r1w, written in order by the packer and
//   read ahead in order into an OUTQ_DEPTH-entry output queue whose head is the write data;
//   beside it, a DESC_DEPTH-entry queue of closed bursts whose head the AXI master issues.
//   clear_i (capture start) empties everything; a read in flight at the clear is dropped.
// Latency: a beat written in cycle t is read from the RAM at the earliest in t + 1 and is at
//   the head of the output queue in t + 2. A descriptor pushed in t is at the head in t + 1.
// Handshakes: buf_room_o (a beat may be written) and desc_room_o (a descriptor may be pushed)
//   are decoded from count registers only. The RAM is read only while the output queue has a
//   place for the word in flight, so a beat read is never refused; a RAM slot is free for the
//   packer from the cycle after its beat was read. The read address never equals the write
//   address of the same cycle unless the buffer is empty (then nothing is read).
module idl_sink_mem_buf
  import idl_pkg::*;
  import idl_sink_mem_pkg::*;
(
  // clock and reset (system domain)
  input  logic                  clk_i,         // system clock
  input  logic                  rst_ni,        // synchronous reset, active low
  input  logic                  clear_i,       // pulse: empty the buffer (capture start)
  // packer side
  output logic                  buf_room_o,    // a beat may be written
  input  logic                  beat_wr_i,     // write a beat
  input  logic [AXI_DATA_W-1:0] beat_data_i,   // its data
  output logic                  desc_room_o,   // a descriptor may be pushed
  input  logic                  desc_push_i,   // push a closed burst
  input  burst_desc_t           desc_i,        // the closed burst
  // AXI master side
  output logic                  desc_valid_o,  // a closed burst waits to be issued
  output burst_desc_t           desc_o,        // the oldest one
  input  logic                  desc_pop_i,    // it is issued
  output logic                  beat_valid_o,  // a beat is at the head of the output queue
  output logic [AXI_DATA_W-1:0] beat_data_o,   // its data
  input  logic                  beat_pop_i,    // it is sent
  // status
  output logic                  empty_o        // no beat and no descriptor held
);

  localparam int unsigned BA_W = $clog2(BUF_BEATS);  // RAM address
  localparam int unsigned BC_W = $clog2(BUF_BEATS + 1);  // RAM beat count
  localparam int unsigned DA_W = $clog2(DESC_DEPTH);
  localparam int unsigned DC_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned QA_W = $clog2(OUTQ_DEPTH);
  localparam int unsigned QC_W = $clog2(OUTQ_DEPTH + 1);
  localparam logic [BC_W-1:0] BUF_FULL = BC_W'(BUF_BEATS);
  localparam logic [DC_W-1:0] DESC_FULL = DC_W'(DESC_DEPTH);
  localparam logic [QC_W-1:0] OUTQ_FULL = QC_W'(OUTQ_DEPTH);

  logic [BA_W-1:0]                    wr_addr_q;   // next RAM word to write
  logic [BA_W-1:0]                    rd_addr_q;   // next RAM word to read
  logic [BC_W-1:0]                    count_q;     // beats written, not yet read
  logic [BC_W-1:0]                    count_d;
  logic                               rd_go;       // read the RAM this cycle
  logic                               inflight_q;  // a RAM read returns this cycle
  logic [AXI_DATA_W-1:0]              ram_rdata;
  logic [OUTQ_DEPTH-1:0][AXI_DATA_W-1:0] outq_q;   // output queue (datapath)
  logic [QA_W-1:0]                    outq_wr_q;
  logic [QA_W-1:0]                    outq_rd_q;
  logic [QC_W-1:0]                    outq_cnt_q;
  logic [QC_W-1:0]                    outq_cnt_d;
  logic                               outq_push;
  logic                               outq_pop;
  logic [DESC_DEPTH-1:0][$bits(burst_desc_t)-1:0] desc_q;  // descriptor queue (datapath)
  logic [DA_W-1:0]                    desc_wr_q;
  logic [DA_W-1:0]                    desc_rd_q;
  logic [DC_W-1:0]                    desc_cnt_q;
  logic [DC_W-1:0]                    desc_cnt_d;
  logic                               desc_pop;

  if (BUF_BEATS < 2 * BURST_BEATS || (BUF_BEATS & (BUF_BEATS - 1)) != 0) begin : g_check_buf
    $error("idl_sink_mem_buf: BUF_BEATS must be a power of two of at least two bursts");
  end
  if ((DESC_DEPTH & (DESC_DEPTH - 1)) != 0 || DESC_DEPTH <= BUF_BEATS / BURST_BEATS)
  begin : g_check_desc
    $error("idl_sink_mem_buf: DESC_DEPTH must be a power of two above the bursts buffered");
  end
  if ((OUTQ_DEPTH & (OUTQ_DEPTH - 1)) != 0 || OUTQ_DEPTH < 4) begin : g_check_outq
    $error("idl_sink_mem_buf: OUTQ_DEPTH must be a power of two of at least 4");
  end

  // ---- RAM and read-ahead --------------------------------------------------------------
  // A read is issued while the output queue has a place for it after the read in flight;
  // with four places, one read per cycle keeps the queue fed at one beat per cycle.
  assign outq_pop = beat_pop_i && (outq_cnt_q != '0);
  assign rd_go    = (count_q != '0) && ((outq_cnt_q + QC_W'(inflight_q)) < OUTQ_FULL);
  assign outq_push = inflight_q;

  idl_rf_1r1w #(
    .W    (AXI_DATA_W),
    .DEPTH(BUF_BEATS)
  ) u_ram (
    .wr_clk_i (clk_i),
    .wr_en_i  (beat_wr_i),
    .wr_addr_i(wr_addr_q),
    .wr_data_i(beat_data_i),
    .rd_clk_i (clk_i),
    .rd_en_i  (rd_go),
    .rd_addr_i(rd_addr_q),
    .rd_data_o(ram_rdata)
  );

  always_comb begin
    count_d = count_q;
    if (beat_wr_i && !rd_go) begin
      count_d = count_q + BC_W'(1);
    end else if (!beat_wr_i && rd_go) begin
      count_d = count_q - BC_W'(1);
    end
  end

  always_comb begin
    outq_cnt_d = outq_cnt_q;
    if (outq_push && !outq_pop) begin
      outq_cnt_d = outq_cnt_q + QC_W'(1);
    end else if (!outq_push && outq_pop) begin
      outq_cnt_d = outq_cnt_q - QC_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      wr_addr_q  <= '0;
      rd_addr_q  <= '0;
      count_q    <= '0;
      inflight_q <= 1'b0;
      outq_wr_q  <= '0;
      outq_rd_q  <= '0;
      outq_cnt_q <= '0;
    end else begin
      if (beat_wr_i) begin
        wr_addr_q <= wr_addr_q + BA_W'(1);
      end
      if (rd_go) begin
        rd_addr_q <= rd_addr_q + BA_W'(1);
      end
      count_q    <= count_d;
      inflight_q <= rd_go;
      if (outq_push) begin
        outq_wr_q <= outq_wr_q + QA_W'(1);
      end
      if (outq_pop) begin
        outq_rd_q <= outq_rd_q + QA_W'(1);
      end
      outq_cnt_q <= outq_cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (outq_push) begin
      outq_q[outq_wr_q] <= ram_rdata;
    end
  end

  // ---- descriptor queue ----------------------------------------------------------------
  assign desc_pop = desc_pop_i && (desc_cnt_q != '0);

  always_comb begin
    desc_cnt_d = desc_cnt_q;
    if (desc_push_i && !desc_pop) begin
      desc_cnt_d = desc_cnt_q + DC_W'(1);
    end else if (!desc_push_i && desc_pop) begin
      desc_cnt_d = desc_cnt_q - DC_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      desc_wr_q  <= '0;
      desc_rd_q  <= '0;
      desc_cnt_q <= '0;
    end else begin
      if (desc_push_i) begin
        desc_wr_q <= desc_wr_q + DA_W'(1);
      end
      if (desc_pop) begin
        desc_rd_q <= desc_rd_q + DA_W'(1);
      end
      desc_cnt_q <= desc_cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_push_i) begin
      desc_q[desc_wr_q] <= desc_i;
    end
  end

  // ---- outputs -------------------------------------------------------------------------
  assign buf_room_o   = (count_q != BUF_FULL);
  assign desc_room_o  = (desc_cnt_q != DESC_FULL);
  assign desc_valid_o = (desc_cnt_q != '0);
  assign desc_o       = burst_desc_t'(desc_q[desc_rd_q]);
  assign beat_valid_o = (outq_cnt_q != '0);
  assign beat_data_o  = outq_q[outq_rd_q];
  assign empty_o      = (count_q == '0) && (outq_cnt_q == '0) && !inflight_q &&
                        (desc_cnt_q == '0);

endmodule
