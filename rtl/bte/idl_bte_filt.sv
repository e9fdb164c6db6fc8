// idl_bte_filt: decode-stage (E0) state of the bus trace encoder's address and AxPROT filter
//   (doc/filter.rst, Bus encoder: what is removed, Write data before its address, Mode
//   changes, overflow restarts and flushes).
// Function: keeps one pass bit per tracker entry and direction, set at a tracked AW or AR
//   handshake from the D-stage pass decision, and the write-data order (a FIFO of one pass
//   bit per AW waiting for its data burst, w_ahead, w_prog, w_lost). keep_o says per channel
//   whether this cycle's content is kept: AW, AR by their pass decision; B, R by the pass bit
//   of the tracker's owner entry (none: removed); W by the pass bit of its owner AW in the
//   write-data order (none: removed). ww_o is the data-ahead field of this cycle's AW
//   handshake. With the filter not in effect every channel is kept.
// Latency: keep_o and ww_o are combinational for the cycle at E0; the state is updated at
//   the gated edge that ends the cycle. In a cycle the AW handshake is taken before the W
//   beat. restart_i clears every pass bit before the cycle's own handshakes; load_i (the
//   enable's cycle) loads the order from the tracker's counts before them; clr_i clears all.
// Handshakes: none; one tap cycle per gated clock.
module idl_bte_filt
  import idl_pkg::*;
  import idl_bte_pkg::*;
#(
  parameter int unsigned MAX_OUTSTANDING = 16  // tracker entries per direction, 1 to 16
) (
  // clock and reset
  input  logic               clk_i,      // gated pipeline clock: an edge per decoded cycle
  input  logic               rst_ni,     // synchronous reset
  // control of the decoded cycle
  input  logic               in_eff_i,   // the filter is in effect
  input  logic               enabled_i,  // the cycle is decoded in an enabled mode (fresh)
  input  logic               clr_i,      // the current mode is BMODE_OFF: clear the state
  input  logic               load_i,     // the enable's cycle: load the write-data order
  input  logic               restart_i,  // the overflow restart's cycle: clear the pass bits
  // the tap cycle at E0 (before any filter)
  input  logic [NUM_CH-1:0]  valid_i,    // channel VALIDs
  input  logic [NUM_CH-1:0]  ready_i,    // channel READYs
  input  logic               wlast_i,    // WLAST
  input  logic               aw_pass_i,  // the AW payload passes (D-stage compare)
  input  logic               ar_pass_i,  // the AR payload passes
  idl_axi_evt_if.sink        evt,        // tracker events of the same tap cycle
  // results
  output logic [NUM_CH-1:0]  keep_o,     // channel content kept this cycle
  output logic [1:0]         ww_o,       // data-ahead field of this cycle's AW handshake
  output logic [1:0]         removed_o,  // {AR, AW} handshake removed by the filter
  output logic               lost_o      // pulse: the write-data order was lost this cycle
);

  localparam int unsigned N = MAX_OUTSTANDING;
  localparam int unsigned CNT_W = WORD_PTR_W + 1;  // 0 to WORD_DEPTH

  if ((N < 1) || (N > 16)) begin : g_param_check
    $error("idl_bte_filt: MAX_OUTSTANDING must be 1 to 16");
  end
  if ((1 << WORD_PTR_W) != WORD_DEPTH) begin : g_depth_check
    $error("idl_bte_filt: WORD_DEPTH must be 2^WORD_PTR_W");
  end

  // ---------------------------------------------------------------------------------------
  // State (gated clock)
  // ---------------------------------------------------------------------------------------
  logic [N-1:0]            rd_pass_q;  // pass bit of each read entry of the tracker
  logic [N-1:0]            wr_pass_q;  // pass bit of each write entry
  logic [WORD_DEPTH-1:0]   ord_q;      // pass bits of the AWs waiting for their data burst
  logic [WORD_PTR_W-1:0]   rptr_q;     // oldest waiting AW
  logic [WORD_PTR_W-1:0]   wptr_q;     // next free position
  logic [CNT_W-1:0]        cnt_q;      // AWs waiting
  logic [WAHEAD_W-1:0]     ahead_q;    // bursts ended with no AW waiting
  logic                    prog_q;     // a burst in progress had no AW waiting so far
  logic                    lost_q;     // the order was lost

  // ---------------------------------------------------------------------------------------
  // State as the cycle sees it before its handshakes (enable load, restart clear)
  // ---------------------------------------------------------------------------------------
  // At the enable the pass bits and the order's bits are all 0 (cleared while disabled), so
  // loading sets only the counts: the tracker's AWs waiting become waiting AWs with bit 0.
  logic [N-1:0]            rd_pass;
  logic [N-1:0]            wr_pass;
  logic [WORD_PTR_W-1:0]   rptr;
  logic [WORD_PTR_W-1:0]   wptr;
  logic [CNT_W-1:0]        cnt;
  logic [WAHEAD_W-1:0]     ahead;
  logic                    prog;
  logic                    lost;
  logic                    head_bit;   // pass bit of the oldest waiting AW

  assign rd_pass  = restart_i ? '0 : rd_pass_q;
  assign wr_pass  = restart_i ? '0 : wr_pass_q;
  assign rptr     = load_i ? '0 : rptr_q;
  assign wptr     = load_i ? WORD_PTR_W'(evt.wr_aw_wait) : wptr_q;
  assign cnt      = load_i ? CNT_W'(evt.wr_aw_wait) : cnt_q;
  assign ahead    = load_i ? WAHEAD_W'(evt.wr_w_ahead) : ahead_q;
  assign prog     = load_i ? evt.wr_w_prog : prog_q;
  assign lost     = load_i ? 1'b0 : lost_q;
  assign head_bit = !restart_i && ord_q[rptr];

  // ---------------------------------------------------------------------------------------
  // AW handshake, then the W beat
  // ---------------------------------------------------------------------------------------
  logic aw_hs;
  logic ar_hs;
  logic w_v;
  logic w_hs;
  logic aw_take_ahead;  // the AW's whole burst came before it
  logic aw_push;        // the AW waits for its burst
  logic push_bit;       // its pass bit
  logic push_lost;      // the push finds the FIFO full
  logic [CNT_W-1:0] cnt_aw;  // AWs waiting after the AW
  logic w_owner;        // the W beat has an owner AW
  logic w_bit;          // its owner's pass bit
  logic w_pop;          // the beat ends its owner's burst
  logic w_end_ahead;    // a burst ends with no AW waiting
  logic ahead_lost;     // ... while w_ahead is at its maximum
  logic [WAHEAD_W-1:0] ahead_aw;  // w_ahead after the AW

  assign aw_hs = enabled_i && valid_i[CH_AW] && ready_i[CH_AW];
  assign ar_hs = enabled_i && valid_i[CH_AR] && ready_i[CH_AR];
  assign w_v   = enabled_i && valid_i[CH_W];
  assign w_hs  = w_v && ready_i[CH_W];

  assign aw_take_ahead = aw_hs && !lost && (ahead != '0);
  assign push_bit      = aw_pass_i && evt.wr_start_tracked;
  assign push_lost     = aw_hs && !lost && (ahead == '0) && (cnt == CNT_W'(WORD_DEPTH));
  assign aw_push       = aw_hs && !lost && (ahead == '0) && !push_lost;
  assign cnt_aw        = cnt + CNT_W'(aw_push);

  assign w_owner     = (cnt_aw != '0);
  assign w_bit       = (cnt == '0) ? push_bit : head_bit;
  // while the order is lost nothing is pushed or popped (it clears at the next enable)
  assign w_pop       = w_hs && wlast_i && w_owner && !lost;
  assign w_end_ahead = w_hs && wlast_i && !w_owner && !lost;
  assign ahead_aw    = ahead - WAHEAD_W'(aw_take_ahead);
  assign ahead_lost  = w_end_ahead && (ahead_aw == '1);

  always_comb begin
    if (!aw_hs) begin
      ww_o = WW_NONE;
    end else if (lost || push_lost) begin
      ww_o = WW_LOST;
    end else if (ahead != '0) begin
      ww_o = WW_ALL;
    end else begin
      ww_o = prog ? WW_PART : WW_NONE;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Kept channels
  // ---------------------------------------------------------------------------------------
  logic b_pass;  // the B's owner entry passed
  logic r_pass;  // the R beat's owner entry passed

  // The entry vectors of idl_axi_evt_if are TRK_ENT_MAX wide; bits from N on are always 0.
  logic unused_ent;
  assign unused_ent = ^{evt.rd_own, evt.wr_own, evt.rd_start_idx, evt.wr_start_idx};

  assign b_pass = |(evt.wr_own[N-1:0] & wr_pass);
  assign r_pass = |(evt.rd_own[N-1:0] & rd_pass);

  always_comb begin
    keep_o = '1;
    if (in_eff_i) begin
      keep_o[CH_AW] = aw_pass_i;
      keep_o[CH_AR] = ar_pass_i;
      keep_o[CH_B]  = b_pass;
      keep_o[CH_R]  = r_pass;
      keep_o[CH_W]  = w_owner && w_bit && !lost && !push_lost;
    end
  end

  assign removed_o = in_eff_i ? {ar_hs && !ar_pass_i, aw_hs && !aw_pass_i} : 2'b00;
  assign lost_o    = in_eff_i && (push_lost || ahead_lost);

  // ---------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------
  // pass bits of the tracker's entries: written at every tracked start, so a freed entry's
  // bit is never read before its next start writes it
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      rd_pass_q <= '0;
      wr_pass_q <= '0;
    end else begin
      rd_pass_q <= rd_pass;
      wr_pass_q <= wr_pass;
      for (int unsigned i = 0; i < N; i++) begin
        if (evt.rd_start_valid && evt.rd_start_tracked && evt.rd_start_idx[i]) begin
          rd_pass_q[i] <= enabled_i && ar_pass_i;
        end
        if (evt.wr_start_valid && evt.wr_start_tracked && evt.wr_start_idx[i]) begin
          wr_pass_q[i] <= enabled_i && aw_pass_i;
        end
      end
    end
  end

  // the order's pass bits: cleared by a restart, written by a push
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      ord_q <= '0;
    end else begin
      if (restart_i) begin
        ord_q <= '0;
      end
      if (aw_push) begin
        ord_q[wptr] <= push_bit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      rptr_q  <= '0;
      wptr_q  <= '0;
      cnt_q   <= '0;
      ahead_q <= '0;
      prog_q  <= 1'b0;
      lost_q  <= 1'b0;
    end else begin
      rptr_q  <= rptr + WORD_PTR_W'(w_pop);
      wptr_q  <= wptr + WORD_PTR_W'(aw_push);
      cnt_q   <= cnt_aw - CNT_W'(w_pop);
      lost_q  <= lost || push_lost || ahead_lost;
      ahead_q <= ahead_aw + WAHEAD_W'(w_end_ahead && !ahead_lost);
      if (w_end_ahead) begin
        prog_q <= 1'b0;
      end else if (w_hs && !w_owner) begin
        prog_q <= 1'b1;
      end else if (aw_push) begin
        prog_q <= 1'b0;
      end else begin
        prog_q <= prog;
      end
    end
  end

endmodule
