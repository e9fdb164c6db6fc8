// idl_sink_sram: on-chip trace sink, a circular buffer in one single-port SRAM (trace domain).
// Function: stores the funnel's full words, one per cycle, at the write pointer; keeps the
//   wrapped flag, the fill level and the exact trigger position; modes per SINK_CTRL
//   (circular, stop POST_COUNT words after the trigger, start on trigger). SINK_CTRL.STOP
//   sends flush_req_o to the funnel and stops capture at flush_done_i. A stopped or disabled
//   sink keeps in.ready high and discards.
// Latency: a word accepted in cycle t reaches the write buffer at t + 1 and the SRAM at the
//   earliest in t + 1. Pointer, fill and trigger state count accepted words, so they are
//   exact whatever the buffer holds.
// Handshakes: in is valid/ready; in.ready is low only while capturing with a full write
//   buffer. The RAM port serves a SINK_RDATA read before the buffered writes, unless a
//   buffered word targets the read address (then the read waits, at most WB_ENTRIES cycles).
// Backpressure bound: each SINK_RDATA read takes one RAM cycle, so it lowers in.ready for at
//   most one cycle, and only after the WB_ENTRIES - 1 spare buffer entries are used by reads
//   that input idle cycles have not made up.
// flush_done_i must come no earlier than the cycle in which the funnel's last flushed word
//   is accepted on in; that word is still stored.
module idl_sink_sram
  import idl_pkg::*;
#(
  parameter int unsigned W          = 64,     // word width (FUNNEL_W), 32 or 64
  parameter int unsigned SINK_BYTES = 32768,  // SRAM size in bytes, a power of two
  localparam int unsigned DEPTH     = SINK_BYTES / (W / 8),
  localparam int unsigned PTR_W     = $clog2(DEPTH),
  localparam int unsigned FILL_W    = PTR_W + 1
) (
  // clock and reset (trace domain)
  input  logic   clk_i,          // trace clock
  input  logic   rst_ni,         // synchronous reset, active low
  // words from the funnel
  idl_word_if.rx in,             // full words, NUM_LINKS = 1
  // trigger
  input  logic   trig_i,         // trigger pulse
  // register frame 3
  idl_reg_if.dev regs,           // AW = FRAME_OFS_W
  // flush of every source, for SINK_CTRL.STOP
  output logic   flush_req_o,    // pulse: flush all sources with SYNC
  input  logic   flush_done_i,   // pulse: the flush has left the funnel
  // status
  output logic   thresh_o,       // level: fill at or above SINK_THRESHOLD
  output logic   idle_o          // nothing buffered and no access or stop in progress
);

  localparam int unsigned WB_ENTRIES = 4;  // write buffer entries
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [FILL_W-1:0] FULL_FILL = FILL_W'(DEPTH);
  // SINK_CTRL.MODE encodings
  localparam int unsigned MODE_W = 2;
  localparam logic [MODE_W-1:0] MODE_CIRCULAR = 2'd0;  // until stopped
  localparam logic [MODE_W-1:0] MODE_POST = 2'd1;  // stop POST_COUNT words past the trigger
  localparam logic [MODE_W-1:0] MODE_START = 2'd2;  // start on trigger, then as MODE_POST

  // configuration and commands from the register block
  logic                  cfg_en;
  logic [MODE_W-1:0]     cfg_mode;
  logic [REG_DATA_W-1:0] cfg_post_count;
  logic [REG_DATA_W-1:0] cfg_threshold;
  logic                  cmd_start;
  logic                  cmd_stop;
  logic                  cmd_trig;
  logic                  cmd_wptr;
  logic [PTR_W-1:0]      cmd_wptr_val;
  logic                  regs_busy;
  // capture state
  logic                  mode_stop;    // MODE stops after POST_COUNT words
  logic                  mode_start;   // MODE waits for the trigger
  logic                  capturing;    // accepted words are stored this cycle
  logic                  store;        // a word is stored this cycle
  logic                  wraps;        // this store writes the last word of the buffer
  logic                  trig_ev;      // the trigger is recorded this cycle
  logic                  post_done;    // POST_COUNT words past the trigger are stored
  logic                  stop_accept;  // STOP starts a flush this cycle
  logic [PTR_W-1:0]      wptr_q;
  logic [PTR_W-1:0]      wptr_d;
  logic [PTR_W-1:0]      wptr_inc;
  logic                  wrapped_q;
  logic                  wrapped_d;
  logic [FILL_W-1:0]     fill_q;
  logic [FILL_W-1:0]     fill_d;
  logic                  thresh_q;
  logic                  thresh_d;
  logic                  triggered_q;
  logic                  triggered_d;
  logic [PTR_W-1:0]      trig_ptr_q;
  logic [PTR_W-1:0]      trig_ptr_d;
  logic                  trig_wrapped_q;
  logic                  trig_wrapped_d;
  logic                  trig_on_wrap_q;
  logic                  trig_on_wrap_d;
  logic [REG_DATA_W-1:0] post_left_q;  // words still to store after the trigger
  logic [REG_DATA_W-1:0] post_left_d;
  logic                  post_zero_q;  // post_left_q == 0
  logic                  post_zero_d;
  logic                  post_dec;     // a word past the trigger is stored: count down
  logic                  stopped_q;
  logic                  stopped_d;
  logic                  stop_pend_q;  // flush requested, waiting for flush_done_i
  logic                  stop_pend_d;
  logic                  flush_req_q;
  // write buffer and RAM port
  logic                  wb_full;
  logic                  wb_empty;
  logic [PTR_W-1:0]      wb_head_addr;
  logic [W-1:0]          wb_head_data;
  logic                  wb_match;
  logic                  rd_req;
  logic [PTR_W-1:0]      rd_addr;
  logic                  rd_go;        // RAM port: register read this cycle
  logic                  wr_go;        // RAM port: buffered write this cycle
  logic [W-1:0]          ram_rdata;

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_sink_sram: W must be 32 or 64");
  end
  if (SINK_BYTES < 1024 || (SINK_BYTES & (SINK_BYTES - 1)) != 0) begin : g_param_check_bytes
    $error("idl_sink_sram: SINK_BYTES must be a power of two of at least 1024");
  end

  // ---- register frame ------------------------------------------------------------------
  idl_sink_sram_regs #(
    .W    (W),
    .DEPTH(DEPTH)
  ) u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .regs             (regs),
    .cfg_en_o         (cfg_en),
    .cfg_mode_o       (cfg_mode),
    .cfg_post_count_o (cfg_post_count),
    .cfg_threshold_o  (cfg_threshold),
    .cmd_start_o      (cmd_start),
    .cmd_stop_o       (cmd_stop),
    .cmd_trig_o       (cmd_trig),
    .cmd_wptr_o       (cmd_wptr),
    .cmd_wptr_val_o   (cmd_wptr_val),
    .st_capturing_i   (capturing),
    .st_wrapped_i     (wrapped_q),
    .st_triggered_i   (triggered_q),
    .st_stopped_i     (stopped_q),
    .st_thresh_i      (thresh_q),
    .st_trig_on_wrap_i(trig_on_wrap_q),
    .st_wptr_i        (wptr_q),
    .st_trig_ptr_i    (trig_ptr_q),
    .st_trig_wrapped_i(trig_wrapped_q),
    .st_fill_i        (fill_q),
    .ram_rd_req_o     (rd_req),
    .ram_rd_addr_o    (rd_addr),
    .ram_rd_grant_i   (rd_go),
    .ram_rdata_i      (ram_rdata),
    .busy_o           (regs_busy)
  );

  // ---- capture decision ----------------------------------------------------------------
  // Every term is a register, so in.ready has no combinational path from in.valid.
  // MODE 3 is reserved and behaves as MODE_CIRCULAR.
  always_comb begin
    unique case (cfg_mode)
      MODE_POST:     {mode_stop, mode_start} = 2'b10;
      MODE_START:    {mode_stop, mode_start} = 2'b11;
      MODE_CIRCULAR: {mode_stop, mode_start} = 2'b00;
      default:       {mode_stop, mode_start} = 2'b00;  // reserved
    endcase
  end
  assign post_done  = mode_stop && triggered_q && post_zero_q;
  assign capturing  = cfg_en && !stopped_q && (!mode_start || triggered_q) && !post_done;
  assign in.ready   = !(capturing && wb_full);
  assign store      = in.valid[0] && capturing && !wb_full;
  assign wptr_inc   = wptr_q + PTR_W'(1);
  assign wraps      = store && (wptr_q == LAST_PTR);

  // ---- write pointer, wrapped flag, fill level -----------------------------------------
  always_comb begin
    wptr_d    = wptr_q;
    wrapped_d = wrapped_q;
    if (cmd_wptr) begin
      wptr_d    = cmd_wptr_val;
      wrapped_d = 1'b0;
    end else begin
      if (store) begin
        wptr_d = wptr_inc;
      end
      if (cmd_start) begin
        wrapped_d = 1'b0;
      end else if (wraps) begin
        wrapped_d = 1'b1;
      end
    end
  end

  always_comb begin
    fill_d = fill_q;
    if (cmd_start) begin
      fill_d = '0;
    end else if (store && (fill_q != FULL_FILL)) begin
      fill_d = fill_q + FILL_W'(1);
    end
  end

  // ---- trigger -------------------------------------------------------------------------
  // The position recorded is the state after this cycle's store: the index of the first
  // word written after the trigger cycle and the wrapped flag after that cycle's write.
  // A trigger that coincides with the wrapping store therefore records 0 with the flag set.
  assign trig_ev = (trig_i || cmd_trig) && cfg_en && !stopped_q && !triggered_q && !cmd_start;

  always_comb begin
    triggered_d    = triggered_q;
    trig_ptr_d     = trig_ptr_q;
    trig_wrapped_d = trig_wrapped_q;
    trig_on_wrap_d = trig_on_wrap_q;
    if (cmd_start) begin
      triggered_d    = 1'b0;
      trig_ptr_d     = '0;
      trig_wrapped_d = 1'b0;
      trig_on_wrap_d = 1'b0;
    end else if (trig_ev) begin
      triggered_d    = 1'b1;
      trig_ptr_d     = store ? wptr_inc : wptr_q;
      trig_wrapped_d = wrapped_q || wraps;
      trig_on_wrap_d = wraps;
    end
  end

  // The word stored in the trigger cycle precedes the trigger and is not counted.
  assign post_dec = triggered_q && store && !post_zero_q;

  always_comb begin
    post_left_d = post_left_q;
    if (trig_ev) begin
      post_left_d = cfg_post_count;
    end else if (post_dec) begin
      post_left_d = post_left_q - REG_DATA_W'(1);
    end
  end

  // post_zero_q equals (post_left_q == 0) at every edge. Its next value is compared from
  // registers, in parallel with the decrement, so no 32-bit carry chain feeds the compare.
  always_comb begin
    post_zero_d = post_zero_q;
    if (trig_ev) begin
      post_zero_d = (cfg_post_count == '0);
    end else if (post_dec) begin
      post_zero_d = (post_left_q == REG_DATA_W'(1));
    end
  end

  // The threshold compares the registered fill, so thresh_o trails SINK_FILL by one cycle.
  assign thresh_d = (REG_DATA_W'(fill_q) >= cfg_threshold);

  // ---- stop ----------------------------------------------------------------------------
  assign stop_accept = cmd_stop && !stop_pend_q && (cmd_start || !stopped_q);

  always_comb begin
    stopped_d   = stopped_q;
    stop_pend_d = stop_pend_q;
    if (cmd_start) begin
      stopped_d   = 1'b0;
      stop_pend_d = stop_accept;
    end else if (!cfg_en) begin
      stop_pend_d = 1'b0;
    end else begin
      if (stop_pend_q && flush_done_i) begin
        stopped_d   = 1'b1;
        stop_pend_d = 1'b0;
      end
      if (post_done) begin
        stopped_d = 1'b1;
      end
      if (stop_accept) begin
        stop_pend_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wptr_q         <= '0;
      wrapped_q      <= 1'b0;
      fill_q         <= '0;
      thresh_q       <= 1'b0;
      triggered_q    <= 1'b0;
      trig_ptr_q     <= '0;
      trig_wrapped_q <= 1'b0;
      trig_on_wrap_q <= 1'b0;
      post_left_q    <= '0;
      post_zero_q    <= 1'b1;
      stopped_q      <= 1'b0;
      stop_pend_q    <= 1'b0;
      flush_req_q    <= 1'b0;
    end else begin
      wptr_q         <= wptr_d;
      wrapped_q      <= wrapped_d;
      fill_q         <= fill_d;
      thresh_q       <= thresh_d;
      triggered_q    <= triggered_d;
      trig_ptr_q     <= trig_ptr_d;
      trig_wrapped_q <= trig_wrapped_d;
      trig_on_wrap_q <= trig_on_wrap_d;
      post_left_q    <= post_left_d;
      post_zero_q    <= post_zero_d;
      stopped_q      <= stopped_d;
      stop_pend_q    <= stop_pend_d;
      flush_req_q    <= stop_accept;
    end
  end

  // ---- write buffer and RAM port -------------------------------------------------------
  idl_sink_sram_wbuf #(
    .W (W),
    .AW(PTR_W),
    .NE(WB_ENTRIES)
  ) u_wbuf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (store),
    .push_addr_i (wptr_q),
    .push_data_i (in.data[0]),
    .full_o      (wb_full),
    .pop_i       (wr_go),
    .empty_o     (wb_empty),
    .head_addr_o (wb_head_addr),
    .head_data_o (wb_head_data),
    .match_addr_i(rd_addr),
    .match_o     (wb_match)
  );

  // One access per cycle: a register read first, unless it must wait for a buffered write
  // to the same word; otherwise the oldest buffered word.
  assign rd_go = rd_req && !wb_match;
  assign wr_go = !rd_go && !wb_empty;

  idl_sram_sp #(
    .W    (W),
    .DEPTH(DEPTH)
  ) u_sram (
    .clk_i  (clk_i),
    .req_i  (rd_go || wr_go),
    .we_i   (wr_go),
    .addr_i (rd_go ? rd_addr : wb_head_addr),
    .wdata_i(wb_head_data),
    .rdata_o(ram_rdata)
  );

  // ---- outputs -------------------------------------------------------------------------
  assign flush_req_o = flush_req_q;
  assign thresh_o    = thresh_q;
  assign idle_o      = wb_empty && !regs_busy && !stop_pend_q && !flush_req_q;

  // nbytes, eop and marker are not used: the funnel delivers full words only.
  logic unused_in_fields;
  assign unused_in_fields = ^{in.nbytes, in.eop, in.marker};

endmodule
