// idl_funnel_fmt: funnel formatter. Packs source-ID bytes and packet bytes densely into
//   W-bit output words (doc/stream.rst, Funnel stream), inserts alignment sync frames and
//   pads at flush markers.
// Function: a 2*W/8-byte accumulator; the low word leaves when full. Each input word
//   appends its valid bytes, preceded by the input's ID byte when it opens a chunk (first
//   word of a packet from another input than the open chunk, or after a pad or sync frame).
//   At the first packet start after FUN_SYNC_PERIOD bytes (and after FUN_CTRL.EN rises) it
//   pads to the word boundary with FUN_PAD, appends eight FUN_SYNC_BYTE, and opens a chunk.
//   A flush marker appends nothing: the current word is padded, and once every word has
//   left, marker_done_o pulses for the marker's input.
// Latency: 1 cycle from an input word to the accumulator; the output word is a register.
// Throughput: one output word per cycle while input words arrive; an input word plus an ID
//   byte (up to W/8 + 1 bytes) is accepted whenever it fits, and the accumulator then holds
//   a full word, so the output does not bubble. A sync frame costs 1 to 3 cycles of input.
// Handshakes: in valid/ready (ready may depend on out_ready_i); out valid/ready, words
//   held until taken. Backpressure loses no byte: the accumulator only shifts on out_ready_i.
module idl_funnel_fmt #(
  parameter int unsigned NUM_CORES = 4,   // instruction inputs
  parameter int unsigned NUM_TAPS  = 4,   // bus inputs
  parameter int unsigned W         = 64,  // word width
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
  // input words from the arbiter (through a skid buffer)
  input  logic                   in_valid_i,     // word available
  output logic                   in_ready_o,     // word taken
  input  logic [W-1:0]           in_data_i,      // packet bytes
  input  logic [NB_W-1:0]        in_nbytes_i,    // valid bytes
  input  logic                   in_marker_i,    // flush marker
  input  logic                   in_sop_i,       // first word of a packet (or a marker)
  input  logic [SRC_W-1:0]       in_src_i,       // input number
  // output words
  output logic                   out_valid_o,    // full word
  input  logic                   out_ready_i,    // word taken
  output logic [W-1:0]           out_data_o,     // stream bytes, byte 0 first
  // flush
  output logic [NUM_SOURCES-1:0] marker_done_o,  // pulse: marker of input written out
  // status
  output logic                   empty_o         // nothing held
);
  import idl_pkg::*;

  localparam int unsigned WB = W / 8;
  localparam int unsigned ACC_B = 2 * WB;  // accumulator bytes
  localparam int unsigned ACCN_W = $clog2(ACC_B + 1);
  localparam int unsigned BCNT_W = 17;  // bytes since a sync frame
  localparam logic [BCNT_W-1:0] BCNT_MAX = '1;
  localparam logic [15:0] SYNC_PERIOD_MIN = 16'd64;
  localparam logic [ACCN_W-1:0] WB_N = ACCN_W'(WB);
  localparam logic [ACCN_W-1:0] ACC_N = ACCN_W'(ACC_B);
  localparam logic [ACCN_W-1:0] SYNC_N = ACCN_W'(SYNC_FRAME_BYTES);

  typedef enum logic [1:0] {
    F_RUN,         // append input words
    F_SYNC_PAD,    // pad the current word before a sync frame
    F_SYNC_FF,     // append the sync frame bytes
    F_FLUSH_WAIT   // marker seen: wait until every word has left
  } fmt_state_e;

  if (W != 32 && W != 64) begin : g_param_check
    $error("idl_funnel_fmt: W must be 32 or 64");
  end

  logic [NUM_SOURCES-1:0][7:0] id_byte;        // ID byte of each input
  fmt_state_e                  state_q;
  fmt_state_e                  state_d;
  logic [2*W-1:0]              acc_q;          // bytes, byte 0 leaves first
  logic [2*W-1:0]              acc_d;
  logic [ACCN_W-1:0]           acc_n_q;        // bytes held; bytes above are zero
  logic [ACCN_W-1:0]           acc_n_d;
  logic                        chunk_open_q;   // a chunk is open (no ID needed)
  logic                        chunk_open_d;
  logic [SRC_W-1:0]            last_src_q;     // input of the open chunk
  logic [SRC_W-1:0]            last_src_d;
  logic [SRC_W-1:0]            flush_src_q;    // input of the marker being completed
  logic [SRC_W-1:0]            flush_src_d;
  logic [BCNT_W-1:0]           bcnt_q;         // bytes since the last sync frame started
  logic [BCNT_W-1:0]           bcnt_d;
  logic                        sync_due_q;     // next packet start gets a sync frame
  logic                        sync_due_d;
  logic                        en_q;           // FUN_CTRL.EN, delayed: rise detection
  logic [NUM_SOURCES-1:0]      done_d;
  logic                        emit;           // low word leaves this cycle
  logic [2*W-1:0]              sh_acc;         // accumulator after the emit
  logic [ACCN_W-1:0]           sh_n;
  logic [ACCN_W-1:0]           sh_n_up;        // sh_n rounded up to a word boundary
  logic                        need_id;
  logic [W+7:0]                vec;            // bytes to append, byte 0 first
  logic [ACCN_W-1:0]           vec_n;
  logic [W-1:0]                data_m;         // input bytes beyond nbytes cleared
  logic                        fits;
  logic                        app_in;         // append the input word
  logic                        app_sync;       // append the sync frame bytes
  logic [15:0]                 period_eff;

  for (genvar k = 0; k < NUM_SOURCES; k++) begin : g_id
    assign id_byte[k] = src_id_byte(k, NUM_CORES, NUM_TAPS);
  end

  // ---------------------------------------------------------------------------------------
  // Output side and the bytes offered for appending
  // ---------------------------------------------------------------------------------------
  assign out_valid_o = (acc_n_q >= WB_N);
  assign out_data_o  = acc_q[W-1:0];
  assign emit        = out_valid_o & out_ready_i;
  assign sh_acc      = emit ? (acc_q >> W) : acc_q;
  assign sh_n        = emit ? (acc_n_q - WB_N) : acc_n_q;
  assign sh_n_up     = (sh_n + ACCN_W'(WB - 1)) & ~ACCN_W'(WB - 1);

  always_comb begin
    for (int unsigned b = 0; b < WB; b++) begin
      data_m[8*b+:8] = (NB_W'(b) < in_nbytes_i) ? in_data_i[8*b+:8] : 8'h00;
    end
  end

  assign need_id = in_sop_i & (~chunk_open_q | (in_src_i != last_src_q));
  assign vec     = need_id ? {data_m, id_byte[in_src_i]} : {8'h00, data_m};
  assign vec_n   = ACCN_W'(in_nbytes_i) + ACCN_W'(need_id);
  // Sums are one bit wider than a byte count, so they cannot wrap.
  assign fits    = ({1'b0, sh_n} + {1'b0, vec_n}) <= {1'b0, ACC_N};

  // ---------------------------------------------------------------------------------------
  // Sequencing: packets, sync frames, flush markers
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d      = state_q;
    chunk_open_d = chunk_open_q;
    flush_src_d  = flush_src_q;
    acc_n_d      = sh_n;
    app_in       = 1'b0;
    app_sync     = 1'b0;
    in_ready_o   = 1'b0;
    done_d       = '0;
    unique case (state_q)
      F_RUN: begin
        if (in_valid_i && in_marker_i) begin
          in_ready_o   = 1'b1;
          acc_n_d      = sh_n_up;
          chunk_open_d = 1'b0;
          flush_src_d  = in_src_i;
          state_d      = F_FLUSH_WAIT;
        end else if (in_valid_i && in_sop_i && sync_due_q) begin
          state_d = F_SYNC_PAD;
        end else if (in_valid_i && fits) begin
          in_ready_o   = 1'b1;
          app_in       = 1'b1;
          acc_n_d      = sh_n + vec_n;
          chunk_open_d = 1'b1;
        end
      end
      F_SYNC_PAD: begin
        acc_n_d = sh_n_up;
        state_d = F_SYNC_FF;
      end
      F_SYNC_FF: begin
        if ({1'b0, sh_n} + {1'b0, SYNC_N} <= {1'b0, ACC_N}) begin
          app_sync     = 1'b1;
          acc_n_d      = sh_n + SYNC_N;
          chunk_open_d = 1'b0;
          state_d      = F_RUN;
        end
      end
      F_FLUSH_WAIT: begin
        if (sh_n == '0) begin
          done_d[flush_src_q] = 1'b1;
          state_d             = F_RUN;
        end
      end
      default: state_d = F_RUN;
    endcase
  end

  assign last_src_d = app_in ? in_src_i : last_src_q;

  // Accumulator data: shift on emit, then place the appended bytes at sh_n.
  always_comb begin
    acc_d = sh_acc;
    if (app_in) begin
      acc_d = sh_acc | ({{(W - 8) {1'b0}}, vec} << {sh_n, 3'b000});
    end else if (app_sync) begin
      acc_d = sh_acc | ({{(2 * W - 8 * SYNC_FRAME_BYTES){1'b0}},
                         {SYNC_FRAME_BYTES{FUN_SYNC_BYTE}}} << {sh_n, 3'b000});
    end
  end

  // Sync frame period: bytes appended since the last sync frame started.
  assign period_eff = (sync_period_i < SYNC_PERIOD_MIN) ? SYNC_PERIOD_MIN : sync_period_i;
  always_comb begin
    bcnt_d     = bcnt_q;
    sync_due_d = sync_due_q | (bcnt_q >= BCNT_W'(period_eff)) | (en_i & ~en_q);
    if (app_sync) begin
      bcnt_d     = BCNT_W'(SYNC_FRAME_BYTES);
      sync_due_d = 1'b0;
    end else if (app_in) begin
      bcnt_d = (bcnt_q > BCNT_MAX - BCNT_W'(vec_n)) ? BCNT_MAX : bcnt_q + BCNT_W'(vec_n);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q       <= F_RUN;
      acc_n_q       <= '0;
      chunk_open_q  <= 1'b0;
      last_src_q    <= '0;
      flush_src_q   <= '0;
      bcnt_q        <= '0;
      sync_due_q    <= 1'b0;
      en_q          <= 1'b0;
      marker_done_o <= '0;
    end else begin
      state_q       <= state_d;
      acc_n_q       <= acc_n_d;
      chunk_open_q  <= chunk_open_d;
      flush_src_q   <= flush_src_d;
      bcnt_q        <= bcnt_d;
      sync_due_q    <= sync_due_d;
      en_q          <= en_i;
      marker_done_o <= done_d;
      last_src_q    <= last_src_d;
    end
  end

  // The accumulator bytes above acc_n_q must read zero (padding relies on it), so the
  // data register is reset like control state.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (emit || app_in || app_sync) begin
      acc_q <= acc_d;
    end
  end

  assign empty_o = (acc_n_q == '0) & (state_q == F_RUN);

endmodule
