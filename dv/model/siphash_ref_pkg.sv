// siphash_ref_pkg: reference SipHash-2-4 of the testbench, written from the algorithm's
// definition (Aumasson and Bernstein, "SipHash: a fast short-input PRF", section 2), and the
// response of the debug unlock built from it (doc/auth.rst, Challenge and response).
// siphash24(key, msg, len): key byte i in key[8i+7:8i], message byte i in msg[i] (len bytes,
//   any length up to MAX_MSG); returns v0 ^ v1 ^ v2 ^ v3, the little-endian 64-bit value of
//   the eight output bytes. Pure functions, no state; no part is shared with rtl/auth.
// auth_response(key, nonce, devid, level): the 13-byte message of the unlock, built byte by
//   byte from the page's table (nonce bytes 0 to 7, device ID bytes 8 to 11, level byte 12),
//   then siphash24 of it, so the page's word formula for m1 is checked, not assumed.
package siphash_ref_pkg;
  localparam int unsigned MAX_MSG = 64;  // longest message the reference takes (bytes)

  typedef bit [7:0] msg_t[MAX_MSG];

  function automatic bit [63:0] rotl64(bit [63:0] x, int unsigned b);
    return (x << b) | (x >> (64 - b));
  endfunction

  // One SipRound on the four state words (paper, section 2, "SipRound").
  function automatic void sip_round(ref bit [63:0] v0, ref bit [63:0] v1, ref bit [63:0] v2,
                                    ref bit [63:0] v3);
    v0 = v0 + v1;
    v2 = v2 + v3;
    v1 = rotl64(v1, 13);
    v3 = rotl64(v3, 16);
    v1 = v1 ^ v0;
    v3 = v3 ^ v2;
    v0 = rotl64(v0, 32);
    v2 = v2 + v1;
    v0 = v0 + v3;
    v1 = rotl64(v1, 17);
    v3 = rotl64(v3, 21);
    v1 = v1 ^ v2;
    v3 = v3 ^ v0;
    v2 = rotl64(v2, 32);
  endfunction

  // SipHash-c-d with c = 2 compression rounds and d = 4 finalization rounds.
  function automatic bit [63:0] siphash24(bit [127:0] key, msg_t msg, int unsigned len);
    bit [63:0] k0;
    bit [63:0] k1;
    bit [63:0] v0;
    bit [63:0] v1;
    bit [63:0] v2;
    bit [63:0] v3;
    bit [63:0] m;
    int unsigned nw;  // number of words: ceil((len + 1) / 8)
    k0 = key[63:0];
    k1 = key[127:64];
    // Initialization: the key words against the constants "somepseudorandomlygeneratedbytes".
    v0 = k0 ^ 64'h736f_6d65_7073_6575;
    v1 = k1 ^ 64'h646f_7261_6e64_6f6d;
    v2 = k0 ^ 64'h6c79_6765_6e65_7261;
    v3 = k1 ^ 64'h7465_6462_7974_6573;
    nw = (len + 8) / 8;
    for (int unsigned w = 0; w < nw; w++) begin
      // Word w: bytes 8w..8w+7 little-endian; the last word holds the remaining bytes and
      // the length modulo 256 in its most significant byte.
      m = '0;
      for (int unsigned b = 0; b < 8; b++) begin
        if (8 * w + b < len) m[8*b+:8] = msg[8*w+b];
      end
      if (w == nw - 1) m[63:56] = len[7:0];
      v3 = v3 ^ m;
      repeat (2) sip_round(v0, v1, v2, v3);
      v0 = v0 ^ m;
    end
    v2 = v2 ^ 64'hff;
    repeat (4) sip_round(v0, v1, v2, v3);
    return v0 ^ v1 ^ v2 ^ v3;
  endfunction

  // Response of the debug unlock for a nonce, device ID and requested level (1 or 2).
  function automatic bit [63:0] auth_response(bit [127:0] key, bit [63:0] nonce, bit [31:0] devid,
                                              bit [7:0] level);
    msg_t msg;
    for (int unsigned i = 0; i < MAX_MSG; i++) msg[i] = 8'h00;
    for (int unsigned i = 0; i < 8; i++) msg[i] = nonce[8*i+:8];
    for (int unsigned i = 0; i < 4; i++) msg[8+i] = devid[8*i+:8];
    msg[12] = level;
    return siphash24(key, msg, 13);
  endfunction
endpackage
