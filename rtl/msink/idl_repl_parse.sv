// idl_repl_parse: funnel stream parser and per-output source filters of the replicator
//   (doc/tport.rst, Replicator), trace domain.
// Function: classifies every byte of the offered funnel word from the stream grammar
//   (chunk-boundary bytes: pad, sync-frame byte, ID byte, packet header; a header's length
//   byte and tsn + L further bytes), follows each chunk's source and gives, per output, the
//   bytes of dropped chunks (to be replaced by FUN_PAD) and whether the word is left out (it
//   holds a replaced byte and only replaced or pad bytes).
// Latency: combinational from word_i and the parser state (idl_repl registers the result);
//   the state advances at adv_i (the word leaves the funnel).
// Handshakes: none. filter_i is read at each chunk's ID byte; a chunk keeps its decision.
// Timing: the element chain visits up to W/8 positions, each an AND-OR of one-hot compares
//   prepared in parallel (next element position of every byte).
module idl_repl_parse
  import idl_pkg::*;
  import idl_tport_pkg::*;
#(
  parameter int unsigned W = 64,         // funnel word width, 32 or 64
  localparam int unsigned NOUT = REPL_OUTS,
  localparam int unsigned NB   = W / 8
) (
  input  logic                             clk_i,     // trace clock
  input  logic                             rst_ni,    // synchronous reset, active low
  input  logic [W-1:0]                     word_i,    // offered funnel word
  input  logic                             adv_i,     // the word leaves the funnel
  input  logic [NOUT-1:0][NUM_SRC_IDS-1:0] filter_i,  // sources passed, per output
  output logic [NOUT-1:0][NB-1:0]          repl_o,    // bytes replaced, per output
  output logic [NOUT-1:0]                  omit_o     // the word is left out of output o
);

  // Positions are counted in bytes from byte 0 of the offered word. A packet is at most
  // 2 + 7 + 255 bytes when its header and length byte are taken at face value.
  localparam int unsigned POS_W = 10;

  logic [NB-1:0][7:0]      b;          // bytes of the word
  logic [NB-1:0]           is_bnd;     // byte value is a chunk-boundary byte
  logic [NB-1:0]           is_pad;
  logic [NB-1:0]           is_id;
  logic [NB-1:0][POS_W-1:0] nxt;       // next element position if an element starts here
  logic [POS_W-1:0]        p0;         // first element start in this word
  logic [NB-1:0]           start;      // an element starts at this byte
  logic [NB-1:0][NB-1:0]   link;       // link[q][r]: the element at q is followed by one at r
  logic [NOUT-1:0][NB-1:0] pass;       // the byte belongs to a kept chunk (or is kept)
  logic [NB-1:0]           pad_elem;   // the byte is a pad at a chunk boundary
  // state
  logic [POS_W-1:0]        skip_q;     // bytes of the open packet before the next element
  logic [POS_W-1:0]        skip_d;
  logic                    lenpend_q;  // the open packet's length byte is byte 0
  logic                    lenpend_d;
  logic [PKT_TSN_W-1:0]    tsn_q;      // its timestamp byte count
  logic [PKT_TSN_W-1:0]    tsn_d;
  logic [NOUT-1:0]         cur_q;      // decision of the open chunk, per output
  logic [NOUT-1:0]         cur_d;

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_repl_parse: W must be 32 or 64");
  end

  // ---- per-byte decode (parallel) ----------------------------------------------------------
  // The bytes are a continuous assignment, not part of the loop below: a header at byte q
  // takes its length from byte q + 1, which the loop would assign only in its next
  // iteration, so the read would return the byte left there by the block's previous
  // evaluation (the previous word) wherever the simulator runs the block in statement order.
  assign b = word_i;

  always_comb begin
    for (int unsigned q = 0; q < NB; q++) begin
      is_pad[q] = (b[q] == FUN_PAD);
      is_id[q]  = (b[q][7:4] == FUN_ID_BASE[7:4]) && (b[q] != FUN_SYNC_BYTE);
      is_bnd[q] = is_pad[q] || (b[q][7:4] == FUN_ID_BASE[7:4]);
      // a header here is followed by its length byte at q + 1 (the last byte's header has
      // its length in the next word: no next position, handled by lenpend)
      if (is_bnd[q] || q == NB - 1) begin
        nxt[q] = POS_W'(q + 1);
      end else begin
        nxt[q] = POS_W'(q + PKT_HDR_BYTES) + POS_W'(b[q][PKT_TSN_W-1:0]) +
                 POS_W'(b[(q < NB - 1) ? q + 1 : q]);
      end
    end
  end

  // First element: after the open packet's remaining bytes.
  assign p0 = lenpend_q ? POS_W'(1) + POS_W'(tsn_q) + POS_W'(b[0]) : skip_q;

  always_comb begin
    for (int unsigned q = 0; q < NB; q++) begin
      for (int unsigned r = 0; r < NB; r++) begin
        link[q][r] = (r > q) && (nxt[q] == POS_W'(r));
      end
    end
  end

  // The chain: an element starts at r when p0 is r or an earlier element ends at r.
  always_comb begin
    for (int unsigned r = 0; r < NB; r++) begin
      start[r] = (p0 == POS_W'(r));
      for (int unsigned q = 0; q < r; q++) begin
        start[r] = start[r] || (start[q] && link[q][r]);
      end
    end
  end

  // ---- chunk decisions per output ----------------------------------------------------------
  always_comb begin
    for (int unsigned o = 0; o < NOUT; o++) begin
      logic c;
      c = cur_q[o];
      for (int unsigned q = 0; q < NB; q++) begin
        if (start[q] && is_id[q]) begin
          c = (b[q][3:0] < 4'(NUM_SRC_IDS)) ? filter_i[o][b[q][3:0]] : &filter_i[o];
        end else if (start[q] && is_bnd[q]) begin
          c = 1'b1;  // pad or sync frame: kept, and closes the chunk
        end
        pass[o][q] = c;
      end
      cur_d[o] = c;
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NB; q++) begin
      pad_elem[q] = start[q] && is_pad[q];
    end
    for (int unsigned o = 0; o < NOUT; o++) begin
      repl_o[o] = ~pass[o];
      omit_o[o] = (|repl_o[o]) && (&(repl_o[o] | pad_elem));
    end
  end

  // ---- state for the next word -------------------------------------------------------------
  always_comb begin
    skip_d    = '0;
    lenpend_d = 1'b0;
    tsn_d     = tsn_q;
    if (p0 >= POS_W'(NB)) begin
      skip_d = p0 - POS_W'(NB);
    end else begin
      for (int unsigned q = 0; q < NB; q++) begin
        if (start[q] && q == NB - 1 && !is_bnd[q]) begin
          lenpend_d = 1'b1;
          tsn_d     = b[q][PKT_TSN_W-1:0];
        end else if (start[q] && nxt[q] >= POS_W'(NB)) begin
          skip_d = nxt[q] - POS_W'(NB);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      skip_q    <= '0;
      lenpend_q <= 1'b0;
      tsn_q     <= '0;
      cur_q     <= '1;
    end else if (adv_i) begin
      skip_q    <= skip_d;
      lenpend_q <= lenpend_d;
      tsn_q     <= tsn_d;
      cur_q     <= cur_d;
    end
  end

endmodule
