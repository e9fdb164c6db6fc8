// idl_pktz: packetizer of one source, in the source's clock domain.
// Function: turns each message into one packet {header, length, changed low timestamp
//   bytes, payload} (doc/stream.rst, Packets) and writes it as W-bit words from byte 0 into
//   the source's dual-clock FIFO; a message flagged flush is followed by a flush marker
//   word, and flush with nbytes 0 writes only the marker.
// Pipeline: stage 1 registers the message with its timestamp byte count tsn (compared with
//   the previous packet's timestamp at acceptance); stage 2 holds the assembled packet as a
//   byte vector that shifts down one word per written word. A message taken while stage 1
//   is empty and stage 2 is free is assembled straight into stage 2. A packet (and its
//   marker) is started only when fifo_free_i covers all its words, then written on
//   consecutive cycles.
// Latency: 1 cycle from msg.valid & msg.ready to the first word with both stages free, else
//   2. Throughput: one word per cycle; the next packet moves into stage 2 while the last word
//   of the previous one goes out, so back-to-back packets leave no gap.
// Handshakes: msg valid/ready; out valid/ready (out.ready is the FIFO's write ready).
//   fifo_free_i is the FIFO's free word count seen from its write side; it must not count
//   the word written in the same cycle as free (it is a registered count).
module idl_pktz #(
  parameter int unsigned  W      = 64,                   // word width in bits (FUNNEL_W)
  localparam int unsigned FREE_W = idl_pkg::PKTZ_FREE_W  // width of fifo_free_i
) (
  // clock and reset (source domain)
  input  logic              clk_i,        // source clock
  input  logic              rst_ni,       // synchronous reset, active low
  // message input from the encoder
  idl_msg_if.pktz           msg,          // one message per transfer
  // word output into the dual-clock FIFO
  idl_word_if.tx            out,          // W-bit words, NUM_LINKS = 1
  input  logic [FREE_W-1:0] fifo_free_i,  // free FIFO words (conservative, write side)
  // status
  output logic              idle_o        // no message or packet held
);
  import idl_pkg::*;

  localparam int unsigned WB = W / 8;  // bytes per word
  localparam int unsigned WB_W = $clog2(WB);  // byte index in a word
  localparam int unsigned NB_W = $clog2(WB) + 1;  // 0..WB
  localparam int unsigned PKT_W = (MAX_PKT_BYTES + WB - 1) / WB;  // words of a packet
  localparam int unsigned BUF_B = PKT_W * WB;  // packet buffer bytes
  localparam int unsigned WCNT_W = $clog2(PKT_W + 2);  // 0..PKT_W + 1 words
  localparam int unsigned PLEN_W = $clog2(MAX_PKT_BYTES + 1);  // 0..MAX_PKT_BYTES
  localparam logic [PKT_TSN_W-1:0] TSN_FULL = PKT_TSN_W'(TS_BYTES);

  if (W != 32 && W != 64) begin : g_param_check
    $error("idl_pktz: W must be 32 or 64");
  end
  if (WCNT_W > FREE_W) begin : g_param_check_free
    $error("idl_pktz: fifo_free_i is narrower than a packet's word count");
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: registered message
  // ---------------------------------------------------------------------------------------
  logic                   s1_valid_q;
  logic                   s1_valid_d;
  pkt_type_e              s1_type_q;
  logic [MSG_LEN_W-1:0]   s1_len_q;
  logic [MSG_BYTES*8-1:0] s1_payload_q;
  logic [TS_W-1:0]        s1_ts_q;
  logic [PKT_TSN_W-1:0]   s1_tsn_q;
  logic                   s1_flush_q;
  logic                   s1_pkt_q;       // a packet is written (not marker only)
  logic [TS_W-1:0]        prev_ts_q;      // timestamp of the last packet accepted
  logic                   ts_known_q;     // prev_ts_q holds a packet's timestamp
  logic                   ts_known_d;
  logic                   msg_fire;
  logic                   msg_has_pkt;    // message produces a packet
  logic [PKT_TSN_W-1:0]   msg_tsn;        // changed low timestamp bytes
  logic                   s1_to_s2;       // stage 1 moves into stage 2
  logic                   byp;            // the message taken now goes straight to stage 2
  logic                   s2_load;        // stage 2 takes a packet
  // Assembly source: stage 1, or the message itself when it bypasses stage 1
  pkt_type_e              a_type;
  logic [MSG_LEN_W-1:0]   a_len;
  logic [MSG_BYTES*8-1:0] a_payload;
  logic [TS_W-1:0]        a_ts;
  logic [PKT_TSN_W-1:0]   a_tsn;
  logic                   a_flush;
  logic                   a_pkt;

  // Stage 2: packet being written
  logic                   s2_valid_q;
  logic [BUF_B*8-1:0]     s2_bytes_q;     // remaining packet bytes, next word in the low W
  logic [WCNT_W-1:0]      s2_left_q;      // packet words left to write
  logic [NB_W-1:0]        s2_last_nb_q;   // valid bytes of the packet's last word
  logic                   s2_flush_q;     // marker follows the packet
  logic                   s2_busy_q;      // first word written, rest follows back to back
  logic                   s2_valid_d;
  logic                   s2_busy_d;
  logic [WCNT_W-1:0]      s2_left_d;
  logic                   s2_flush_d;
  logic [WCNT_W-1:0]      s2_total;       // words still to write, marker included
  logic                   s2_start_ok;    // FIFO has room for the whole packet
  logic                   s2_marker;      // the word offered now is the marker
  logic                   out_fire;
  logic                   s2_last_fire;   // last word of the packet (or marker) written

  // Next-state values of stage 2
  logic [BUF_B*8-1:0]     asm_bytes;      // assembled packet bytes
  logic [PLEN_W-1:0]      asm_len;        // packet length in bytes
  logic [WCNT_W-1:0]      asm_words;      // packet words
  logic [NB_W-1:0]        asm_last_nb;

  // ---------------------------------------------------------------------------------------
  // Message acceptance and timestamp byte count
  // ---------------------------------------------------------------------------------------
  assign msg_has_pkt = ~(msg.flush & (msg.nbytes == '0));
  assign s1_to_s2    = s1_valid_q & (~s2_valid_q | s2_last_fire);
  assign msg.ready   = ~s1_valid_q | s1_to_s2;
  assign msg_fire    = msg.valid & msg.ready;
  // Stage 1 empty and stage 2 free (or writing its last word): no packet is ahead of the
  // message, so it can skip stage 1 without changing the order.
  assign byp         = msg_fire & ~s1_valid_q & (~s2_valid_q | s2_last_fire);
  assign s2_load     = s1_to_s2 | byp;

  // tsn = position of the highest timestamp byte that differs from the previous packet's,
  // plus one; all six for PKT_SYNC and for the first packet after reset.
  always_comb begin
    msg_tsn = '0;
    for (int unsigned b = 0; b < TS_BYTES; b++) begin
      if (msg.ts[8*b+:8] != prev_ts_q[8*b+:8]) begin
        msg_tsn = PKT_TSN_W'(b + 1);
      end
    end
    if (msg.mtype == PKT_SYNC || !ts_known_q) begin
      msg_tsn = TSN_FULL;
    end
  end

  // Stage 1 control: full from acceptance until the packet moves on.
  always_comb begin
    s1_valid_d = s1_valid_q;
    ts_known_d = ts_known_q | (msg_fire & msg_has_pkt);
    if (msg_fire && !byp) begin
      s1_valid_d = 1'b1;
    end else if (s1_to_s2) begin
      s1_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      ts_known_q <= 1'b0;
    end else begin
      s1_valid_q <= s1_valid_d;
      ts_known_q <= ts_known_d;
    end
  end

  // Length, tsn and the flush and packet flags set stage 2's word count and marker: control
  // state, reset. Type, payload and timestamp are datapath, loaded with the message.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_len_q   <= '0;
      s1_tsn_q   <= '0;
      s1_flush_q <= 1'b0;
      s1_pkt_q   <= 1'b0;
    end else if (msg_fire) begin
      s1_len_q   <= msg.nbytes;
      s1_tsn_q   <= msg_tsn;
      s1_flush_q <= msg.flush;
      s1_pkt_q   <= msg_has_pkt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (msg_fire) begin
      s1_type_q    <= msg.mtype;
      s1_payload_q <= msg.payload;
      s1_ts_q      <= msg.ts;
    end
  end

  always_ff @(posedge clk_i) begin
    if (msg_fire && msg_has_pkt) begin
      prev_ts_q <= msg.ts;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Packet assembly (stage 1, or the bypassing message, to stage 2): byte k of the packet
  // ---------------------------------------------------------------------------------------
  assign a_type    = s1_valid_q ? s1_type_q : msg.mtype;
  assign a_len     = s1_valid_q ? s1_len_q : msg.nbytes;
  assign a_payload = s1_valid_q ? s1_payload_q : msg.payload;
  assign a_ts      = s1_valid_q ? s1_ts_q : msg.ts;
  assign a_tsn     = s1_valid_q ? s1_tsn_q : msg_tsn;
  assign a_flush   = s1_valid_q ? s1_flush_q : msg.flush;
  assign a_pkt     = s1_valid_q ? s1_pkt_q : msg_has_pkt;

  always_comb begin
    asm_bytes = '0;
    asm_bytes[7:0]  = {a_type, 1'b0, a_tsn};
    asm_bytes[15:8] = 8'(a_len);
    for (int unsigned k = PKT_HDR_BYTES; k < BUF_B; k++) begin
      for (int unsigned t = 0; t <= TS_BYTES; t++) begin
        if (a_tsn == PKT_TSN_W'(t)) begin
          if (k < PKT_HDR_BYTES + t) begin
            asm_bytes[8*k+:8] = a_ts[8*(k-PKT_HDR_BYTES)+:8];
          end else if (k - PKT_HDR_BYTES - t < MSG_BYTES &&
                       k - PKT_HDR_BYTES - t < 32'(a_len)) begin
            asm_bytes[8*k+:8] = a_payload[8*(k-PKT_HDR_BYTES-t)+:8];
          end
        end
      end
    end
  end

  // Length, word count and the byte count of the last word.
  always_comb begin
    asm_len     = PLEN_W'(PKT_HDR_BYTES) + PLEN_W'(a_tsn) + PLEN_W'(a_len);
    asm_words   = WCNT_W'((asm_len + PLEN_W'(WB - 1)) >> WB_W);
    asm_last_nb = (asm_len[WB_W-1:0] == '0) ? NB_W'(WB) : NB_W'(asm_len[WB_W-1:0]);
    if (!a_pkt) begin
      asm_words = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: word output
  // ---------------------------------------------------------------------------------------
  assign s2_total     = s2_left_q + WCNT_W'(s2_flush_q);
  assign s2_start_ok  = FREE_W'(s2_total) <= fifo_free_i;
  assign s2_marker    = (s2_left_q == '0);
  assign out_fire     = out.valid & out.ready;
  assign s2_last_fire = out_fire & (s2_total == WCNT_W'(1));

  assign out.valid  = s2_valid_q & (s2_busy_q | s2_start_ok);
  assign out.data   = s2_marker ? '0 : s2_bytes_q[W-1:0];
  assign out.marker = s2_marker;
  assign out.eop    = s2_marker | (s2_left_q == WCNT_W'(1));
  assign out.nbytes = s2_marker ? '0 : (s2_left_q == WCNT_W'(1)) ? s2_last_nb_q : NB_W'(WB);

  // Stage 2 control: load a packet, count its words down, drop the marker flag once written.
  always_comb begin
    s2_valid_d = s2_valid_q;
    s2_busy_d  = s2_busy_q;
    s2_left_d  = s2_left_q;
    s2_flush_d = s2_flush_q;
    if (s2_load) begin
      s2_valid_d = 1'b1;
      s2_busy_d  = 1'b0;
      s2_left_d  = asm_words;
      s2_flush_d = a_flush;
    end else if (s2_last_fire) begin
      s2_valid_d = 1'b0;
      s2_busy_d  = 1'b0;
    end else if (out_fire) begin
      s2_busy_d = 1'b1;
      if (s2_marker) begin
        s2_flush_d = 1'b0;
      end else begin
        s2_left_d = s2_left_q - WCNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_busy_q  <= 1'b0;
      s2_left_q  <= '0;
      s2_flush_q <= 1'b0;
    end else begin
      s2_valid_q <= s2_valid_d;
      s2_busy_q  <= s2_busy_d;
      s2_left_q  <= s2_left_d;
      s2_flush_q <= s2_flush_d;
    end
  end

  // Datapath: load the assembled packet, then shift one word down per word written.
  always_ff @(posedge clk_i) begin
    if (s2_load) begin
      s2_bytes_q   <= asm_bytes;
      s2_last_nb_q <= asm_last_nb;
    end else if (out_fire) begin
      s2_bytes_q <= s2_bytes_q >> W;
    end
  end

  assign idle_o = ~s1_valid_q & ~s2_valid_q;

endmodule
