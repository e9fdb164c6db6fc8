// idl_ite_recbuf: record buffer between stage 1 and the address compressor.
// Function: DEPTH-entry circular buffer of flops; up to NW entries written per cycle at
//   consecutive positions, one read port. The read side splits the head entry into its
//   records in stream order (event, privilege change, SYNC_START, the PRIV of an on point,
//   TRACE_OFF and SYNC_END of an off point; the OVERFLOW record of a marker; the trap with
//   unknown handler, then the flush record, of a flush entry) and pops the entry with its
//   last record.
// Latency: an entry written at one edge is readable in the next cycle (first word falls
//   through from the flops).
// Handshakes: wr_num_i entries are written per cycle; the writer never exceeds the free
//   space that free_ge_o flags (registered, checked by an assertion). rec_valid_o /
//   rec_take_i is valid/ready: the record is held stable until taken.
module idl_ite_recbuf
  import idl_pkg::*;
  import idl_ite_pkg::*;
#(
  parameter int unsigned NW    = 3,   // writes per cycle
  parameter int unsigned DEPTH = 16,  // entries, a power of two
  parameter int unsigned CNT_W = $clog2(DEPTH) + 1
) (
  // clock and reset
  input  logic                     clk_i,        // gated core clock
  input  logic                     rst_ni,       // synchronous reset
  // write side (stage 1)
  input  logic [$clog2(NW+1)-1:0]  wr_num_i,     // entries written this cycle
  input  ite_entry_t [NW-1:0]      wr_entry_i,   // entries, packed from index 0
  output logic [NW:0]              free_ge_o,    // bit k: k or more entries free (registered)
  output logic [CNT_W-1:0]         count_o,      // entries held (registered)
  // read side (stage 2)
  output logic                     rec_valid_o,  // a record is offered
  output ite_rec_t                 rec_o,        // the record
  input  logic                     rec_take_i    // stage 2 takes it
);

  localparam int unsigned AW = $clog2(DEPTH);

  if ((DEPTH < 2) || ((1 << AW) != DEPTH)) begin : g_depth_chk
    $error("idl_ite_recbuf: DEPTH must be a power of two of at least 2");
  end
  if (NW > DEPTH) begin : g_nw_chk
    $error("idl_ite_recbuf: NW must not exceed DEPTH");
  end

  ite_entry_t [DEPTH-1:0] mem_q;    // entries
  logic [AW-1:0]          wptr_q;   // next position to write
  logic [AW-1:0]          rptr_q;   // head entry
  logic [CNT_W-1:0]       count_q;  // entries held
  logic [NW:1]            free_ge_q;  // bit k: DEPTH - count_q >= k

  // ---------------------------------------------------------------------------------------
  // Write: position i takes entry j = i - wptr (mod DEPTH) when j < wr_num_i. The distance
  // and its one-hot decode come from the write pointer register alone, so the late wr_num_i
  // of stage 1 only gates the enables (an AND-OR of NW terms), and the late entries pass one
  // multiplexer whose select is settled early.
  // ---------------------------------------------------------------------------------------
  logic [NW-1:0] wr_lt;  // bit j: entry j is written this cycle (j < wr_num_i)

  always_comb begin
    for (int unsigned j = 0; j < NW; j++) begin
      wr_lt[j] = (wr_num_i > ($clog2(NW + 1))'(j));
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_mem
    logic [AW-1:0] ofs;  // distance from the write pointer
    logic [NW-1:0] at;   // one-hot0: bit j when ofs = j
    logic          we;   // position i is written

    assign ofs = AW'(i) - wptr_q;

    always_comb begin
      for (int unsigned j = 0; j < NW; j++) begin
        at[j] = (ofs == AW'(j));
      end
    end

    assign we = |(at & wr_lt);

    always_ff @(posedge clk_i) begin
      if (we) begin
        mem_q[i] <= wr_entry_i[ofs[$clog2(NW)-1:0]];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read: the head entry's next record. An entry's records, in stream order, are the bits
  // of rec_has: event, PRIV, SYNC_START, the PRIV of an on point, TRACE_OFF, the SYNC_END of
  // an off point, the flush record; a marker has its OVERFLOW record alone. done_q marks the
  // records already taken; the record offered is the first one left (a seven-input priority
  // encoder on flops), and the entry is popped with its last.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NREC = 7;  // record positions of an entry
  localparam int unsigned R_EV = 0;
  localparam int unsigned R_PCHG = 1;
  localparam int unsigned R_SYNC = 2;
  localparam int unsigned R_ONP = 3;
  localparam int unsigned R_OFF = 4;
  localparam int unsigned R_OEND = 5;
  localparam int unsigned R_FL = 6;

  ite_entry_t      head;
  logic            head_valid;
  logic [NREC-1:0] rec_has;   // records of the head entry
  logic [NREC-1:0] rec_left;  // those not yet taken
  logic [NREC-1:0] rec_sel;   // one-hot: the record offered
  logic [NREC-1:0] done_q;    // records of the head entry already taken
  logic            last;      // the record offered is the head entry's last
  logic            pop;

  assign head       = mem_q[rptr_q];
  assign head_valid = (count_q != '0);

  always_comb begin
    rec_has         = '0;
    rec_has[R_EV]   = !head.ovf && head.ev;
    rec_has[R_PCHG] = !head.ovf && !head.flush && head.priv_chg;
    rec_has[R_SYNC] = !head.ovf && !head.flush && head.sync;
    rec_has[R_ONP]  = !head.ovf && !head.flush && head.on_priv;
    rec_has[R_OFF]  = !head.ovf && !head.flush && head.off;
    rec_has[R_OEND] = !head.ovf && !head.flush && head.off;
    rec_has[R_FL]   = !head.ovf && head.flush;
  end

  assign rec_left = rec_has & ~done_q;

  always_comb begin
    logic seen;
    seen    = 1'b0;
    rec_sel = '0;
    for (int unsigned r = 0; r < NREC; r++) begin
      rec_sel[r] = rec_left[r] && !seen;
      seen       = seen || rec_left[r];
    end
    // the last record: none left behind the one offered (a marker is always last)
    last = ((rec_left & ~rec_sel) == '0);
  end

  always_comb begin
    rec_o            = '0;
    rec_o.flush_sync = head.flush_sync;
    rec_o.flush_if   = head.flush_if;
    rec_o.flush_reg  = head.flush_reg;
    rec_o.irq        = head.irq;
    rec_o.cause      = head.cause;
    rec_o.priv       = head.priv;
    rec_o.a0         = head.a0;
    rec_o.a1         = head.a1;
    rec_o.ts         = head.ts;
    rec_o.off_reason = head.off_reason;
    if (head.ovf) begin
      rec_o.kind = REC_OVF;
    end else if (rec_sel[R_EV]) begin
      rec_o.kind    = head.ev_trap ? REC_TRAP : REC_DISC;
      rec_o.trap_nh = head.flush || head.ev_nh;
      // the SYNC_END and the flush completion travel with the flush record only
      rec_o.flush_sync = 1'b0;
      rec_o.flush_if   = 1'b0;
      rec_o.flush_reg  = 1'b0;
    end else if (rec_sel[R_PCHG] || rec_sel[R_ONP]) begin
      rec_o.kind = REC_PRIV;
    end else if (rec_sel[R_SYNC]) begin
      rec_o.kind = REC_SYNC;
    end else if (rec_sel[R_OFF]) begin
      rec_o.kind = REC_OFF;
    end else if (rec_sel[R_OEND]) begin
      // the SYNC_END of an off point: a flush record with SYNC_END that completes no flush
      rec_o.kind       = REC_FLUSH;
      rec_o.off_end    = 1'b1;
      rec_o.flush_sync = 1'b1;
      rec_o.flush_if   = 1'b0;
      rec_o.flush_reg  = 1'b0;
    end else begin
      rec_o.kind = REC_FLUSH;
    end
  end

  assign rec_valid_o = head_valid;
  assign pop         = head_valid && rec_take_i && last;

  // ---------------------------------------------------------------------------------------
  // Pointers and counts. Stage 1 reads the free space as registered flags: for every write
  // number w and pop p the flags of count_q + w - p are compared from count_q alone, and the
  // late wr_num_i and pop only select among them.
  // ---------------------------------------------------------------------------------------
  logic [CNT_W-1:0] count_d;
  logic [NW:1]      free_ge_d;

  assign count_d = count_q + CNT_W'(wr_num_i) - CNT_W'(pop);

  always_comb begin
    free_ge_d = '0;
    for (int unsigned w = 0; w <= NW; w++) begin
      for (int unsigned p = 0; p < 2; p++) begin
        if ((32'(wr_num_i) == w) && (32'(pop) == p)) begin
          for (int unsigned k = 1; k <= NW; k++) begin
            // DEPTH - (count_q + w - p) >= k, in a form that cannot wrap
            free_ge_d[k] = (32'(count_q) + w + k <= DEPTH + p);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wptr_q      <= '0;
      rptr_q      <= '0;
      count_q     <= '0;
      free_ge_q   <= '1;
      done_q      <= '0;
    end else begin
      wptr_q    <= wptr_q + AW'(wr_num_i);
      rptr_q    <= rptr_q + AW'(pop);
      count_q   <= count_d;
      free_ge_q <= free_ge_d;
      if (pop) begin
        done_q <= '0;
      end else if (head_valid && rec_take_i) begin
        done_q <= done_q | rec_sel;
      end
    end
  end

  assign count_o   = count_q;
  assign free_ge_o = {free_ge_q, 1'b1};

endmodule
