// idl_funnel_fmt: funnel formatter: packs ID bytes, packet bytes, sync frames and padding into
//   W-bit output words (doc/stream.rst, Funnel stream), in two registered stages.
// Pack stage: from a word pair of the arbiter (slot 1 starts a packet and follows a partial
//   slot 0) builds one byte vector: an ID byte before a packet that opens a chunk, the valid
//   bytes of slot 0, then the ID byte and bytes of slot 1, compacted. Before a packet start,
//   once FUN_SYNC_PERIOD bytes (at least 64) have been written since the last sync frame
//   started, or after FUN_CTRL.EN rose, it emits a vector of its own: FUN_PAD up to the word
//   boundary and eight FUN_SYNC_BYTE; a pair is split when the sync frame falls between its
//   slots. A flush marker becomes a vector of FUN_PAD to the word boundary. The period
//   counts ID, packet and sync-frame bytes, not pads; the stream position modulo W/8 is
//   tracked here, so pads are sized without the accumulator's count.
// Accumulator stage: appends each vector at the byte count of an ACC_B-byte register whose
//   low word is the output. At a marker's pad it notes, for the marker's input, how many
//   words are ahead of the marker point (at most ACC_B / (W/8)); it counts them down as
//   words leave and pulses marker_done_o for that input in the cycle the last of them is
//   taken (a register with out_ready_i), or in the cycle after the pad when none is ahead.
//   Vectors behind a marker are appended meanwhile. Latency: pair in the skid buffer to
//   vector register 1 cycle, to the accumulator 1; the output word is its low word.
// Handshakes: in valid/ready (ready depends on out_ready_i through the accumulator's room);
//   out valid/ready, words held until taken; out_ready_i low only stops the output shift.
module idl_funnel_fmt #(
  parameter  int unsigned NUM_CORES   = 4,   // instruction inputs
  parameter  int unsigned NUM_TAPS    = 4,   // bus inputs
  parameter  int unsigned W           = 64,  // word width
  localparam int unsigned NUM_SOURCES = NUM_CORES + NUM_TAPS + 1,
  localparam int unsigned SRC_W       = $clog2(NUM_SOURCES),
  localparam int unsigned NB_W        = $clog2(W / 8) + 1
) (
  // clock and reset (trace domain)
  input  logic                   clk_i,          // trace clock
  input  logic                   rst_ni,         // synchronous reset
  // configuration
  input  logic                   en_i,           // FUN_CTRL.EN (sync frame on its rise)
  input  logic [15:0]            sync_period_i,  // FUN_SYNC_PERIOD, bytes
  // word pairs from the arbiter (through a skid buffer)
  input  logic                   in_valid_i,     // pair available
  output logic                   in_ready_o,     // pair taken
  input  logic [W-1:0]           in_data0_i,     // slot 0 bytes, above nbytes zero
  input  logic [NB_W-1:0]        in_nbytes0_i,
  input  logic                   in_marker0_i,   // slot 0 is a flush marker
  input  logic                   in_sop0_i,      // slot 0 starts a packet
  input  logic [SRC_W-1:0]       in_src0_i,      // slot 0 input number
  input  logic                   in_valid1_i,    // slot 1 holds the first word of a packet
  input  logic [W-1:0]           in_data1_i,
  input  logic [NB_W-1:0]        in_nbytes1_i,
  input  logic [SRC_W-1:0]       in_src1_i,
  // output words
  output logic                   out_valid_o,    // full word
  input  logic                   out_ready_i,    // word taken
  output logic [W-1:0]           out_data_o,     // stream bytes, byte 0 first
  // flush
  output logic [NUM_SOURCES-1:0] marker_done_o,  // pulse: marker of input written out
  // status
  output logic                   empty_o,        // nothing held
  output logic                   part_o          // at most a partial word held, no marker
);
  import idl_pkg::*;

  localparam int unsigned WB = W / 8;
  localparam int unsigned POS_W = $clog2(WB);  // stream position modulo WB
  localparam int unsigned PAIR_B = 2 * WB + 1;  // ID, partial slot 0, ID, slot 1
  localparam int unsigned SYNC_B = WB - 1 + SYNC_FRAME_BYTES;  // pad and sync frame
  localparam int unsigned VEC_B = (PAIR_B > SYNC_B) ? PAIR_B : SYNC_B;  // vector bytes
  localparam int unsigned VN_W = $clog2(VEC_B + 1);
  // Room for the largest vector behind a partial word, so a vector always fits when less
  // than a word is held: the output never waits for room.
  localparam int unsigned ACC_B = WB - 1 + VEC_B;
  localparam int unsigned ACCN_W = $clog2(ACC_B + 1);
  localparam int unsigned BCNT_W = 17;  // bytes since a sync frame
  localparam logic [BCNT_W-1:0] BCNT_MAX = '1;
  localparam logic [15:0] SYNC_PERIOD_MIN = 16'd64;
  localparam logic [ACCN_W-1:0] WB_N = ACCN_W'(WB);
  localparam int unsigned LEFT_W = $clog2(ACC_B / WB + 1);  // words ahead of a marker

  typedef enum logic [1:0] {
    IT_DATA,  // packet bytes and ID bytes
    IT_SYNC,  // pad to the word boundary and a sync frame
    IT_MARK   // pad to the word boundary, then the marker completes
  } item_e;

  if (W != 32 && W != 64) begin : g_param_check
    $error("idl_funnel_fmt: W must be 32 or 64");
  end

  logic [NUM_SOURCES-1:0][7:0] id_byte;        // ID byte of each input
  // Pack stage
  logic                        half_q;         // slot 0 of the held pair is packed
  logic                        half_d;
  logic                        chunk_open_q;   // a chunk is open (no ID needed)
  logic                        chunk_open_d;
  logic [SRC_W-1:0]            chunk_src_q;    // input of the open chunk
  logic [SRC_W-1:0]            chunk_src_d;
  logic [POS_W-1:0]            pos_q;          // stream bytes packed, modulo WB
  logic [BCNT_W-1:0]           bcnt_q;         // counted bytes since the last sync frame
  logic [BCNT_W-1:0]           bcnt_d;
  logic                        sync_pend_q;    // FUN_CTRL.EN rose: sync frame due
  logic                        sync_pend_d;
  logic                        en_q;           // FUN_CTRL.EN, delayed: rise detection
  logic [15:0]                 period_eff;
  logic [W-1:0]                f_data;         // first part: slot 0, or slot 1 after a split
  logic [NB_W-1:0]             f_nbytes;
  logic                        f_sop;
  logic                        f_marker;
  logic [SRC_W-1:0]            f_src;
  logic                        s_valid;        // second part: slot 1 not yet packed
  logic                        due_now;        // sync frame due at the next packet start
  logic                        due_after_f;    // due after the first part's bytes
  logic                        f_id;           // ID byte before the first part
  logic                        s_id;           // ID byte before slot 1
  logic [VN_W-1:0]             f_n;
  logic [VN_W-1:0]             s_n;
  logic                        s_inc;          // slot 1 goes into this vector
  logic [POS_W:0]              pad_n;          // bytes to the next word boundary
  item_e                       item;
  logic [8*(WB+1)-1:0]         f_vec;          // first part with its ID byte
  logic [8*(WB+1)-1:0]         s_vec;          // slot 1 with its ID byte
  logic [8*VEC_B-1:0]          pack_vec;
  logic [VN_W-1:0]             pack_n;
  logic                        pack_go;        // the pack stage writes the vector register
  // Vector register
  logic                        vec_valid_q;
  logic [8*VEC_B-1:0]          vec_q;          // bytes, above vec_n_q zero
  logic [VN_W-1:0]             vec_n_q;
  logic                        vec_marker_q;   // pad of a marker
  logic [SRC_W-1:0]            vec_src_q;      // the marker's input
  // Accumulator stage
  logic [8*ACC_B-1:0]          acc_q;          // bytes, byte 0 leaves first
  logic [8*ACC_B-1:0]          acc_d;
  logic [ACCN_W-1:0]           acc_n_q;        // bytes held; bytes above are zero
  logic [ACCN_W-1:0]           acc_n_d;
  logic [NUM_SOURCES-1:0]      mk_pend_q;      // per input: a marker's words still ahead
  logic [NUM_SOURCES-1:0]      mk_pend_d;
  logic [LEFT_W-1:0]           mk_left_q       [NUM_SOURCES];  // words before the marker
  logic [LEFT_W-1:0]           mk_left_d       [NUM_SOURCES];
  logic [NUM_SOURCES-1:0]      done_now;       // the last word ahead of a marker leaves now
  logic [NUM_SOURCES-1:0]      done_zero_d;    // a marker with no word ahead: done next cycle
  logic [NUM_SOURCES-1:0]      done_zero_q;
  logic                        emit;           // low word leaves this cycle
  logic [8*ACC_B-1:0]          sh_acc;         // accumulator after the emit
  logic [ACCN_W-1:0]           sh_n;
  logic                        acc_take;       // the vector is appended this cycle

  for (genvar k = 0; k < NUM_SOURCES; k++) begin : g_id
    assign id_byte[k] = src_id_byte(k, NUM_CORES, NUM_TAPS);
  end

  // ---------------------------------------------------------------------------------------
  // Pack stage: parts of the pair, ID bytes and the sync frame decision
  // ---------------------------------------------------------------------------------------
  assign f_data   = half_q ? in_data1_i : in_data0_i;
  assign f_nbytes = half_q ? in_nbytes1_i : in_nbytes0_i;
  assign f_sop    = half_q | in_sop0_i;
  assign f_marker = ~half_q & in_marker0_i;
  assign f_src    = half_q ? in_src1_i : in_src0_i;
  assign s_valid  = ~half_q & in_valid1_i;

  assign period_eff = (sync_period_i < SYNC_PERIOD_MIN) ? SYNC_PERIOD_MIN : sync_period_i;
  assign due_now = sync_pend_q | (bcnt_q >= BCNT_W'(period_eff));
  assign f_id = f_sop & (~chunk_open_q | (f_src != chunk_src_q));
  assign f_n = VN_W'(f_nbytes) + VN_W'(f_id);
  // Slot 1 starts a packet: it waits for a sync frame that falls due within slot 0's bytes.
  assign due_after_f = due_now |
                       (({1'b0, bcnt_q} + (BCNT_W + 1)'(f_n)) >= (BCNT_W + 1)'(period_eff));
  assign s_id = (in_src1_i != f_src);
  assign s_n = VN_W'(in_nbytes1_i) + VN_W'(s_id);
  assign s_inc = s_valid & ~due_after_f;
  assign pad_n = ((POS_W + 1)'(WB) - (POS_W + 1)'(pos_q)) & (POS_W + 1)'(WB - 1);

  always_comb begin
    if (f_marker) begin
      item = IT_MARK;
    end else if (f_sop && due_now) begin
      item = IT_SYNC;
    end else begin
      item = IT_DATA;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pack stage: the vector
  // ---------------------------------------------------------------------------------------
  assign f_vec = f_id ? {f_data, id_byte[f_src]} : {8'h00, f_data};
  assign s_vec = s_id ? {in_data1_i, id_byte[in_src1_i]} : {8'h00, in_data1_i};

  always_comb begin
    pack_vec = '0;
    pack_n   = '0;
    unique case (item)
      IT_DATA: begin
        pack_vec = (8 * VEC_B)'(f_vec);
        pack_n   = f_n;
        if (s_inc) begin
          // f_n is 1 to WB here (slot 0 is partial), so slot 1 ends within VEC_B bytes.
          pack_vec = pack_vec | ((8 * VEC_B)'(s_vec) << {f_n, 3'b000});
          pack_n   = f_n + s_n;
        end
      end
      IT_SYNC: begin
        pack_vec = (8 * VEC_B)'({SYNC_FRAME_BYTES{FUN_SYNC_BYTE}}) << {pad_n, 3'b000};
        pack_n   = VN_W'(pad_n) + VN_W'(SYNC_FRAME_BYTES);
      end
      IT_MARK: begin
        pack_n = VN_W'(pad_n);
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Pack stage: handshake and state
  // ---------------------------------------------------------------------------------------
  assign pack_go = in_valid_i & (~vec_valid_q | acc_take);
  // A sync vector does not consume the pair; a split pair is consumed with its slot 1.
  assign in_ready_o = pack_go & ((item == IT_MARK) | ((item == IT_DATA) & ~(s_valid & ~s_inc)));

  always_comb begin
    half_d       = half_q;
    chunk_open_d = chunk_open_q;
    chunk_src_d  = chunk_src_q;
    if (pack_go) begin
      unique case (item)
        IT_DATA: begin
          half_d       = s_valid & ~s_inc;
          chunk_open_d = 1'b1;
          chunk_src_d  = s_inc ? in_src1_i : f_src;
        end
        IT_SYNC, IT_MARK: begin
          chunk_open_d = 1'b0;
        end
        default: ;
      endcase
    end
  end

  // Bytes since the last sync frame started: ID bytes, packet bytes and the frame itself;
  // pads do not count.
  always_comb begin
    bcnt_d      = bcnt_q;
    sync_pend_d = sync_pend_q | (en_i & ~en_q);
    if (pack_go && item == IT_SYNC) begin
      bcnt_d      = BCNT_W'(SYNC_FRAME_BYTES);
      sync_pend_d = 1'b0;
    end else if (pack_go && item == IT_DATA) begin
      bcnt_d = (bcnt_q > BCNT_MAX - BCNT_W'(pack_n)) ? BCNT_MAX : bcnt_q + BCNT_W'(pack_n);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      half_q       <= 1'b0;
      chunk_open_q <= 1'b0;
      chunk_src_q  <= '0;
      pos_q        <= '0;
      bcnt_q       <= '0;
      sync_pend_q  <= 1'b0;
      en_q         <= 1'b0;
      vec_valid_q  <= 1'b0;
    end else begin
      half_q       <= half_d;
      chunk_open_q <= chunk_open_d;
      chunk_src_q  <= chunk_src_d;
      bcnt_q       <= bcnt_d;
      sync_pend_q  <= sync_pend_d;
      en_q         <= en_i;
      if (pack_go) begin
        pos_q <= pos_q + POS_W'(pack_n);
      end
      vec_valid_q <= pack_go | (vec_valid_q & ~acc_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_go) begin
      vec_q        <= pack_vec;
      vec_n_q      <= pack_n;
      vec_marker_q <= (item == IT_MARK);
      vec_src_q    <= f_src;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Accumulator stage
  // ---------------------------------------------------------------------------------------
  assign out_valid_o = (acc_n_q >= WB_N);
  assign out_data_o  = acc_q[W-1:0];
  assign emit        = out_valid_o & out_ready_i;
  assign sh_acc      = emit ? (acc_q >> W) : acc_q;
  assign sh_n        = emit ? (acc_n_q - WB_N) : acc_n_q;
  // Sums are one bit wider than a byte count, so they cannot wrap.
  assign acc_take    = vec_valid_q &
                       (({1'b0, sh_n} + (ACCN_W + 1)'(vec_n_q)) <= (ACCN_W + 1)'(ACC_B));

  always_comb begin
    acc_d   = sh_acc;
    acc_n_d = sh_n;
    if (acc_take) begin
      acc_d   = sh_acc | ((8 * ACC_B)'(vec_q) << {sh_n, 3'b000});
      acc_n_d = sh_n + ACCN_W'(vec_n_q);
    end
  end

  // Flush marker: its pad brings the count to a word boundary, so the words ahead of the
  // marker point are the count's word part; each word out takes one off. The marker
  // completes in the cycle its last word leaves (or in the next one when none is ahead), so
  // the done is a register ANDed with out_ready_i. A second marker of the same input appended
  // before that moves the point to its own, later one.
  always_comb begin
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      mk_left_d[k] = mk_left_q[k];
      if (emit && mk_left_q[k] != '0) mk_left_d[k] = mk_left_q[k] - LEFT_W'(1);
      done_now[k]    = mk_pend_q[k] & emit & (mk_left_q[k] == LEFT_W'(1));
      mk_pend_d[k]   = mk_pend_q[k] & ~done_now[k];
      done_zero_d[k] = 1'b0;
      if (acc_take && vec_marker_q && vec_src_q == SRC_W'(k)) begin
        mk_pend_d[k] = 1'b1;
        mk_left_d[k] = LEFT_W'(acc_n_d >> POS_W);
        if (mk_left_d[k] == '0) begin
          mk_pend_d[k]   = 1'b0;
          done_zero_d[k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_n_q     <= '0;
      mk_pend_q   <= '0;
      done_zero_q <= '0;
      for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
        mk_left_q[k] <= '0;
      end
    end else begin
      acc_n_q     <= acc_n_d;
      mk_pend_q   <= mk_pend_d;
      done_zero_q <= done_zero_d;
      mk_left_q   <= mk_left_d;
    end
  end

  assign marker_done_o = done_now | done_zero_q;

  // The accumulator bytes above acc_n_q must read zero (vectors are OR-ed in), so the data
  // register is reset like control state.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (emit || acc_take) begin
      acc_q <= acc_d;
    end
  end

  assign empty_o = ~in_valid_i & ~half_q & ~vec_valid_q & (acc_n_q == '0) & (mk_pend_q == '0) &
                   (done_zero_q == '0);
  assign part_o  = ~in_valid_i & ~half_q & ~vec_valid_q & (acc_n_q < WB_N) & (mk_pend_q == '0) &
                   (done_zero_q == '0);

endmodule
