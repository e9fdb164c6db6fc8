// idl_siphash: SipHash-2-4 of a two-block message (system domain), one computation at a time.
// Function: start_i loads the state from the 128-bit key and the constants and captures the
//   two message words (m1 already holds the length byte); then one half SipRound per cycle:
//   four for m0, four for m1, eight for the finalization, the block exclusive-ors folded into
//   the half round that follows them (v3 ^= m before a block, v0 ^= m after it, v2 ^= 0xff
//   before the finalization). tag_o = v0 ^ v1 ^ v2 ^ v3 is valid in the done_o cycle, after
//   which the state is cleared; clear_i abandons a computation and clears the state.
// Latency: start_i in cycle A, half rounds in A+1 to A+16, done_o and tag_o in A+17, state
//   zero from A+18; the same for every key and message (no data-dependent step).
// Timing: each cycle is one 64-bit adder between an exclusive-or and an exclusive-or and a
//   2-to-1 select (the other half's result), within the 2.5 ns of the system clock.
// Handshakes: start_i only while busy_o is low; key_i is read in the start_i cycle only.
module idl_siphash
  import idl_auth_pkg::*;
(
  // clock and reset (system domain)
  input  logic              clk_i,    // system clock
  input  logic              rst_ni,   // synchronous reset, active low
  // control
  input  logic              start_i,  // pulse: load the key and the message, start
  input  logic              clear_i,  // abandon the computation, clear the state
  output logic              busy_o,   // a computation runs (start to done_o inclusive)
  output logic              done_o,   // tag_o valid this cycle
  // key and message
  input  logic [KEY_W-1:0]  key_i,    // key, byte i in [8i+7:8i]
  input  logic [63:0]       m0_i,     // first message word (bytes 0 to 7)
  input  logic [63:0]       m1_i,     // last block: bytes 8 to 12 and the length byte
  // result
  output logic [TAG_W-1:0]  tag_o     // v0 ^ v1 ^ v2 ^ v3, zero outside done_o
);

  // ---- control: half-round counter ----------------------------------------------------
  logic                  run_q;   // half rounds in progress
  logic                  done_q;  // tag cycle
  logic [SIP_HALF_W-1:0] half_q;  // half round of this cycle, 0 to SIP_HALVES - 1
  logic                  last_half;

  assign last_half = half_q == SIP_HALF_W'(SIP_HALVES - 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      done_q <= 1'b0;
      half_q <= '0;
    end else if (clear_i) begin
      run_q  <= 1'b0;
      done_q <= 1'b0;
      half_q <= '0;
    end else begin
      done_q <= run_q && last_half;
      if (start_i) begin
        run_q  <= 1'b1;
        half_q <= '0;
      end else if (run_q) begin
        run_q  <= !last_half;
        half_q <= half_q + 1'b1;
      end
    end
  end

  assign busy_o = run_q || done_q;
  assign done_o = done_q;

  // ---- message words (datapath, loaded at start) -----------------------------------------
  logic [63:0] m0_q;
  logic [63:0] m1_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || done_q) begin
      m0_q <= '0;
      m1_q <= '0;
    end else if (start_i) begin
      m0_q <= m0_i;
      m1_q <= m1_i;
    end
  end

  // ---- half round ----------------------------------------------------------------------
  logic [63:0] v0_q;
  logic [63:0] v1_q;
  logic [63:0] v2_q;
  logic [63:0] v3_q;
  logic [63:0] x0;  // v0 after the block exclusive-or of this cycle
  logic [63:0] x2;  // v2 after the finalization constant
  logic [63:0] x3;  // v3 after the block exclusive-or
  logic [63:0] a0;  // first half: v0 + v1
  logic [63:0] a2;  // first half: v2 + v3
  logic [63:0] b0;  // second half: v0 + v3
  logic [63:0] b2;  // second half: v2 + v1
  logic [63:0] v0_d;
  logic [63:0] v1_d;
  logic [63:0] v2_d;
  logic [63:0] v3_d;

  function automatic logic [63:0] rotl(input logic [63:0] x, input int unsigned n);
    return (x << n) | (x >> (64 - n));
  endfunction

  // Block exclusive-ors: m0 before half 0 and after half 3, m1 before half 4 and after
  // half 7, the finalization constant before half 8.
  always_comb begin
    x0 = v0_q;
    x2 = v2_q;
    x3 = v3_q;
    unique case (half_q)
      SIP_HALF_W'(0): x3 = v3_q ^ m0_q;
      SIP_HALF_W'(4): begin
        x0 = v0_q ^ m0_q;
        x3 = v3_q ^ m1_q;
      end
      SIP_HALF_W'(8): begin
        x0 = v0_q ^ m1_q;
        x2 = v2_q ^ SIP_FIN;
      end
      default: ;
    endcase
  end

  assign a0 = x0 + v1_q;
  assign a2 = x2 + x3;
  assign b0 = v0_q + v3_q;
  assign b2 = v2_q + v1_q;

  always_comb begin
    if (!half_q[0]) begin
      v0_d = rotl(a0, 32);
      v1_d = rotl(v1_q, 13) ^ a0;
      v2_d = a2;
      v3_d = rotl(x3, 16) ^ a2;
    end else begin
      v0_d = b0;
      v1_d = rotl(v1_q, 17) ^ b2;
      v2_d = rotl(b2, 32);
      v3_d = rotl(v3_q, 21) ^ b0;
    end
  end

  // State: the key enters at start only; cleared after the tag cycle, on clear_i and in
  // reset, so the state from which the key could be recomputed is held no longer than the
  // computation.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || done_q) begin
      v0_q <= '0;
      v1_q <= '0;
      v2_q <= '0;
      v3_q <= '0;
    end else if (start_i) begin
      v0_q <= key_i[63:0] ^ SIP_C0;
      v1_q <= key_i[127:64] ^ SIP_C1;
      v2_q <= key_i[63:0] ^ SIP_C2;
      v3_q <= key_i[127:64] ^ SIP_C3;
    end else if (run_q) begin
      v0_q <= v0_d;
      v1_q <= v1_d;
      v2_q <= v2_d;
      v3_q <= v3_d;
    end
  end

  assign tag_o = done_q ? (v0_q ^ v1_q ^ v2_q ^ v3_q) : '0;

endmodule
