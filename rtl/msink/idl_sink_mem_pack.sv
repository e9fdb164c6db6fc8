// idl_sink_mem_pack: capture control and beat packer of the memory sink (system domain).
// Function: reads the replicator's words from the FIFO; while capture runs, stores each word
//   at the accept pointer, packs two 32-bit words into one 64-bit beat (W 32), writes beats
//   into the burst buffer and closes a burst descriptor at every block end and at capture
//   end. Keeps the capture state (start, end, mode 1 post-trigger count, stop flush and its
//   marker) and the trigger record (doc/sink_mem.rst, Capture, Trigger position, Stop).
// Latency: a word read in cycle t is in the buffer (beat written) in cycle t + 1 (W 64); the
//   closing beat's descriptor is pushed in the same cycle as the beat.
// Handshakes: in is valid/ready; in_ready_o is high whenever capture does not run (discard)
//   and otherwise while the buffer has room for a beat and a descriptor; every term is a
//   register, so in_ready_o has no path from in_valid_i. Capture ends in a cycle without a
//   store (the marker is not a store), so the final descriptor never meets a data beat.
module idl_sink_mem_pack
  import idl_pkg::*;
  import idl_sink_mem_pkg::*;
#(
  parameter int unsigned W = 64  // funnel word width, 32 or 64
) (
  // clock and reset (system domain)
  input  logic                  clk_i,             // system clock
  input  logic                  rst_ni,            // synchronous reset, active low
  // words from the FIFO
  input  logic                  in_valid_i,        // word available
  output logic                  in_ready_o,        // word taken
  input  logic [W-1:0]          in_data_i,         // word, byte 0 in [7:0]
  input  logic                  in_marker_i,       // the stop flush marker
  // configuration and commands
  input  logic                  cfg_en_i,          // MSINK_CTRL.EN
  input  logic [MODE_W-1:0]     cfg_mode_i,        // MSINK_CTRL.MODE
  input  logic [REG_DATA_W-1:0] cfg_post_count_i,  // MSINK_POST_COUNT
  input  logic [OFS_W-1:0]      mask_i,            // MSINK_SIZE - 1
  input  logic                  start_i,           // pulse: capture starts
  input  logic                  stop_i,            // pulse: STOP written
  input  logic                  trig_i,            // pulse: hardware or software trigger
  input  logic                  halt_i,            // a bus error was logged in this capture
  // burst buffer
  input  logic                  buf_room_i,        // room for one more beat
  input  logic                  desc_room_i,       // room for one more descriptor
  output logic                  beat_wr_o,         // write a beat
  output logic [AXI_DATA_W-1:0] beat_data_o,       // its data
  output logic                  desc_push_o,       // push a closed burst
  output burst_desc_t           desc_o,            // the closed burst
  // stop flush
  output logic                  flush_req_o,       // pulse: flush every source with SYNC
  // status
  output logic                  capture_o,         // capture running
  output logic                  ended_o,           // a capture started and ended
  output logic                  open_o,            // a partial burst is held
  output logic                  stop_pend_o,       // stop flush pending
  output logic                  marker_out_o,      // a flush marker is still to come
  output logic                  triggered_o,       // trigger recorded
  output logic [OFS_W-1:0]      trig_ptr_o,        // accept pointer after the trigger cycle
  output logic                  trig_wrapped_o,    // its wrapped flag
  output logic                  trig_on_wrap_o     // the trigger came on the wrap cycle
);

  localparam int unsigned WB = W / 8;  // bytes per word
  localparam int unsigned BEAT_IDX_W = BLOCK_LSB - BEAT_LSB;  // beat index in a block
  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = '1;
  localparam int unsigned HALF_W = AXI_DATA_W / 2;

  logic                  mode_post;
  logic                  post_done;     // mode 1: POST_COUNT words past the trigger stored
  logic                  capturing;     // words are stored this cycle
  logic                  take;          // a FIFO word is read
  logic                  store;         // a data word is stored
  logic                  marker_take;   // the marker is read
  logic                  end_ev;        // capture ends this cycle
  logic                  odd;           // W 32: the stored word is the high half of a beat
  logic                  close_blk;     // the beat written fills its block
  logic                  close_end;     // capture end closes the partial burst
  logic                  trig_ev;
  logic                  stop_ok;
  logic                  post_dec;
  logic [OFS_W-1:0]      acc_inc;
  logic [OFS_W-1:0]      acc_next;      // accept pointer after a store
  logic                  acc_wraps;     // a store fills the ring's last bytes
  logic [OFS_W-1:0]      acc_q;
  logic [OFS_W-1:0]      acc_d;
  logic                  acc_wrapped_q;
  logic                  acc_wrapped_d;
  logic [NBEATS_W-1:0]   beats_q;       // beats written to the open burst
  logic [NBEATS_W-1:0]   beats_d;
  logic [HALF_W-1:0]     lo_q;          // W 32: held low half (datapath)
  logic                  lo_valid_q;
  logic                  lo_valid_d;
  logic                  capture_q;
  logic                  capture_d;
  logic                  ended_q;
  logic                  ended_d;
  logic                  stop_pend_q;
  logic                  stop_pend_d;
  logic                  marker_out_q;
  logic                  marker_out_d;
  logic                  flush_req_q;
  logic                  triggered_q;
  logic                  triggered_d;
  logic [OFS_W-1:0]      trig_ptr_q;
  logic [OFS_W-1:0]      trig_ptr_d;
  logic                  trig_wrapped_q;
  logic                  trig_wrapped_d;
  logic                  trig_on_wrap_q;
  logic                  trig_on_wrap_d;
  logic [REG_DATA_W-1:0] post_left_q;
  logic [REG_DATA_W-1:0] post_left_d;
  logic                  post_zero_q;   // post_left_q == 0
  logic                  post_zero_d;

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_sink_mem_pack: W must be 32 or 64");
  end

  // ---- capture decision ----------------------------------------------------------------
  assign mode_post   = (cfg_mode_i == MODE_POST);
  assign post_done   = mode_post && triggered_q && post_zero_q;
  assign capturing   = capture_q && cfg_en_i && !post_done && !halt_i;
  assign in_ready_o  = !capturing || (buf_room_i && desc_room_i);
  assign take        = in_valid_i && in_ready_o;
  assign store       = take && capturing && !in_marker_i;
  assign marker_take = take && in_marker_i;
  assign end_ev      = capture_q && (!capturing || marker_take);

  // ---- accept pointer ------------------------------------------------------------------
  // The mask keeps the pointer inside the ring; a carry out of the mask is the wrap.
  assign acc_inc   = acc_q + OFS_W'(WB);
  assign acc_next  = acc_inc & mask_i;
  assign acc_wraps = (acc_inc & ~mask_i) != '0;
  assign odd       = (W == AXI_DATA_W) || acc_q[BEAT_LSB-1];

  always_comb begin
    acc_d         = acc_q;
    acc_wrapped_d = acc_wrapped_q;
    if (start_i) begin
      acc_d         = '0;
      acc_wrapped_d = 1'b0;
    end else if (store) begin
      acc_d         = acc_next;
      acc_wrapped_d = acc_wrapped_q || acc_wraps;
    end
  end

  // ---- beats and descriptors -----------------------------------------------------------
  // A stored word completes a beat (W 64, or the high half at W 32). At capture end a held
  // low half is written alone; after a bus error the partial burst is dropped.
  assign close_blk = store && odd && (acc_q[BLOCK_LSB-1:BEAT_LSB] == LAST_BEAT);
  assign close_end = end_ev && !halt_i && ((beats_q != '0) || lo_valid_q);
  assign beat_wr_o = (store && odd) || (close_end && lo_valid_q);

  if (W == AXI_DATA_W) begin : g_beat64
    assign beat_data_o = AXI_DATA_W'(in_data_i);
    logic unused_lo;
    assign unused_lo = ^lo_q;
  end else begin : g_beat32
    assign beat_data_o = store ? {HALF_W'(in_data_i), lo_q} : {HALF_W'(0), lo_q};
  end

  always_comb begin
    beats_d    = beats_q;
    lo_valid_d = lo_valid_q;
    if (start_i || end_ev || close_blk) begin
      beats_d    = '0;
      lo_valid_d = 1'b0;
    end else if (store) begin
      lo_valid_d = !odd;
      if (odd) begin
        beats_d = beats_q + NBEATS_W'(1);
      end
    end
  end

  assign desc_push_o = close_blk || close_end;

  // Every burst starts at a block boundary (capture starts at 0 and only the final burst is
  // short), so its offset is the block of the accept pointer.
  always_comb begin
    desc_o.ofs = acc_q & ~OFS_W'(BLOCK_BYTES - 1);
    if (close_blk) begin
      desc_o.end_ofs   = acc_next;
      desc_o.end_wraps = acc_wraps;
      desc_o.nbeats    = beats_q + NBEATS_W'(1);
      desc_o.half      = 1'b0;
    end else begin
      desc_o.end_ofs   = acc_q;
      desc_o.end_wraps = 1'b0;
      desc_o.nbeats    = beats_q + NBEATS_W'(lo_valid_q);
      desc_o.half      = lo_valid_q;
    end
  end

  // ---- capture state -------------------------------------------------------------------
  assign stop_ok = stop_i && capturing && !stop_pend_q && !marker_out_q;

  always_comb begin
    capture_d    = capture_q;
    ended_d      = ended_q;
    stop_pend_d  = stop_pend_q;
    marker_out_d = marker_out_q;
    if (start_i) begin
      capture_d   = 1'b1;
      ended_d     = 1'b0;
      stop_pend_d = 1'b0;
    end else if (end_ev) begin
      capture_d   = 1'b0;
      ended_d     = 1'b1;
      stop_pend_d = 1'b0;
    end else if (stop_ok) begin
      stop_pend_d = 1'b1;
    end
    if (stop_ok) begin
      marker_out_d = 1'b1;
    end else if (marker_take) begin
      marker_out_d = 1'b0;
    end
  end

  // ---- trigger record and post-trigger count -------------------------------------------
  // The record is the state after this cycle's store, as in the on-chip sink.
  assign trig_ev = trig_i && capturing && !triggered_q;

  always_comb begin
    triggered_d    = triggered_q;
    trig_ptr_d     = trig_ptr_q;
    trig_wrapped_d = trig_wrapped_q;
    trig_on_wrap_d = trig_on_wrap_q;
    if (start_i) begin
      triggered_d    = 1'b0;
      trig_ptr_d     = '0;
      trig_wrapped_d = 1'b0;
      trig_on_wrap_d = 1'b0;
    end else if (trig_ev) begin
      triggered_d    = 1'b1;
      trig_ptr_d     = store ? acc_next : acc_q;
      trig_wrapped_d = acc_wrapped_q || (store && acc_wraps);
      trig_on_wrap_d = store && acc_wraps;
    end
  end

  // The word stored in the trigger cycle precedes the trigger and is not counted.
  assign post_dec = triggered_q && store && !post_zero_q;

  always_comb begin
    post_left_d = post_left_q;
    post_zero_d = post_zero_q;
    if (trig_ev) begin
      post_left_d = cfg_post_count_i;
      post_zero_d = (cfg_post_count_i == '0);
    end else if (post_dec) begin
      post_left_d = post_left_q - REG_DATA_W'(1);
      post_zero_d = (post_left_q == REG_DATA_W'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_q          <= '0;
      acc_wrapped_q  <= 1'b0;
      beats_q        <= '0;
      lo_valid_q     <= 1'b0;
      capture_q      <= 1'b0;
      ended_q        <= 1'b0;
      stop_pend_q    <= 1'b0;
      marker_out_q   <= 1'b0;
      flush_req_q    <= 1'b0;
      triggered_q    <= 1'b0;
      trig_ptr_q     <= '0;
      trig_wrapped_q <= 1'b0;
      trig_on_wrap_q <= 1'b0;
      post_left_q    <= '0;
      post_zero_q    <= 1'b1;
    end else begin
      acc_q          <= acc_d;
      acc_wrapped_q  <= acc_wrapped_d;
      beats_q        <= beats_d;
      lo_valid_q     <= lo_valid_d;
      capture_q      <= capture_d;
      ended_q        <= ended_d;
      stop_pend_q    <= stop_pend_d;
      marker_out_q   <= marker_out_d;
      flush_req_q    <= stop_ok;
      triggered_q    <= triggered_d;
      trig_ptr_q     <= trig_ptr_d;
      trig_wrapped_q <= trig_wrapped_d;
      trig_on_wrap_q <= trig_on_wrap_d;
      post_left_q    <= post_left_d;
      post_zero_q    <= post_zero_d;
    end
  end

  // The low half is datapath: loaded by an even store, read only while lo_valid_q is set.
  always_ff @(posedge clk_i) begin
    if (store && !odd) begin
      lo_q <= HALF_W'(in_data_i);
    end
  end

  // ---- outputs -------------------------------------------------------------------------
  assign flush_req_o    = flush_req_q;
  assign capture_o      = capture_q;
  assign ended_o        = ended_q;
  assign open_o         = (beats_q != '0) || lo_valid_q;
  assign stop_pend_o    = stop_pend_q;
  assign marker_out_o   = marker_out_q;
  assign triggered_o    = triggered_q;
  assign trig_ptr_o     = trig_ptr_q;
  assign trig_wrapped_o = trig_wrapped_q;
  assign trig_on_wrap_o = trig_on_wrap_q;

endmodule
