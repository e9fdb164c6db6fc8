// idl_axi_tracker_rd: read table of the outstanding tracker (doc/axi_tracker.rst).
// Function: an AR handshake allocates the lowest free entry when the read is tracked (a free
//   entry and no untracked read without an ID record); the entry's skip count is the number
//   of untracked reads of its ID outstanding before it. Each R beat goes to the oldest entry
//   of its ID: with skip zero it adds its bytes (first beat S - a, later beats S, FIXED
//   S - a) and folds its response, and the last beat frees the entry and emits the done
//   event; with skip nonzero the beat belongs to an older untracked read, whose last beat
//   lowers the skip counts of the ID. A beat with no entry belongs to an untracked read when
//   one is counted for its ID (or without an ID record), else it is an orphan, unless the
//   pre-enable classification takes it (its ID had no AR since the enable, or an orphan
//   inside the settle window): a pre-enable response changes no state. For the bus encoder's
//   filter: the entry a tracked start allocates, and the owner entry of every beat with RVALID
//   high (the entry the beat would update if it were taken now; 0 for none or skip nonzero).
// Latency: three register stages, compare (ID CAM and age select, with forwarding of this
//   cycle's allocation and free), update, event: every output is TRK_LAT = 3 cycles after
//   the handshake at the inputs.
// Handshakes: none; one AR and one R handshake per cycle at most, each taken in its cycle.
module idl_axi_tracker_rd
  import idl_pkg::*;
  import idl_axi_tracker_pkg::*;
#(
  parameter int unsigned MAX_OUTSTANDING = 16  // entries, 1..16
) (
  // clock and reset
  input  logic                   clk_i,            // system clock
  input  logic                   rst_ni,           // synchronous reset
  input  logic                   clr_i,            // tracking disabled: clear the table
  // capture output: AR and R handshakes
  input  logic                   ar_hs_i,          // AR handshake
  input  axi_txn_t               ar_txn_i,         // AR payload
  input  logic                   r_hs_i,           // R handshake
  input  logic                   r_valid_i,        // RVALID (tracking enabled)
  input  logic [AXI_ID_W-1:0]    r_id_i,           // RID
  input  logic [AXI_RESP_W-1:0]  r_resp_i,         // RRESP
  input  logic                   r_last_i,         // RLAST
  // pre-enable classification, aligned with stage 1 (idl_axi_tracker_pre)
  input  logic                   pre_id_i,         // the beat's ID had no AR since the enable
  input  logic                   pre_win_i,        // the beat came inside the settle window
  // time base of the update stage
  input  logic [TXN_LAT_W-1:0]   time_i,           // cycle counter
  input  logic                   time_max_i,       // cycle counter at its maximum
  // events, registered
  output logic                   start_valid_o,    // AR handshake
  output axi_txn_t               start_txn_o,      // its payload
  output logic                   start_tracked_o,  // an entry was allocated
  output logic                   done_valid_o,     // last R beat of a tracked read
  output axi_txn_t               done_txn_o,       // payload recorded at its start
  output logic [TXN_BYTES_W-1:0] done_bytes_o,     // bytes read
  output logic [AXI_RESP_W-1:0]  done_resp_o,      // burst response
  output logic [TXN_LAT_W-1:0]   done_lat_o,       // latency, saturating
  output logic                   orphan_o,         // R beat with no entry
  output logic                   preen_o,          // R beat of a read opened before the enable
  output logic [TXN_OCC_W-1:0]   occ_o,            // tracked reads outstanding
  output logic                   burst_open_o,     // a read burst is partly delivered
  output logic [TRK_ENT_MAX-1:0] start_idx_o,      // entry of a tracked start, one-hot
  output logic [TRK_ENT_MAX-1:0] own_o             // entry of this cycle's R beat, or zero
);

  localparam int unsigned N = MAX_OUTSTANDING;
  localparam int unsigned IW = (N > 1) ? $clog2(N) : 1;  // entry index width
  localparam int unsigned RF_DEPTH = 1 << IW;  // payload register file words
  localparam int unsigned TXN_W = $bits(axi_txn_t);
  localparam int unsigned UT_N = (N < UT_MIN) ? UT_MIN : N;  // untracked IDs counted

  if ((N < 1) || (N > 16)) begin : g_param_check
    $error("idl_axi_tracker_rd: MAX_OUTSTANDING must be 1 to 16");
  end

  // ---------------------------------------------------------------------------------------
  // Table and pipeline registers
  // ---------------------------------------------------------------------------------------
  logic [N-1:0]                   valid_q;    // entry holds an outstanding read
  logic [N-1:0]                   seen_q;     // entry has delivered a beat, not its last
  logic [N-1:0][AXI_ID_W-1:0]     id_q;       // ARID
  logic [N-1:0][BEAT_BYTES_W-1:0] first_q;    // bytes of the first beat (and FIXED beats)
  logic [N-1:0][BEAT_BYTES_W-1:0] full_q;     // bytes of a later beat
  logic [N-1:0]                   fixed_q;    // FIXED burst
  logic [N-1:0][TXN_BYTES_W-1:0]  bytes_q;    // bytes delivered so far
  logic [N-1:0][AXI_RESP_W-1:0]   resp_q;     // folded response so far
  logic [N-1:0][TXN_LAT_W-1:0]    tstart_q;   // time base at allocation
  logic [N-1:0][WRAPS_W-1:0]      wraps_q;    // time-base wraps since allocation
  logic [N-1:0][UNTRK_W-1:0]      skip_q;     // untracked reads of the ID older than entry
  logic [TXN_OCC_W-1:0]           occ_q;      // valid entries

  logic                  s1_ar_q;      // stage 1: AR handshake
  axi_txn_t              s1_ar_txn_q;  // stage 1: AR payload
  logic                  s1_r_q;       // stage 1: R handshake
  logic [N-1:0]          s1_sel_q;     // stage 1: entry of the R beat, one-hot or zero
  logic [N-1:0]          s1_m_q;       // stage 1: every entry of the beat's ID
  logic [N-1:0]          s1_own_q;     // stage 1: entry of an R beat with RVALID, as if taken
  logic [AXI_ID_W-1:0]   s1_rid_q;     // stage 1: RID
  logic [AXI_RESP_W-1:0] s1_resp_q;    // stage 1: RRESP
  logic                  s1_last_q;    // stage 1: RLAST

  // ---------------------------------------------------------------------------------------
  // Update-stage decisions (also used by the compare stage's forwarding)
  // ---------------------------------------------------------------------------------------
  logic [N-1:0] free_vec;   // free entries, before this cycle's frees
  logic [N-1:0] alloc_oh;   // lowest free entry, one-hot or zero
  logic         tracked;    // an AR of this cycle gets an entry
  logic         alloc_now;  // an entry is allocated at this edge
  logic         r_hit;      // the R beat has an entry
  logic         r_skip;     // that entry's skip count is nonzero
  logic         r_take;     // the R beat updates its entry
  logic         r_untrk;    // the R beat belongs to an untracked read
  logic         ut_rsp_hit; // the beat's ID has untracked reads counted
  logic         ut_ovf;     // untracked reads without an ID record are outstanding
  logic         ut_open;    // an untracked read burst is partly delivered
  logic         ut_done;    // the last beat of an untracked read
  logic [UNTRK_W-1:0] ut_start_cnt;  // untracked reads of the AR's ID, older than it
  logic [UNTRK_W-1:0] sel_skip;      // skip count of the beat's entry
  logic         r_orphan;   // the R beat is an orphan
  logic         r_nomatch;  // the R beat matches no entry, no untracked count
  logic         r_pre;      // the R beat is a pre-enable response
  logic         done_now;   // the last beat of a tracked read
  logic [N-1:0] free_oh;    // entry freed at this edge, one-hot or zero

  assign free_vec  = ~valid_q;
  assign alloc_oh  = free_vec & (~free_vec + N'(1));
  assign tracked   = (|free_vec) && !ut_ovf;
  assign alloc_now = s1_ar_q && tracked;
  assign r_hit     = |s1_sel_q;
  assign r_skip    = (sel_skip != '0);
  assign r_take    = s1_r_q && r_hit && !r_skip;
  // A beat whose ID had no AR since the enable can belong to no entry and no untracked read
  // of the enable, so it is never taken for one counted without an ID record either.
  assign r_untrk   = s1_r_q && !pre_id_i &&
                     ((r_hit && r_skip) || (!r_hit && (ut_rsp_hit || ut_ovf)));
  assign r_nomatch = s1_r_q && !r_hit && !ut_rsp_hit && !ut_ovf;
  assign r_pre     = s1_r_q && (pre_id_i || (pre_win_i && r_nomatch));
  assign r_orphan  = r_nomatch && !r_pre;
  assign ut_done   = r_untrk && s1_last_q;
  assign done_now  = r_take && s1_last_q;
  assign free_oh   = done_now ? s1_sel_q : '0;

  // ---------------------------------------------------------------------------------------
  // Stage 1: parallel ID compare, age select, forwarding
  // ---------------------------------------------------------------------------------------
  logic [N-1:0] m_tab;     // valid entries of the beat's ID, minus the one freed now
  logic [N-1:0] sel_tab;   // oldest of them
  logic         fwd;       // the entry allocated now has the beat's ID
  logic [N-1:0] s1_sel_d;  // entry of the beat

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      m_tab[i] = valid_q[i] && (id_q[i] == r_id_i) && !free_oh[i];
    end
  end

  assign fwd = alloc_now && (s1_ar_txn_q.id == r_id_i);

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

  // the entry allocated now is younger than every valid entry
  assign s1_sel_d = (|m_tab) ? sel_tab : (fwd ? alloc_oh : '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_ar_q  <= 1'b0;
      s1_r_q   <= 1'b0;
      s1_sel_q <= '0;
      s1_m_q   <= '0;
      s1_own_q <= '0;
    end else begin
      s1_ar_q  <= ar_hs_i;
      s1_r_q   <= r_hs_i;
      s1_sel_q <= r_hs_i ? s1_sel_d : '0;
      s1_m_q   <= r_hs_i ? (m_tab | (fwd ? alloc_oh : '0)) : '0;
      s1_own_q <= r_valid_i ? s1_sel_d : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_hs_i) begin
      s1_ar_txn_q <= ar_txn_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_hs_i) begin
      s1_rid_q  <= r_id_i;
      s1_resp_q <= r_resp_i;
      s1_last_q <= r_last_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: update of the selected entry
  // ---------------------------------------------------------------------------------------
  logic [TXN_BYTES_W-1:0]  sel_bytes;   // selected entry's fields (one-hot multiplexer)
  logic [BEAT_BYTES_W-1:0] sel_first;
  logic [BEAT_BYTES_W-1:0] sel_full;
  logic                    sel_fixed;
  logic                    sel_seen;
  logic [AXI_RESP_W-1:0]   sel_resp;
  logic [TXN_LAT_W-1:0]    sel_tstart;
  logic [WRAPS_W-1:0]      sel_wraps;
  logic [IW-1:0]           sel_idx;

  always_comb begin
    sel_bytes  = '0;
    sel_first  = '0;
    sel_full   = '0;
    sel_fixed  = 1'b0;
    sel_seen   = 1'b0;
    sel_resp   = '0;
    sel_tstart = '0;
    sel_wraps  = '0;
    sel_skip   = '0;
    sel_idx    = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (s1_sel_q[i]) begin
        sel_skip   = sel_skip | skip_q[i];
        sel_bytes  = sel_bytes | bytes_q[i];
        sel_first  = sel_first | first_q[i];
        sel_full   = sel_full | full_q[i];
        sel_fixed  = sel_fixed | fixed_q[i];
        sel_seen   = sel_seen | seen_q[i];
        sel_resp   = sel_resp | resp_q[i];
        sel_tstart = sel_tstart | tstart_q[i];
        sel_wraps  = sel_wraps | wraps_q[i];
        sel_idx    = sel_idx | IW'(i);
      end
    end
  end

  logic [BEAT_BYTES_W-1:0] beat_bytes;  // bytes of this beat
  logic [TXN_BYTES_W-1:0]  bytes_new;   // entry bytes with this beat
  logic [AXI_RESP_W-1:0]   resp_new;    // folded response with this beat

  assign beat_bytes = (!sel_seen || sel_fixed) ? sel_first : sel_full;
  assign bytes_new  = bytes_add(sel_bytes, beat_bytes);
  assign resp_new   = resp_held(sel_resp) ? sel_resp : s1_resp_q;

  // fields of a new entry, from the AR payload
  logic [BEAT_BYTES_W-1:0] new_first;
  logic [BEAT_BYTES_W-1:0] new_full;
  logic                    new_fixed;
  logic [WRAPS_W-1:0]      new_wraps;
  logic [IW-1:0]           alloc_idx;

  assign new_first = beat_first(s1_ar_txn_q.size, s1_ar_txn_q.addr[2:0]);
  assign new_full  = beat_full(s1_ar_txn_q.size);
  assign new_fixed = (s1_ar_txn_q.burst == AXI_BURST_FIXED);
  assign new_wraps = time_max_i ? WRAPS_W'(1) : '0;

  always_comb begin
    alloc_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (alloc_oh[i]) begin
        alloc_idx = alloc_idx | IW'(i);
      end
    end
  end

  // control: valid and first-beat flags
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      valid_q <= '0;
      seen_q  <= '0;
    end else begin
      valid_q <= (valid_q | (alloc_now ? alloc_oh : '0)) & ~free_oh;
      for (int unsigned i = 0; i < N; i++) begin
        if (alloc_now && alloc_oh[i]) begin
          seen_q[i] <= 1'b0;
        end else if (r_take && s1_sel_q[i]) begin
          seen_q[i] <= !s1_last_q;
        end
      end
    end
  end

  // datapath: entry fields, loaded at allocation and by the entry's beats
  for (genvar i = 0; i < N; i++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (alloc_now && alloc_oh[i]) begin
        id_q[i]     <= s1_ar_txn_q.id;
        first_q[i]  <= new_first;
        full_q[i]   <= new_full;
        fixed_q[i]  <= new_fixed;
        tstart_q[i] <= time_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_now && alloc_oh[i]) begin
        bytes_q[i] <= '0;
        resp_q[i]  <= AXI_RESP_OKAY;
      end else if (r_take && s1_sel_q[i]) begin
        bytes_q[i] <= bytes_new;
        resp_q[i]  <= resp_new;
      end
    end

    // an untracked read of the ID older than this entry completes
    always_ff @(posedge clk_i) begin
      if (alloc_now && alloc_oh[i]) begin
        skip_q[i] <= ut_start_cnt;
      end else if (ut_done && r_hit && s1_m_q[i] && (skip_q[i] != '0)) begin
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

  // untracked reads per ID
  idl_axi_tracker_ut #(
    .UT_N(UT_N)
  ) u_ut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clr_i      (clr_i),
    .start_id_i (s1_ar_txn_q.id),
    .untrk_i    (s1_ar_q && !tracked),
    .start_cnt_o(ut_start_cnt),
    .rsp_id_i   (s1_rid_q),
    .rsp_hit_o  (ut_rsp_hit),
    .beat_i     (r_untrk),
    .done_i     (ut_done),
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

  // Owner of an R beat with RVALID high: the selected entry when its skip count is 0 (a beat
  // with no entry, or of an older untracked read, has none). Only a handshake changes the
  // table, so a wait cycle and the handshake that ends it get the same owner; a beat whose ID
  // had no AR since the enable has no entry, so the pre-enable rule adds nothing here.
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

  // ---------------------------------------------------------------------------------------
  // Stage 2 registers: start, done and orphan of the handshakes of the last cycle
  // ---------------------------------------------------------------------------------------
  logic                   s2_start_q;    // start event
  logic [N-1:0]           s2_sidx_q;     // entry of a tracked start
  logic [N-1:0]           s2_own_q;      // owner of the R beat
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

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_start_q  <= 1'b0;
      s2_done_q   <= 1'b0;
      s2_orphan_q <= 1'b0;
      s2_pre_q    <= 1'b0;
      s2_own_q    <= '0;
    end else begin
      s2_start_q  <= s1_ar_q;
      s2_done_q   <= done_now;
      s2_orphan_q <= r_orphan;
      s2_pre_q    <= r_pre;
      s2_own_q    <= own_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_ar_q) begin
      s2_start_txn_q <= s1_ar_txn_q;
      s2_tracked_q   <= tracked;
      s2_sidx_q      <= tracked ? alloc_oh : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_now) begin
      s2_idx_q    <= sel_idx;
      s2_bytes_q  <= bytes_new;
      s2_resp_q   <= resp_new;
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
    .wr_data_i(s1_ar_txn_q),
    .rd_clk_i (clk_i),
    .rd_en_i  (s2_done_q),
    .rd_addr_i(s2_idx_q),
    .rd_data_o(rf_rdata)
  );

  logic out_start_q;
  logic out_done_q;
  logic out_orphan_q;
  logic out_pre_q;
  logic out_open_q;
  logic [N-1:0] out_own_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_start_q  <= 1'b0;
      out_done_q   <= 1'b0;
      out_orphan_q <= 1'b0;
      out_pre_q    <= 1'b0;
      out_open_q   <= 1'b0;
      out_own_q    <= '0;
      occ_o        <= '0;
    end else begin
      out_start_q  <= s2_start_q;
      out_done_q   <= s2_done_q;
      out_orphan_q <= s2_orphan_q;
      out_pre_q    <= s2_pre_q;
      out_open_q   <= (|(valid_q & seen_q)) || ut_open;
      out_own_q    <= s2_own_q;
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
  assign burst_open_o  = out_open_q;
  assign own_o         = TRK_ENT_MAX'(out_own_q);

endmodule
