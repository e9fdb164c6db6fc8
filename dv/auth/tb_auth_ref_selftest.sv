// tb_auth_ref_selftest: self-test of the testbench's SipHash-2-4 reference (siphash_ref_pkg),
// no RTL. Checks the example of the SipHash paper (Appendix A: key bytes 00..0f, message bytes
// 00..0e, output a129ca6149be45e5 as the little-endian 64-bit value), then, for random keys,
// nonces, device IDs and levels, that the byte-wise unlock message equals the two-word form
// the authentication page gives (m0 = nonce, m1 = 0x0D << 56 | level << 32 | IDCODE) by an
// independent two-block computation written here, and that changing any one input bit
// changes the response. +SEED=n (default 1), +N=n random cases (default 2000).
module tb_auth_ref_selftest #(
  parameter int unsigned NUM_CORES       = 4,  // configuration parameters (unused here)
  parameter int unsigned RETIRE_WIDTH    = 2,
  parameter int unsigned NUM_TAPS        = 4,
  parameter int unsigned MAX_OUTSTANDING = 16,
  parameter int unsigned DICT_ENTRIES    = 16,
  parameter int unsigned FUNNEL_W        = 64,
  parameter int unsigned SINK_BYTES      = 32768,
  parameter int unsigned HIST_BINS       = 16,
  parameter int unsigned TP_MAX_W        = 16,
  parameter int unsigned DTRACE          = 1,
  parameter int unsigned TS_LINK         = 1,
  parameter int unsigned AUTH            = 1
);
  import siphash_ref_pkg::*;

  int unsigned errors;

  // Two-block SipHash-2-4 from the page's word form (the compression of m0, then m1).
  function automatic bit [63:0] two_block(bit [127:0] key, bit [63:0] m0, bit [63:0] m1);
    bit [63:0] v[4];
    bit [63:0] m[2];
    v[0] = key[63:0] ^ 64'h736f6d6570736575;
    v[1] = key[127:64] ^ 64'h646f72616e646f6d;
    v[2] = key[63:0] ^ 64'h6c7967656e657261;
    v[3] = key[127:64] ^ 64'h7465646279746573;
    m[0] = m0;
    m[1] = m1;
    for (int b = 0; b < 2; b++) begin
      v[3] ^= m[b];
      for (int r = 0; r < 2; r++) sip_round(v[0], v[1], v[2], v[3]);
      v[0] ^= m[b];
    end
    v[2] ^= 64'h00000000000000ff;
    for (int r = 0; r < 4; r++) sip_round(v[0], v[1], v[2], v[3]);
    return v[0] ^ v[1] ^ v[2] ^ v[3];
  endfunction

  function automatic bit [63:0] r64();
    return {$urandom(), $urandom()};
  endfunction

  initial begin
    msg_t        msg;
    bit [127:0]  key;
    bit [63:0]   got;
    bit [63:0]   nonce;
    bit [31:0]   devid;
    bit [7:0]    level;
    bit [63:0]   r;
    bit [63:0]   r2;
    int unsigned seed;
    int unsigned n;
    int unsigned bitpos;
    errors = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("N=%d", n)) n = 2000;
    void'($urandom(seed));
    // The paper's example (Appendix A).
    for (int i = 0; i < 16; i++) key[8*i+:8] = 8'(i);
    for (int i = 0; i < MAX_MSG; i++) msg[i] = 8'h00;
    for (int i = 0; i < 15; i++) msg[i] = 8'(i);
    got = siphash24(key, msg, 15);
    if (got !== 64'ha129ca6149be45e5) begin
      $display("TEST FAILED: paper example: %016h, expected a129ca6149be45e5", got);
      errors++;
    end else $display("auth_ref: paper example a129ca6149be45e5 reproduced");
    // The same example in the two-word form (15 bytes: m1 carries bytes 8..14 and 0x0F).
    got = two_block(key, 64'h0706050403020100, 64'h0F0E0D0C0B0A0908);
    if (got !== 64'ha129ca6149be45e5) begin
      $display("TEST FAILED: two-block form of the example: %016h", got);
      errors++;
    end
    // Random unlock messages: byte-wise message against the page's word form; one-bit flips.
    for (int unsigned k = 0; k < n; k++) begin
      key = {r64(), r64()};
      nonce = r64();
      devid = $urandom();
      level = 8'(1 + ($urandom() % 2));
      r = auth_response(key, nonce, devid, level);
      r2 = two_block(key, nonce, 64'h0D00_0000_0000_0000 | (64'(level) << 32) | 64'(devid));
      if (r !== r2) begin
        $display("TEST FAILED: case %0d: byte-wise %016h, word form %016h", k, r, r2);
        errors++;
      end
      bitpos = $urandom() % 226;
      if (bitpos < 128) key[bitpos] = ~key[bitpos];
      else if (bitpos < 192) nonce[bitpos-128] = ~nonce[bitpos-128];
      else if (bitpos < 224) devid[bitpos-192] = ~devid[bitpos-192];
      else level = 8'(3 - level);
      if (auth_response(key, nonce, devid, level) === r) begin
        $display("TEST FAILED: case %0d: flip of input bit %0d leaves the response", k, bitpos);
        errors++;
      end
      if (errors > 10) break;
    end
    $display("auth_ref: %0d random cases, %0d errors", n, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end
endmodule
