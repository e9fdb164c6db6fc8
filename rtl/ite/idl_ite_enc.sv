// idl_ite_enc: stage 4 of the instruction trace encoder: messages.
// Function: appends encoded records to the open PKT_INST message (at most MSG_BYTES, a
//   record never split); folds HIT records into a repeat run of period 1 to 4 against a
//   history of the last four HITs of the message (parallel compares), written as a REPEAT
//   (period 1) or SEQ_REPEAT when a HIT does not join it, at its count limit, or when the
//   message closes; closes the message when the next record does not fit, before a SYNC or
//   OVERFLOW message, after idle_close_i record-less cycles and on a flush; builds SYNC,
//   OVERFLOW, SYNC_END and flush-marker messages (an OVERFLOW that ends a flush is flagged
//   flush; the SYNC_END of an off point is not). TRACE_OFF is an ordinary non-HIT record.
//   The timestamp of a message is that of its first record.
// Latency: a record taken at one edge is in the message register at that edge (closing
//   records) or in the open message; a closed message is offered from the next cycle.
// Handshakes: in_valid_i / in_take_o valid/ready from stage 3; msg_* valid/ready to the
//   packetizer, held stable until accepted; the message register is reloaded only when
//   empty, so msg_ready_i reaches no pipeline enable. flush_done_o / flush_reg_done_o pulse
//   in the cycle after a flush-flagged message was accepted.
module idl_ite_enc
  import idl_pkg::*;
  import idl_ite_pkg::*;
(
  // clock and reset
  input  logic                   clk_i,             // gated core clock
  input  logic                   rst_ni,            // synchronous reset
  // configuration
  input  logic [CFG16_W-1:0]     idle_close_i,      // ITE_IDLE_CLOSE
  // encoded records from stage 3
  input  logic                   in_valid_i,        // record offered
  input  ite_enc_t               in_i,              // record
  output logic                   in_take_o,         // taken this cycle
  // messages to the packetizer
  output logic                   msg_valid_o,       // message offered
  input  logic                   msg_ready_i,       // packetizer takes it
  output pkt_type_e              msg_mtype_o,       // packet type
  output logic [MSG_LEN_W-1:0]   msg_nbytes_o,      // payload bytes
  output logic [MSG_BYTES*8-1:0] msg_payload_o,     // payload, byte 0 in [7:0]
  output logic [TS_W-1:0]        msg_ts_o,          // timestamp of the first record
  output logic                   msg_flush_o,       // last message of a flush
  // flush completion and status
  output logic                   flush_done_o,      // pulse: interface flush accepted
  output logic                   flush_reg_done_o,  // pulse: ITE_FLUSH flush accepted
  output logic                   busy_o             // a message is open or offered
);

  localparam int unsigned MB = MSG_BYTES * 8;  // message bits
  localparam int unsigned RUN_W = REP_RUN_W;  // run count 0..8192
  localparam int unsigned LEN_W = MSG_LEN_W + 1;  // sums of lengths up to 53
  localparam logic [RUN_W-1:0] REP_MAX = RUN_W'(IREC_REPEAT_LONG_MAX);  // period 1 limit
  localparam logic [RUN_W-1:0] SEQ_MAX = RUN_W'(IREC_SEQREP_MAX);  // periods 2..4 limit
  localparam logic [RUN_W-1:0] REP_SHORT = RUN_W'(IREC_REPEAT_SHORT_MAX);
  localparam logic [REP_PER_W-1:0] PER_ONE = '0;  // period 1 (REPEAT)

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  logic                   open_q;      // a PKT_INST message is being assembled
  logic [MSG_LEN_W-1:0]   used_q;      // its bytes
  logic [MB-1:0]          buf_q;       // its payload
  logic [TS_W-1:0]        mts_q;       // its timestamp
  // Repeat history: entry k is H[k+1] (entry 0 the most recent HIT); valid bits fill from
  // entry 0, and all are clear after a non-HIT record and in a closed message.
  logic [REP_HIST-1:0]                hist_v_q;
  logic [REP_HIST-1:0][HIT_IDX_W-1:0] hist_idx_q;
  // Open run: period - 1 and count; a count of 0 means no run. The run's last record is
  // H[1], so a run of period 2 to 4 and count 1 is written as the HIT of entry 0.
  logic [REP_PER_W-1:0]   run_per_q;
  logic [RUN_W-1:0]       run_cnt_q;
  logic [CFG16_W-1:0]     idle_cnt_q;  // record-less cycles while open
  logic                   outv_q;      // message register full
  pkt_type_e              out_type_q;
  logic [MSG_LEN_W-1:0]   out_len_q;
  logic [MB-1:0]          out_pl_q;
  logic [TS_W-1:0]        out_ts_q;
  logic                   out_fl_q;     // flush flag
  logic                   out_fl_if_q;  // completes an interface flush
  logic                   out_fl_reg_q; // completes an ITE_FLUSH flush
  logic                   done_if_q;
  logic                   done_reg_q;

  // ---------------------------------------------------------------------------------------
  // Written form of a run {period, count}: length and bytes
  // ---------------------------------------------------------------------------------------
  function automatic logic [1:0] run_len(input logic [REP_PER_W-1:0] per,
                                         input logic [RUN_W-1:0] c);
    if (c == '0) begin
      return 2'd0;
    end
    if (per == PER_ONE) begin
      return (c <= REP_SHORT) ? 2'd1 : 2'd2;
    end
    return (c == RUN_W'(1)) ? 2'd1 : 2'd2;
  endfunction

  function automatic logic [15:0] run_bytes(
    input logic [REP_PER_W-1:0] per, input logic [RUN_W-1:0] c, input logic [HIT_IDX_W-1:0] h1);
    logic [RUN_W-2:0] m;  // count - 1, 0..8191
    m = (RUN_W - 1)'(c - 1'b1);
    if (c == '0) begin
      return '0;
    end
    if (per == PER_ONE) begin
      if (c <= REP_SHORT) begin
        return {8'h00, IREC_REPEAT_PFX, 1'b0, m[4:0]};
      end
      return {m[7:0], IREC_REPEAT_PFX, 1'b1, m[12:8]};
    end
    if (c == RUN_W'(1)) begin
      return {8'h00, IREC_HIT_PFX, h1};  // one record: the HIT itself is shorter
    end
    return {m[7:0], IREC_SEQREP_PFX, per - 1'b1, m[IREC_SEQREP_CNT_W-1:8]};  // pp = P - 2
  endfunction

  // ---------------------------------------------------------------------------------------
  // Closing the open message: its payload with the open run written
  // ---------------------------------------------------------------------------------------
  logic [1:0]           rl;         // written run bytes
  logic [15:0]          rb;         // written run
  logic [MB-1:0]        cl_pl;      // closed payload
  logic [MSG_LEN_W-1:0] cl_len;     // closed length
  logic                 out_free;   // message register can be loaded

  assign rl       = run_len(run_per_q, run_cnt_q);
  assign rb       = run_bytes(run_per_q, run_cnt_q, hist_idx_q[0]);
  assign cl_pl    = buf_q | (MB'(rb) << (8 * used_q));
  assign cl_len   = used_q + MSG_LEN_W'(rl);
  assign out_free = !outv_q;

  // ---------------------------------------------------------------------------------------
  // History compares: the record against every history entry at once
  // ---------------------------------------------------------------------------------------
  logic [REP_HIST-1:0]  hist_eq;    // the record is a HIT equal to H[k+1]
  logic                 run_open;   // a run is open
  logic                 run_join;   // the record joins the open run (H[P] equal)
  logic                 new_run;    // the record opens a run (some H[Q] equal)
  logic [REP_PER_W-1:0] new_per;    // its period - 1: the smallest Q

  always_comb begin
    for (int k = 0; k < REP_HIST; k++) begin
      hist_eq[k] = in_i.is_hit && hist_v_q[k] && (hist_idx_q[k] == in_i.hit_idx);
    end
  end

  // smallest matching period: a priority encoder over the four compares
  always_comb begin
    new_per = '0;
    for (int k = REP_HIST - 1; k >= 0; k--) begin
      if (hist_eq[k]) begin
        new_per = REP_PER_W'(k);
      end
    end
  end

  assign run_open = (run_cnt_q != '0);
  assign run_join = open_q && run_open && hist_eq[run_per_q];
  assign new_run  = |hist_eq;

  // ---------------------------------------------------------------------------------------
  // Record arrival
  // ---------------------------------------------------------------------------------------
  logic [RUN_W-1:0]     nc;         // run count with this HIT
  logic                 at_limit;   // the run reaches its largest count with this HIT
  logic                 run_fits;   // the run, grown by this HIT, still fits
  logic                 rec_fits;   // written run and the record fit
  logic [LEN_W-1:0]     sum_run;
  logic [LEN_W-1:0]     sum_rec;
  logic                 idle_close; // idle time elapsed

  // everything but the compares comes from registers, so the growth and fit checks run in
  // parallel with the compares and only the final selects wait for them
  assign nc       = run_cnt_q + 1'b1;
  assign at_limit = (nc == ((run_per_q == PER_ONE) ? REP_MAX : SEQ_MAX));
  assign sum_run  = LEN_W'(used_q) + LEN_W'(run_len(run_per_q, nc));
  assign sum_rec  = LEN_W'(used_q) + LEN_W'(rl) + LEN_W'(in_i.len);
  assign run_fits = (sum_run <= LEN_W'(MSG_BYTES));
  assign rec_fits = (sum_rec <= LEN_W'(MSG_BYTES));
  assign idle_close = open_q && (idle_cnt_q >= idle_close_i);

  // decisions: take the record, close the open message, load a message directly
  logic take;
  logic do_close;    // message register := open message with the open run written
  logic do_direct;   // message register := SYNC, OVERFLOW, SYNC_END or marker
  logic do_append;   // write the open run, then the record or a new run, into the message
  logic do_start;    // the record starts a new message
  logic do_count;    // the HIT joins the open run
  logic close_fl;    // the closed message ends a flush

  always_comb begin
    take      = 1'b0;
    do_close  = 1'b0;
    do_direct = 1'b0;
    do_append = 1'b0;
    do_start  = 1'b0;
    do_count  = 1'b0;
    close_fl  = 1'b0;
    if (in_valid_i) begin
      unique case (in_i.kind)
        ENC_INST: begin
          if (run_join && run_fits) begin
            take     = 1'b1;
            do_count = 1'b1;
          end else if (!run_join && !open_q) begin
            take     = 1'b1;
            do_start = 1'b1;
          end else if (!run_join && rec_fits) begin
            take      = 1'b1;
            do_append = 1'b1;
          end else if (out_free) begin
            // does not fit: close with the run written, the record opens the next message
            take     = 1'b1;
            do_close = 1'b1;
            do_start = 1'b1;
          end
        end
        ENC_SYNC, ENC_OVF: begin
          if (out_free) begin
            // an open message closes first; the record waits one cycle
            take      = !open_q;
            do_close  = open_q;
            do_direct = !open_q;
          end
        end
        default: begin  // ENC_FLUSH
          if (out_free) begin
            take      = !open_q || !in_i.flush_sync;
            do_close  = open_q;
            close_fl  = open_q && !in_i.flush_sync;
            do_direct = !open_q;
          end
        end
      endcase
    end else if (idle_close && out_free) begin
      do_close = 1'b1;
    end
  end

  assign in_take_o = take;

  // ---------------------------------------------------------------------------------------
  // Open-message next state: payload and length
  // ---------------------------------------------------------------------------------------
  logic                 open_d;
  logic [MSG_LEN_W-1:0] used_d;
  logic [MB-1:0]        buf_d;
  logic [TS_W-1:0]      mts_d;
  logic                 buf_en;     // payload and timestamp load
  logic [ENC_BYTES*8-1:0] app_bytes;  // appended record: none when the HIT opens a run
  logic [ENC_LEN_W-1:0] app_len;

  assign app_bytes = new_run ? '0 : in_i.bytes;
  assign app_len   = new_run ? '0 : in_i.len;

  always_comb begin
    open_d = open_q && !do_close;
    used_d = do_close ? '0 : used_q;
    buf_d  = buf_q;
    mts_d  = mts_q;
    buf_en = 1'b0;
    if (do_count && at_limit) begin
      // the run ends at its largest count: write it now (two bytes, room was checked)
      buf_d  = buf_q | (MB'(run_bytes(run_per_q, nc, hist_idx_q[0])) << (8 * used_q));
      used_d = used_q + MSG_LEN_W'(2);
      buf_en = 1'b1;
    end
    if (do_append) begin
      buf_d  = buf_q | ((MB'(rb) | (MB'(app_bytes) << (8 * rl))) << (8 * used_q));
      used_d = used_q + MSG_LEN_W'(rl) + MSG_LEN_W'(app_len);
      buf_en = 1'b1;
    end
    if (do_start) begin
      open_d = 1'b1;
      buf_d  = MB'(in_i.bytes);
      used_d = MSG_LEN_W'(in_i.len);
      mts_d  = in_i.ts;
      buf_en = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Run and history next state
  // ---------------------------------------------------------------------------------------
  logic [REP_PER_W-1:0]               run_per_d;
  logic [RUN_W-1:0]                   run_cnt_d;
  logic [REP_HIST-1:0]                hist_v_d;
  logic [REP_HIST-1:0][HIT_IDX_W-1:0] hist_idx_d;
  logic                               hist_en;  // history entries load

  always_comb begin
    run_per_d = run_per_q;
    run_cnt_d = do_close ? '0 : run_cnt_q;
    if (do_count) begin
      run_cnt_d = at_limit ? '0 : nc;
    end
    if (do_append) begin
      run_per_d = new_per;
      run_cnt_d = new_run ? RUN_W'(1) : '0;
    end
    if (do_start) begin
      run_cnt_d = '0;  // the history of a new message is empty: no run can open
    end
  end

  // every HIT taken enters the history, also one that joins or opens a run; a non-HIT
  // record empties it, and so does a close, as the next message starts without history
  always_comb begin
    hist_v_d   = do_close ? '0 : hist_v_q;
    hist_idx_d = hist_idx_q;
    hist_en    = 1'b0;
    if (do_count || do_append) begin
      if (in_i.is_hit) begin
        hist_v_d   = {hist_v_q[REP_HIST-2:0], 1'b1};
        hist_idx_d = {hist_idx_q[REP_HIST-2:0], in_i.hit_idx};
        hist_en    = 1'b1;
      end else begin
        hist_v_d = '0;
      end
    end
    if (do_start) begin
      hist_v_d   = {{(REP_HIST - 1) {1'b0}}, in_i.is_hit};
      hist_idx_d = {hist_idx_q[REP_HIST-2:0], in_i.hit_idx};
      hist_en    = in_i.is_hit;
    end
  end

  // record-less cycles while a message is open
  logic [CFG16_W-1:0] idle_cnt_d;

  always_comb begin
    if (in_valid_i || !open_d || do_close) begin
      idle_cnt_d = '0;
    end else if (idle_cnt_q != '1) begin
      idle_cnt_d = idle_cnt_q + 1'b1;
    end else begin
      idle_cnt_d = idle_cnt_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Message register next state
  // ---------------------------------------------------------------------------------------
  pkt_type_e            out_type_d;
  logic [MSG_LEN_W-1:0] out_len_d;
  logic [MB-1:0]        out_pl_d;
  logic [TS_W-1:0]      out_ts_d;
  logic                 out_fl_d;
  logic                 out_fl_if_d;
  logic                 out_fl_reg_d;
  logic                 msg_acc;    // message accepted by the packetizer

  assign msg_acc = outv_q && msg_ready_i;

  always_comb begin
    out_type_d   = PKT_INST;
    out_len_d    = cl_len;
    out_pl_d     = cl_pl;
    out_ts_d     = mts_q;
    out_fl_d     = close_fl;
    out_fl_if_d  = close_fl && in_i.flush_if;
    out_fl_reg_d = close_fl && in_i.flush_reg;
    if (do_direct) begin
      out_len_d = MSG_LEN_W'(in_i.len);
      out_pl_d  = MB'(in_i.bytes);
      out_ts_d  = in_i.ts;
      unique case (in_i.kind)
        ENC_SYNC: out_type_d = PKT_SYNC;
        ENC_OVF: begin
          // an OVERFLOW marker ends the flushes that waited for it
          out_type_d   = PKT_OVERFLOW;
          out_fl_d     = in_i.flush_if || in_i.flush_reg;
          out_fl_if_d  = in_i.flush_if;
          out_fl_reg_d = in_i.flush_reg;
        end
        default: begin  // ENC_FLUSH: SYNC_END, or a marker-only message
          // the SYNC_END of an off point takes this path but is no flush message
          out_type_d   = in_i.flush_sync ? PKT_SYNC : PKT_INST;
          out_fl_d     = !in_i.off_end;
          out_fl_if_d  = in_i.flush_if;
          out_fl_reg_d = in_i.flush_reg;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      used_q     <= '0;
      hist_v_q   <= '0;
      run_per_q  <= '0;
      run_cnt_q  <= '0;
      idle_cnt_q <= '0;
      outv_q     <= 1'b0;
      done_if_q  <= 1'b0;
      done_reg_q <= 1'b0;
    end else begin
      open_q     <= open_d;
      used_q     <= used_d;
      hist_v_q   <= hist_v_d;
      run_per_q  <= run_per_d;
      run_cnt_q  <= run_cnt_d;
      idle_cnt_q <= idle_cnt_d;
      if (do_close || do_direct) begin
        outv_q <= 1'b1;
      end else if (msg_acc) begin
        outv_q <= 1'b0;
      end
      done_if_q  <= msg_acc && out_fl_if_q;
      done_reg_q <= msg_acc && out_fl_reg_q;
    end
  end

  // open-message payload: datapath
  always_ff @(posedge clk_i) begin
    if (buf_en) begin
      buf_q <= buf_d;
      mts_q <= mts_d;
    end
  end

  // repeat history indices: datapath, read only where the valid bits are set
  always_ff @(posedge clk_i) begin
    if (hist_en) begin
      hist_idx_q <= hist_idx_d;
    end
  end

  // message register: datapath, loaded only while empty
  always_ff @(posedge clk_i) begin
    if (do_close || do_direct) begin
      out_type_q   <= out_type_d;
      out_len_q    <= out_len_d;
      out_pl_q     <= out_pl_d;
      out_ts_q     <= out_ts_d;
      out_fl_q     <= out_fl_d;
      out_fl_if_q  <= out_fl_if_d;
      out_fl_reg_q <= out_fl_reg_d;
    end
  end

  assign msg_valid_o      = outv_q;
  assign msg_mtype_o      = out_type_q;
  assign msg_nbytes_o     = out_len_q;
  assign msg_payload_o    = out_pl_q;
  assign msg_ts_o         = out_ts_q;
  assign msg_flush_o      = out_fl_q;
  assign flush_done_o     = done_if_q;
  assign flush_reg_done_o = done_reg_q;
  assign busy_o           = open_q || outv_q || done_if_q || done_reg_q;

endmodule
