// test_auth_random: random unlock attempts (doc/auth.rst, Challenge and response, Outcome,
// Refused commands) with auth_required_i = 1. +ROUNDS=n rounds (default 40); each round draws
// the host (APB or JTAG), the level (1 or 2), and the response: the reference's response, or
// a wrong one (one bit flipped, the response of the other level, of an earlier nonce, or
// random). AUTH_MAX_FAIL is 255, so no lock-out. The random-number driver offers values after
// random delays, and a fifth of them repeat the last value taken; the test checks that no
// challenge is given without a value (RNG_WAIT, nonce 0 while the driver holds valid low),
// that a repeated value is discarded and flagged (RNG_REPEAT), that every nonce is the first
// fresh value taken and never shown twice. Between rounds: random refused commands (several
// command bits, SUBMIT with level 0 or 3, SUBMIT without a nonce), a challenge over an open
// nonce (the old nonce is discarded and never accepted), and the level table at the level held.
class test_auth_random #(
  int RW = 2
) extends test_auth_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task run();
    int unsigned rounds;
    bit [63:0]   n;
    bit [63:0]   old_n;
    bit [63:0]   resp;
    bit          jtag;
    bit          lo;
    int unsigned lvl;
    int unsigned kind;
    logic [31:0] s;
    logic [31:0] d;
    rounds = arg_int("ROUNDS", 40);
    start_rng();
    env.wr(aaddr(O_MAX_FAIL), 32'd255);
    r_max_fail = 255;
    rng.repeat_pct = 20;
    rng.dly_max = 12;
    // No fresh value: the challenge waits, the nonce reads 0, SUBMIT is refused.
    rng.avail = 0;
    env.wait_sys(2);
    awr(O_CMD, C_CHALLENGE, 1);
    repeat (3) begin
      status(s, 1);
      if (!s[S_RNG_WAIT] || s[S_NONCE_VALID])
        fail($sformatf("no value offered: AUTH_STATUS %08h, expected RNG_WAIT", s));
      jread_expect(aaddr(O_NONCE_LO), 32'h0, "AUTH_NONCE_LO without a value");
      jread_expect(aaddr(O_NONCE_HI), 32'h0, "AUTH_NONCE_HI without a value");
    end
    if (aif.rng_ready !== 1'b1) fail("rng_ready_o low while RNG_WAIT");
    refused_cmd(C_SUBMIT | (32'(L_INV) << 4), "no nonce", 1);
    // A challenge while waiting is accepted and changes nothing.
    awr(O_CMD, C_CHALLENGE, 0);
    status(s, 0);
    if (s[S_CMD_ERR] || !s[S_RNG_WAIT])
      fail($sformatf("challenge while RNG_WAIT: AUTH_STATUS %08h", s));
    rng.avail = 1;
    // The open challenge completes now: a fresh value becomes the nonce.
    do status(s, 1); while (!s[S_NONCE_VALID]);
    old_n = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      jtag = ($urandom() % 2) != 0;
      lvl = 1 + ($urandom() % 2);
      challenge(n, jtag);
      if (($urandom() % 6) == 0) begin
        // A new challenge discards the open nonce: the old one is never accepted again.
        old_n = n;
        challenge(n, jtag);
        if (n == old_n) fail("a new challenge kept the nonce");
        submit(n, lvl, response(old_n, lvl), jtag, lo);
        continue;
      end
      kind = $urandom() % 8;
      case (kind)
        0, 1, 2, 3: resp = response(n, lvl);
        4: begin
          resp = response(n, lvl);
          resp[$urandom()%64] ^= 1'b1;
        end
        5: resp = response(n, 3 - lvl);
        6: resp = (old_n != 0) ? response(old_n, lvl) : ~response(n, lvl);
        default: resp = {$urandom(), $urandom()};
      endcase
      old_n = n;
      submit(n, lvl, resp, jtag, lo);
      if (lo) fail("lock-out with AUTH_MAX_FAIL 255");
      // Refused commands between rounds.
      case ($urandom() % 5)
        0: refused_cmd(C_CHALLENGE | C_SUBMIT, "multi", jtag);
        1: refused_cmd(C_SUBMIT | C_RELOCK, "multi", jtag);
        2: begin
          challenge(n, jtag);
          refused_cmd(C_SUBMIT | (32'(0) << 4), "level 0", jtag);
          refused_cmd(C_SUBMIT | (32'(3) << 4), "level 3", jtag);
          // The nonce survives refused submissions: a right response still succeeds.
          submit(n, lvl, response(n, lvl), jtag, lo);
        end
        3: refused_cmd(C_SUBMIT | (32'(lvl) << 4), "no nonce", jtag);
        default: ;
      endcase
      if (r % 8 == 7) begin
        if (r_level == L_LOCKED) expect_locked(A_FUN_SYNC_PERIOD, 0, "locked level, random");
        else expect_allowed(A_FUN_SYNC_PERIOD, 0, 0, "unlocked level, random");
      end
    end
    if (!r_repeat && rng.n_offered_repeats != 0)
      fail("repeats offered but RNG_REPEAT never expected");
    status(s, 0);
    if (s[S_RNG_REPEAT] !== r_repeat) fail($sformatf("AUTH_STATUS %08h: RNG_REPEAT", s));
    // Every take since reset: no two consecutive equal values became nonces (checked per
    // challenge); no nonce shown twice (checked per challenge).
    $display("auth_random: %0d rounds, %0d right and %0d wrong submissions, RNG_REPEAT %0d",
             rounds, n_ok, n_fail, r_repeat);
    report_auth();
    report();
  endtask
endclass
