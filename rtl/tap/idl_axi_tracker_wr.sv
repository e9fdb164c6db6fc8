// idl_axi_tracker_wr: write table of the outstanding tracker (doc/axi_tracker.rst).
// Function: an AW handshake allocates the lowest free entry when the write is tracked (a free
//   entry and no untracked write without an ID record), with the number of older untracked
//   writes of its ID as skip count; a B goes to the oldest entry of its ID: with skip zero it
//   frees the entry and emits the done event, else it completes an older untracked write
//   and lowers the skip counts of the ID. W data bursts belong to the AWs in AW order: a
//   burst whose AW waits writes its byte count (strobe bits set) into that AW's entry, found
//   by sequence number; a burst that ends before its AW is held in a W_EARLY-deep FIFO, and
//   past that bound counted, until its AW takes it (a past-bound burst gives 0 bytes). A B
//   with no entry belongs to an untracked write when one is counted for its ID (or without
//   an ID record), else it is an orphan, unless the pre-enable classification takes it. A B
//   whose tracked entry still waits for its data burst is an early write response. For the
//   bus encoder's filter: the entry of a tracked start, the owner entry of every B with BVALID
//   high, and the waiting-AW, ahead and in-progress counts before the cycle's handshakes.
// Latency: three register stages (compare, update, event), TRK_LAT = 3 cycles from the
//   handshake at the inputs to every output.
// Handshakes: none; one AW, one W and one B handshake per cycle at most, each taken in its
//   cycle.
module idl_axi_tracker_wr
  import idl_pkg::*;
  import idl_axi_tracker_pkg::*;
#(
  parameter int unsigned MAX_OUTSTANDING = 16,  // entries, 1..16
  parameter int unsigned W_EARLY         = 4    // early data bursts held, 1..16
) (
  // clock and reset
  input  logic                   clk_i,            // system clock
  input  logic                   rst_ni,           // synchronous reset
  input  logic                   clr_i,            // tracking disabled: clear the table
  // capture output: AW, W and B handshakes
  input  logic                   aw_hs_i,          // AW handshake
  input  axi_txn_t               aw_txn_i,         // AW payload
  input  logic                   w_hs_i,           // W handshake
  input  logic [AXI_STRB_W-1:0]  w_strb_i,         // WSTRB
  input  logic                   w_last_i,         // WLAST
  input  logic                   b_hs_i,           // B handshake
  input  logic                   b_valid_i,        // BVALID (tracking enabled)
  input  logic [AXI_ID_W-1:0]    b_id_i,           // BID
  input  logic [AXI_RESP_W-1:0]  b_resp_i,         // BRESP
  // pre-enable classification, aligned with stage 1 (idl_axi_tracker_pre)
  input  logic                   pre_id_i,         // the B's ID had no AW since the enable
  input  logic                   pre_win_i,        // the B came inside the settle window
  // time base of the update stage
  input  logic [TXN_LAT_W-1:0]   time_i,           // cycle counter
  input  logic                   time_max_i,       // cycle counter at its maximum
  // events, registered
  output logic                   start_valid_o,    // AW handshake
  output axi_txn_t               start_txn_o,      // its payload
  output logic                   start_tracked_o,  // an entry was allocated
  output logic                   done_valid_o,     // B handshake of a tracked write
  output axi_txn_t               done_txn_o,       // payload recorded at its start
  output logic [TXN_BYTES_W-1:0] done_bytes_o,     // strobe bits set over the burst
  output logic [AXI_RESP_W-1:0]  done_resp_o,      // BRESP
  output logic [TXN_LAT_W-1:0]   done_lat_o,       // latency, saturating
  output logic                   done_early_o,     // with done_valid_o: B before the WLAST
  output logic                   orphan_o,         // B with no entry
  output logic                   preen_o,          // B of a write opened before the enable
  output logic [TXN_OCC_W-1:0]   occ_o,            // tracked writes outstanding
  output logic                   burst_open_o,     // a write data burst is partly delivered
  output logic [TRK_ENT_MAX-1:0] start_idx_o,      // entry of a tracked start, one-hot
  output logic [TRK_ENT_MAX-1:0] own_o,            // entry of this cycle's B, or zero
  output logic [TRK_CNT_W-1:0]   aw_wait_o,        // AWs waiting for their burst, before
  output logic [TRK_CNT_W-1:0]   w_ahead_o,        // bursts held ahead of their AW, before
  output logic                   w_prog_o          // a burst in progress, no AW waiting, before
);

  localparam int unsigned N = MAX_OUTSTANDING;
  localparam int unsigned IW = (N > 1) ? $clog2(N) : 1;  // entry index width
  localparam int unsigned RF_DEPTH = 1 << IW;  // payload words
  localparam int unsigned TXN_W = $bits(axi_txn_t);
  localparam int unsigned UT_N = (N < UT_MIN) ? UT_MIN : N;  // untracked IDs counted
  localparam int unsigned EW = (W_EARLY > 1) ? $clog2(W_EARLY) : 1;  // FIFO pointer width
  localparam int unsigned ECW = $clog2(W_EARLY + 1);  // FIFO count width

  if ((N < 1) || (N > 16)) begin : g_param_check_n
    $error("idl_axi_tracker_wr: MAX_OUTSTANDING must be 1 to 16");
  end
  if ((W_EARLY < 1) || (W_EARLY > 16)) begin : g_param_check_early
    $error("idl_axi_tracker_wr: W_EARLY must be 1 to 16");
  end

  // ---------------------------------------------------------------------------------------
  // Table, data-burst accounting and pipeline registers
  // ---------------------------------------------------------------------------------------
  logic [N-1:0]                  valid_q;    // entry holds an outstanding write
  logic [N-1:0]                  pend_q;     // entry waits for its data burst
  logic [N-1:0][AXI_ID_W-1:0]    id_q;       // AWID
  logic [N-1:0][SEQ_W-1:0]       seq_q;      // AW sequence number (while pend_q)
  logic [N-1:0][TXN_BYTES_W-1:0] bytes_q;    // bytes of its data burst
  logic [N-1:0][TXN_LAT_W-1:0]   tstart_q;   // time base at allocation
  logic [N-1:0][WRAPS_W-1:0]     wraps_q;    // time-base wraps since allocation
  logic [N-1:0][UNTRK_W-1:0]     skip_q;     // untracked writes of the ID older than entry
  logic [TXN_OCC_W-1:0]          occ_q;      // valid entries
  logic [SEQ_W-1:0]              awseq_q;    // sequence number of the next AW
  logic [SEQ_W-1:0]              wseq_q;     // sequence number of the burst in progress
  logic [AWWAIT_W-1:0]           awwait_q;   // AWs whose data burst has not ended
  logic [TXN_BYTES_W-1:0]        wacc_q;     // bytes of the burst in progress so far
  logic                          wopen_q;    // a burst is in progress
  logic [W_EARLY-1:0][TXN_BYTES_W-1:0] efifo_q;  // early bursts' byte counts
  logic [EW-1:0]                 erd_q;      // FIFO read pointer
  logic [EW-1:0]                 ewr_q;      // FIFO write pointer
  logic [ECW-1:0]                ecnt_q;     // FIFO count
  logic [LOST_W-1:0]             lost_q;     // early bursts past the bound

  logic                   s1_aw_q;      // stage 1: AW handshake
  axi_txn_t               s1_aw_txn_q;  // stage 1: AW payload
  logic                   s1_w_q;       // stage 1: W handshake
  logic [BEAT_BYTES_W-1:0] s1_wbytes_q; // stage 1: strobe bits set
  logic                   s1_wlast_q;   // stage 1: WLAST
  logic                   s1_b_q;       // stage 1: B handshake
  logic [N-1:0]           s1_sel_q;     // stage 1: entry of the B, one-hot or zero
  logic [N-1:0]           s1_m_q;       // stage 1: every entry of the B's ID
  logic [N-1:0]           s1_own_q;     // stage 1: entry of a B with BVALID, as if taken
  logic [AXI_ID_W-1:0]    s1_bid_q;     // stage 1: BID
  logic [AXI_RESP_W-1:0]  s1_bresp_q;   // stage 1: BRESP

  // ---------------------------------------------------------------------------------------
  // Update-stage decisions on entries (also used by the compare stage's forwarding)
  // ---------------------------------------------------------------------------------------
  logic [N-1:0] free_vec;   // free entries, before this cycle's frees
  logic [N-1:0] alloc_oh;   // lowest free entry, one-hot or zero
  logic         tracked;    // an AW of this cycle gets an entry
  logic         alloc_now;  // an entry is allocated at this edge
  logic         b_hit;      // the B has an entry
  logic         b_skip;     // that entry's skip count is nonzero
  logic         b_untrk;    // the B belongs to an untracked write
  logic         ut_rsp_hit; // the B's ID has untracked writes counted
  logic         ut_ovf;     // untracked writes without an ID record are outstanding
  logic [UNTRK_W-1:0] ut_start_cnt;  // untracked writes of the AW's ID, older than it
  logic [UNTRK_W-1:0] sel_skip;      // skip count of the B's entry
  /* verilator lint_off UNUSEDSIGNAL */  // a B is a single beat: no untracked burst opens
  logic         ut_open;    // an untracked write response is partly delivered (never)
  /* verilator lint_on UNUSEDSIGNAL */
  logic         b_orphan;   // the B is an orphan
  logic         b_nomatch;  // the B matches no entry, no untracked count
  logic         b_pre;      // the B is a pre-enable response
  logic         b_early;    // the B completes a write whose data burst has not ended
  logic         done_now;   // the B of a tracked write
  logic [N-1:0] free_oh;    // entry freed at this edge, one-hot or zero

  assign free_vec  = ~valid_q;
  assign alloc_oh  = free_vec & (~free_vec + N'(1));
  assign tracked   = (|free_vec) && !ut_ovf;
  assign alloc_now = s1_aw_q && tracked;
  assign b_hit     = |s1_sel_q;
  assign b_skip    = (sel_skip != '0);
  // A B whose ID had no AW since the enable can belong to no entry and no untracked write
  // of the enable, so it is never taken for one counted without an ID record either.
  assign b_untrk   = s1_b_q && !pre_id_i &&
                     ((b_hit && b_skip) || (!b_hit && (ut_rsp_hit || ut_ovf)));
  assign b_nomatch = s1_b_q && !b_hit && !ut_rsp_hit && !ut_ovf;
  assign b_pre     = s1_b_q && (pre_id_i || (pre_win_i && b_nomatch));
  assign b_orphan  = b_nomatch && !b_pre;
  assign done_now  = s1_b_q && b_hit && !b_skip;
  // pend_q is the state before this cycle's WLAST: a WLAST in the B's own cycle is not before
  // it (AXI4 raises BVALID only after the WLAST handshake).
  assign b_early   = done_now && ((s1_sel_q & pend_q) != '0);
  assign free_oh   = done_now ? s1_sel_q : '0;

  // ---------------------------------------------------------------------------------------
  // Stage 1: parallel ID compare, age select, forwarding; strobe count
  // ---------------------------------------------------------------------------------------
  logic [N-1:0] m_tab;     // valid entries of the B's ID, minus the one freed now
  logic [N-1:0] sel_tab;   // oldest of them
  logic         fwd;       // the entry allocated now has the B's ID
  logic [N-1:0] s1_sel_d;  // entry of the B

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      m_tab[i] = valid_q[i] && (id_q[i] == b_id_i) && !free_oh[i];
    end
  end

  assign fwd = alloc_now && (s1_aw_txn_q.id == b_id_i);

  idl_axi_tracker_age #(
    .N(N)
  ) u_age (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .alloc_i   (alloc_now),
    .alloc_oh_i(alloc_oh),
    .valid_i   (valid_q),
    .match_i   (m_tab),
    .sel_o     (sel_tab)
  );

  assign s1_sel_d = (|m_tab) ? sel_tab : (fwd ? alloc_oh : '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_aw_q  <= 1'b0;
      s1_w_q   <= 1'b0;
      s1_b_q   <= 1'b0;
      s1_sel_q <= '0;
      s1_m_q   <= '0;
      s1_own_q <= '0;
    end else begin
      s1_aw_q  <= aw_hs_i;
      s1_w_q   <= w_hs_i;
      s1_b_q   <= b_hs_i;
      s1_sel_q <= b_hs_i ? s1_sel_d : '0;
      s1_m_q   <= b_hs_i ? (m_tab | (fwd ? alloc_oh : '0)) : '0;
      s1_own_q <= b_valid_i ? s1_sel_d : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_hs_i) begin
      s1_aw_txn_q <= aw_txn_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_hs_i) begin
      s1_wbytes_q <= strb_count(w_strb_i);
      s1_wlast_q  <= w_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_hs_i) begin
      s1_bid_q   <= b_id_i;
      s1_bresp_q <= b_resp_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: data bursts against AWs
  // ---------------------------------------------------------------------------------------
  logic [TXN_BYTES_W-1:0] burst_bytes;  // bytes of the burst in progress with this beat
  logic                   wlast_now;    // a burst ends now
  logic                   early_any;    // early bursts are held (FIFO or past the bound)
  logic                   aw_early;     // the AW takes the oldest early burst
  logic                   aw_same;      // the AW's own burst ends in this cycle
  logic                   aw_wait;      // the AW waits for its burst
  logic                   wl_to_aw;     // the burst goes to a waiting AW
  logic                   wl_early;     // the burst ended before its AW
  logic                   pop_fifo;     // the AW takes the FIFO head
  logic                   pop_lost;     // the AW takes a past-bound burst
  logic                   push_fifo;    // the burst enters the FIFO
  logic                   push_lost;    // the burst is past the bound
  logic [N-1:0]           wait_hit;     // entry waiting for this burst, one-hot or zero

  assign burst_bytes = bytes_add(wacc_q, s1_wbytes_q);
  assign wlast_now   = s1_w_q && s1_wlast_q;
  assign early_any   = (ecnt_q != '0) || (lost_q != '0);
  assign aw_early    = s1_aw_q && early_any;
  assign aw_same     = s1_aw_q && !early_any && (awwait_q == '0) && wlast_now;
  assign aw_wait     = s1_aw_q && !aw_early && !aw_same;
  assign wl_to_aw    = wlast_now && (awwait_q != '0);
  assign wl_early    = wlast_now && (awwait_q == '0) && !aw_same;
  assign pop_fifo    = aw_early && (ecnt_q != '0);
  assign pop_lost    = aw_early && (ecnt_q == '0);
  // A burst enters the FIFO only while none is past the bound, so every held burst is
  // older than every past-bound one and the AWs take them in order.
  assign push_fifo   = wl_early && (lost_q == '0) && ((ecnt_q < ECW'(W_EARLY)) || pop_fifo);
  assign push_lost   = wl_early && !push_fifo;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      wait_hit[i] = valid_q[i] && pend_q[i] && (seq_q[i] == wseq_q);
    end
  end

  // bytes of a new entry
  logic [TXN_BYTES_W-1:0] new_bytes;

  always_comb begin
    if (pop_fifo) begin
      new_bytes = efifo_q[erd_q];
    end else if (aw_same) begin
      new_bytes = burst_bytes;
    end else begin
      new_bytes = '0;  // waits for its burst, or takes a past-bound burst
    end
  end

  // FIFO pointer increment with wrap at W_EARLY
  function automatic logic [EW-1:0] eptr_inc(input logic [EW-1:0] p);
    return (p == EW'(W_EARLY - 1)) ? '0 : p + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      awseq_q  <= '0;
      wseq_q   <= '0;
      awwait_q <= '0;
      wacc_q   <= '0;
      wopen_q  <= 1'b0;
      erd_q    <= '0;
      ewr_q    <= '0;
      ecnt_q   <= '0;
      lost_q   <= '0;
    end else begin
      awseq_q  <= awseq_q + SEQ_W'(s1_aw_q);
      wseq_q   <= wseq_q + SEQ_W'(wlast_now);
      awwait_q <= awwait_q + AWWAIT_W'(aw_wait && (awwait_q != '1)) - AWWAIT_W'(wl_to_aw);
      if (s1_w_q) begin
        wacc_q  <= s1_wlast_q ? '0 : burst_bytes;
        wopen_q <= !s1_wlast_q;
      end
      if (pop_fifo) begin
        erd_q <= eptr_inc(erd_q);
      end
      if (push_fifo) begin
        ewr_q <= eptr_inc(ewr_q);
      end
      ecnt_q <= ecnt_q + ECW'(push_fifo) - ECW'(pop_fifo);
      lost_q <= lost_q + LOST_W'(push_lost && (lost_q != '1)) - LOST_W'(pop_lost);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_fifo) begin
      efifo_q[ewr_q] <= burst_bytes;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: entries
  // ---------------------------------------------------------------------------------------
  logic [TXN_BYTES_W-1:0] sel_bytes;   // the B's entry fields (one-hot multiplexer)
  logic [TXN_LAT_W-1:0]   sel_tstart;
  logic [WRAPS_W-1:0]     sel_wraps;
  logic [IW-1:0]          sel_idx;
  logic [IW-1:0]          alloc_idx;
  logic [WRAPS_W-1:0]     new_wraps;

  always_comb begin
    sel_bytes  = '0;
    sel_tstart = '0;
    sel_wraps  = '0;
    sel_skip   = '0;
    sel_idx    = '0;
    alloc_idx  = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (s1_sel_q[i]) begin
        sel_skip   = sel_skip | skip_q[i];
        sel_bytes  = sel_bytes | bytes_q[i];
        sel_tstart = sel_tstart | tstart_q[i];
        sel_wraps  = sel_wraps | wraps_q[i];
        sel_idx    = sel_idx | IW'(i);
      end
      if (alloc_oh[i]) begin
        alloc_idx = alloc_idx | IW'(i);
      end
    end
  end

  assign new_wraps = time_max_i ? WRAPS_W'(1) : '0;

  // control: valid and data-pending flags
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      valid_q <= '0;
      pend_q  <= '0;
    end else begin
      valid_q <= (valid_q | (alloc_now ? alloc_oh : '0)) & ~free_oh;
      for (int unsigned i = 0; i < N; i++) begin
        if (alloc_now && alloc_oh[i]) begin
          pend_q[i] <= aw_wait;
        end else if ((wl_to_aw && wait_hit[i]) || free_oh[i]) begin
          pend_q[i] <= 1'b0;
        end
      end
    end
  end

  // datapath: entry fields
  for (genvar i = 0; i < N; i++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (alloc_now && alloc_oh[i]) begin
        id_q[i]     <= s1_aw_txn_q.id;
        seq_q[i]    <= awseq_q;
        tstart_q[i] <= time_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_now && alloc_oh[i]) begin
        bytes_q[i] <= new_bytes;
      end else if (wl_to_aw && wait_hit[i]) begin
        bytes_q[i] <= burst_bytes;
      end
    end

    // an untracked write of the ID older than this entry completes
    always_ff @(posedge clk_i) begin
      if (alloc_now && alloc_oh[i]) begin
        skip_q[i] <= ut_start_cnt;
      end else if (b_untrk && b_hit && s1_m_q[i] && (skip_q[i] != '0)) begin
        skip_q[i] <= skip_q[i] - 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_now && alloc_oh[i]) begin
        wraps_q[i] <= new_wraps;
      end else if (valid_q[i] && time_max_i && (wraps_q[i] != WRAPS_W'(2))) begin
        wraps_q[i] <= wraps_q[i] + 1'b1;
      end
    end
  end

  // untracked writes per ID
  idl_axi_tracker_ut #(
    .UT_N(UT_N)
  ) u_ut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clr_i      (clr_i),
    .start_id_i (s1_aw_txn_q.id),
    .untrk_i    (s1_aw_q && !tracked),
    .start_cnt_o(ut_start_cnt),
    .rsp_id_i   (s1_bid_q),
    .rsp_hit_o  (ut_rsp_hit),
    .beat_i     (b_untrk),
    .done_i     (b_untrk),
    .ovf_o      (ut_ovf),
    .open_o     (ut_open)
  );

  // control: occupancy
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      occ_q <= '0;
    end else begin
      occ_q <= occ_q + TXN_OCC_W'(alloc_now) - TXN_OCC_W'(done_now);
    end
  end

  // Owner of a B with BVALID high: the selected entry when its skip count is 0, as for the
  // handshake (doc/filter.rst, Pipeline and tracker additions). A B whose ID had no AW since
  // the enable has no entry, so the pre-enable rule adds nothing here.
  logic [UNTRK_W-1:0] own_skip;  // skip count of the owner candidate
  logic [N-1:0]       own_d;

  always_comb begin
    own_skip = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (s1_own_q[i]) begin
        own_skip = own_skip | skip_q[i];
      end
    end
  end

  assign own_d = (own_skip == '0) ? s1_own_q : '0;

  // Write-data order before this cycle's handshakes (the stage-2 registers before its
  // update), for the encoder's filter at an enable.
  logic [TRK_CNT_W:0]   ahead_sum;  // FIFO and past-bound bursts, with carry
  logic [TRK_CNT_W-1:0] ahead_sat;

  assign ahead_sum = (TRK_CNT_W + 1)'(ecnt_q) + (TRK_CNT_W + 1)'(lost_q);
  assign ahead_sat = ahead_sum[TRK_CNT_W] ? '1 : ahead_sum[TRK_CNT_W-1:0];

  // ---------------------------------------------------------------------------------------
  // Stage 2 registers: start, done and orphan of the handshakes of the last cycle
  // ---------------------------------------------------------------------------------------
  logic                   s2_start_q;    // start event
  logic [N-1:0]           s2_sidx_q;     // entry of a tracked start
  logic [N-1:0]           s2_own_q;      // owner of the B
  logic [TRK_CNT_W-1:0]   s2_aw_wait_q;  // write-data order before the handshakes
  logic [TRK_CNT_W-1:0]   s2_w_ahead_q;
  logic                   s2_w_prog_q;
  axi_txn_t               s2_start_txn_q;
  logic                   s2_tracked_q;
  logic                   s2_done_q;     // done event
  logic [IW-1:0]          s2_idx_q;      // its entry (payload read address)
  logic [TXN_BYTES_W-1:0] s2_bytes_q;
  logic [AXI_RESP_W-1:0]  s2_resp_q;
  logic [TXN_LAT_W-1:0]   s2_tstart_q;
  logic [WRAPS_W-1:0]     s2_wraps_q;
  logic [TXN_LAT_W-1:0]   s2_now_q;
  logic                   s2_orphan_q;   // orphan event
  logic                   s2_pre_q;      // pre-enable event
  logic                   s2_early_q;    // the done event is an early write response

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_start_q  <= 1'b0;
      s2_done_q   <= 1'b0;
      s2_orphan_q <= 1'b0;
      s2_pre_q    <= 1'b0;
      s2_early_q  <= 1'b0;
      s2_own_q    <= '0;
      s2_aw_wait_q <= '0;
      s2_w_ahead_q <= '0;
      s2_w_prog_q  <= 1'b0;
    end else begin
      s2_start_q  <= s1_aw_q;
      s2_done_q   <= done_now;
      s2_orphan_q <= b_orphan;
      s2_pre_q    <= b_pre;
      s2_early_q  <= b_early;
      s2_own_q    <= own_d;
      s2_aw_wait_q <= TRK_CNT_W'(awwait_q);
      s2_w_ahead_q <= ahead_sat;
      s2_w_prog_q  <= wopen_q && (awwait_q == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_aw_q) begin
      s2_start_txn_q <= s1_aw_txn_q;
      s2_tracked_q   <= tracked;
      s2_sidx_q      <= tracked ? alloc_oh : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_now) begin
      s2_idx_q    <= sel_idx;
      s2_bytes_q  <= sel_bytes;
      s2_resp_q   <= s1_bresp_q;
      s2_tstart_q <= sel_tstart;
      s2_wraps_q  <= sel_wraps;
      s2_now_q    <= time_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: latency, payload read, levels; output registers
  // ---------------------------------------------------------------------------------------
  logic [TXN_W-1:0] rf_rdata;  // payload of the done event's entry

  idl_rf_1r1w #(
    .W    (TXN_W),
    .DEPTH(RF_DEPTH)
  ) u_payload (
    .wr_clk_i (clk_i),
    .wr_en_i  (alloc_now),
    .wr_addr_i(alloc_idx),
    .wr_data_i(s1_aw_txn_q),
    .rd_clk_i (clk_i),
    .rd_en_i  (s2_done_q),
    .rd_addr_i(s2_idx_q),
    .rd_data_o(rf_rdata)
  );

  logic out_start_q;
  logic out_done_q;
  logic out_orphan_q;
  logic out_pre_q;
  logic out_early_q;
  logic out_open_q;
  logic [N-1:0] out_own_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_start_q  <= 1'b0;
      out_done_q   <= 1'b0;
      out_orphan_q <= 1'b0;
      out_pre_q    <= 1'b0;
      out_early_q  <= 1'b0;
      out_open_q   <= 1'b0;
      out_own_q    <= '0;
      aw_wait_o    <= '0;
      w_ahead_o    <= '0;
      w_prog_o     <= 1'b0;
      occ_o        <= '0;
    end else begin
      out_start_q  <= s2_start_q;
      out_done_q   <= s2_done_q;
      out_orphan_q <= s2_orphan_q;
      out_pre_q    <= s2_pre_q;
      out_early_q  <= s2_early_q;
      out_open_q   <= wopen_q;
      out_own_q    <= s2_own_q;
      aw_wait_o    <= s2_aw_wait_q;
      w_ahead_o    <= s2_w_ahead_q;
      w_prog_o     <= s2_w_prog_q;
      occ_o        <= occ_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_start_q) begin
      start_txn_o     <= s2_start_txn_q;
      start_tracked_o <= s2_tracked_q;
      start_idx_o     <= TRK_ENT_MAX'(s2_sidx_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_done_q) begin
      done_bytes_o <= s2_bytes_q;
      done_resp_o  <= s2_resp_q;
      done_lat_o   <= lat_calc(s2_now_q, s2_tstart_q, s2_wraps_q);
    end
  end

  assign start_valid_o = out_start_q;
  assign done_valid_o  = out_done_q;
  assign done_txn_o    = axi_txn_t'(rf_rdata);
  assign orphan_o      = out_orphan_q;
  assign preen_o       = out_pre_q;
  assign done_early_o  = out_early_q;
  assign burst_open_o  = out_open_q;
  assign own_o         = TRK_ENT_MAX'(out_own_q);

endmodule
