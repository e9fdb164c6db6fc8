// test_auth_base: base of the debug authentication tests of tb_dts (doc/auth.rst). Frame 11
// addresses and fields typed from the page's register table, the SoC ports (auth_soc_if) with
// their random-number driver (auth_rng), register access through either host (APB or JTAG,
// JTAG through test_jtag_base's agent), the unlock sequence with the response of the
// testbench's reference (siphash_ref_pkg), and a reference of the unit's visible state
// (level, failure counts, last value taken) that the tests keep as they go and compare with
// AUTH_STATUS and AUTH_FAILS. Expected values never come from the design.
class test_auth_base #(
  int RW = 2
) extends test_jtag_base #(RW);
  // Frame 11 (doc/auth.rst, Registers)
  localparam logic [16:0] A_AUTH = 17'h0B000;
  localparam logic [11:0] O_STATUS = 12'h000;
  localparam logic [11:0] O_CMD = 12'h004;
  localparam logic [11:0] O_NONCE_LO = 12'h008;
  localparam logic [11:0] O_NONCE_HI = 12'h00C;
  localparam logic [11:0] O_RESP_LO = 12'h010;
  localparam logic [11:0] O_RESP_HI = 12'h014;
  localparam logic [11:0] O_FAILS = 12'h018;
  localparam logic [11:0] O_DENIED = 12'h01C;
  localparam logic [11:0] O_LOCKOUT_LEFT = 12'h020;
  localparam logic [11:0] O_DEVID = 12'h024;
  localparam logic [11:0] O_MAX_FAIL = 12'h040;
  localparam logic [11:0] O_LOCKOUT_BASE = 12'h044;
  localparam logic [11:0] O_POLICY_LOCK = 12'h048;
  // AUTH_STATUS fields
  localparam int S_REQUIRED = 2;
  localparam int S_DBGEN = 3;
  localparam int S_NIDEN = 4;
  localparam int S_NONCE_VALID = 5;
  localparam int S_RNG_WAIT = 6;
  localparam int S_BUSY = 7;
  localparam int S_LOCKOUT = 8;
  localparam int S_CMD_ERR = 11;
  localparam int S_RNG_REPEAT = 12;
  // AUTH_CMD
  localparam logic [31:0] C_CHALLENGE = 32'h1;
  localparam logic [31:0] C_SUBMIT = 32'h2;
  localparam logic [31:0] C_RELOCK = 32'h4;
  // Levels and results
  localparam int unsigned L_LOCKED = 0;
  localparam int unsigned L_NONINV = 1;
  localparam int unsigned L_INV = 2;
  localparam int unsigned R_NONE = 0;
  localparam int unsigned R_OK = 1;
  localparam int unsigned R_FAIL = 2;
  localparam logic [1:0] CAUSE_LOCKED = 2'd3;  // doc/jtag.rst, DPCSR.ERRCAUSE
  localparam int unsigned UNIT = 1024;  // lock-out unit, system cycles
  localparam int unsigned COMPUTE = 18;  // accept to outcome applied (A to A+18)

  virtual auth_soc_if aif;
  auth_rng            rng;
  auth_cov            acov;

  // Reference of the unit's visible state (doc/auth.rst, Outcome, Lock-out, Reset)
  int unsigned    r_level;
  int unsigned    r_fails;     // consecutive failures F
  int unsigned    r_total;     // failures since reset
  int unsigned    r_denied;    // AUTH_DENIED
  int unsigned    r_result;
  bit             r_repeat;    // RNG_REPEAT
  int unsigned    r_max_fail;  // AUTH_MAX_FAIL
  int unsigned    r_base;      // AUTH_LOCKOUT_BASE
  int unsigned    tk_reset;    // rng.taken index of the first take since the last reset
  bit [63:0]      nonces[$];   // every nonce shown since time 0 (none may repeat)
  int unsigned    n_ok;
  int unsigned    n_fail;
  int unsigned    n_refused;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function void connect(virtual auth_soc_if v);
    aif = v;
    rng = new(v, arg_int("SEED", 1) + 17);
    acov = new();
    ref_reset();
  endfunction

  function void ref_reset();
    r_level = L_LOCKED;
    r_fails = 0;
    r_total = 0;
    r_denied = 0;
    r_result = R_NONE;
    r_repeat = 0;
    r_max_fail = 4;
    r_base = 256;
    if (rng != null) tk_reset = rng.taken.size();
  endfunction

  // Starts the random-number driver; tests call it first in run().
  function void start_rng();
    fork
      rng.run();
    join_none
  endfunction

  function logic [16:0] aaddr(logic [11:0] ofs);
    return A_AUTH + 17'(ofs);
  endfunction

  // ---- frame 11 through either host (host 1: JTAG) ---------------------------------------
  task awr(logic [11:0] ofs, logic [31:0] d, bit jtag = 0);
    if (jtag) jwrite(aaddr(ofs), d);
    else env.wr(aaddr(ofs), d);
  endtask

  task ard(input logic [11:0] ofs, output logic [31:0] d, input bit jtag = 0);
    if (jtag) jread(aaddr(ofs), d);
    else env.rd(aaddr(ofs), d);
  endtask

  task status(output logic [31:0] s, input bit jtag = 0);
    ard(O_STATUS, s, jtag);
    acov.sample_status(s);
  endtask

  // JTAG operation that must be refused with the locked cause: ERROR, DPCSR sticky with
  // ERRCAUSE 3, DAP_ERR.LOCKED and DAP_ERR_ADDR set (read and cleared through APB), and
  // AUTH_DENIED one higher; the sticky error is cleared again.
  task expect_locked(logic [16:0] addr, bit we, string what);
    logic [2:0]  st;
    logic [31:0] d;
    logic [7:0]  csr;
    if (we) jt.write(addr, jt.rand32(), st);
    else jt.read(addr, d, st);
    if (st != jtag_bfm::ST_ERROR)
      fail($sformatf(
           "%s: JTAG %s of %05h ended %s, expected ERROR (locked)",
           what,
           we ? "write" : "read",
           addr,
           st_name(
             st
           )
           ));
    csr_expect({what, " after the refused operation"}, 1, CAUSE_LOCKED, 0);
    env.rd(A_DAP_ERR, d);
    if (d[2] !== 1'b1) fail($sformatf("%s: DAP_ERR %08h, LOCKED not set", what, d));
    env.rd(A_DAP_ERR_ADDR, d);
    if (d[16:2] !== addr[16:2])
      fail($sformatf("%s: DAP_ERR_ADDR %08h, expected %05h", what, d, addr));
    env.wr(A_DAP_ERR, 32'h7);
    jt.dpcsr(1'b1, csr);
    if (r_denied < 65535) r_denied++;
    env.rd_expect(aaddr(O_DENIED), 32'(r_denied), {what, ": AUTH_DENIED"});
    acov.sample_denied(addr, we, r_level);
  endtask

  // JTAG operation that must complete OK (a read: any data; a write: the data given).
  task expect_allowed(logic [16:0] addr, bit we, logic [31:0] wd, string what);
    logic [2:0]  st;
    logic [31:0] d;
    if (we) jt.write(addr, wd, st);
    else jt.read(addr, d, st);
    if (st != jtag_bfm::ST_OK)
      fail($sformatf(
           "%s: JTAG %s of %05h ended %s, expected OK at level %0d",
           what,
           we ? "write" : "read",
           addr,
           st_name(
             st
           ),
           r_level
           ));
  endtask

  // Compares AUTH_STATUS and AUTH_FAILS with the reference (the fields the reference keeps).
  task check_state(string where, bit jtag = 0);
    logic [31:0] s;
    logic [31:0] f;
    status(s, jtag);
    if (s[1:0] !== 2'(r_level) || s[10:9] !== 2'(r_result) || s[S_RNG_REPEAT] !== r_repeat ||
        s[S_BUSY] !== 1'b0)
      fail($sformatf(
           {
             "%s: AUTH_STATUS %08h: LEVEL %0d RESULT %0d RNG_REPEAT %0d BUSY %0d,",
             " expected %0d %0d %0d 0"
           },
           where,
           s,
           s[1:0],
           s[10:9],
           s[S_RNG_REPEAT],
           s[S_BUSY],
           r_level,
           r_result,
           r_repeat
           ));
    ard(O_FAILS, f, jtag);
    if (f !== {16'(r_total), 16'(r_fails)})
      fail($sformatf(
           "%s: AUTH_FAILS %08h, expected total %0d consecutive %0d", where, f, r_total, r_fails));
  endtask

  // The value the unit must take as the nonce of the challenge whose first take is at index
  // from of rng.taken: the first value that differs from the take before it since reset.
  function bit expected_nonce(int unsigned from, output bit [63:0] n, output bit saw_repeat);
    saw_repeat = 0;
    for (int unsigned i = from; i < rng.taken.size(); i++) begin
      if (i > tk_reset && rng.taken[i] == rng.taken[i-1]) begin
        saw_repeat = 1;
        continue;
      end
      n = rng.taken[i];
      return 1;
    end
    return 0;
  endfunction

  // Challenge: AUTH_CMD.CHALLENGE, then poll until NONCE_VALID; checks RNG_WAIT, that the nonce
  // reads 0 until then, that the nonce is the first fresh value the driver handed over, and
  // that no nonce was shown before.
  task challenge(output bit [63:0] nonce, input bit jtag = 0);
    logic [31:0] s;
    logic [31:0] lo;
    logic [31:0] hi;
    bit [63:0]   exp_n;
    bit          rep;
    int unsigned from;
    int unsigned polls;
    from = rng.taken.size();
    awr(O_CMD, C_CHALLENGE, jtag);
    polls = 0;
    forever begin
      status(s, jtag);
      if (s[S_NONCE_VALID]) break;
      if (!s[S_RNG_WAIT])
        fail($sformatf("challenge: AUTH_STATUS %08h: neither RNG_WAIT nor NONCE_VALID", s));
      ard(O_NONCE_LO, lo, jtag);
      // A fresh value may have been taken between the status read and this one.
      if (lo !== 32'h0 && !expected_nonce(from, exp_n, rep))
        fail($sformatf("challenge: AUTH_NONCE_LO %08h before a fresh value was taken", lo));
      if (++polls > 2000) fail("challenge: no nonce after 2000 polls");
    end
    if (s[S_RNG_WAIT]) fail($sformatf("challenge: AUTH_STATUS %08h: RNG_WAIT with NONCE_VALID", s));
    ard(O_NONCE_LO, lo, jtag);
    ard(O_NONCE_HI, hi, jtag);
    nonce = {hi, lo};
    if (!expected_nonce(from, exp_n, rep))
      fail("challenge: NONCE_VALID but the driver handed over no fresh value");
    if (nonce !== exp_n) begin
      for (int unsigned i = (from > 2) ? from - 2 : 0; i < rng.taken.size(); i++)
      $display(
        "  take %0d at driver cycle %0d: %016h%s",
        i,
        rng.tk_cycle[i],
        rng.taken[i],
        (i == from) ? " (first of this challenge)" : ""
      );
      fail($sformatf(
           "challenge: nonce %016h, expected %016h (first fresh value taken)", nonce, exp_n));
    end
    if (rep) r_repeat = 1;
    foreach (nonces[i])
      if (nonces[i] == nonce) fail($sformatf("challenge: nonce %016h shown before", nonce));
    nonces.push_back(nonce);
    acov.sample_challenge(jtag, rep);
  endtask

  function bit [63:0] response(bit [63:0] nonce, int unsigned level);
    return siphash_ref_pkg::auth_response(aif.key, nonce, IDCODE, 8'(level));
  endfunction

  // Writes the response and SUBMIT with the level; waits until BUSY is 0 and applies the
  // page's outcome rule to the reference: success when resp is the reference's response for
  // (nonce, level). Returns whether a lock-out was entered.
  task submit(bit [63:0] nonce, int unsigned level, bit [63:0] resp, bit jtag,
              output bit locked_out);
    logic [31:0] s;
    bit          ok;
    int unsigned polls;
    awr(O_RESP_LO, resp[31:0], jtag);
    awr(O_RESP_HI, resp[63:32], jtag);
    awr(O_CMD, C_SUBMIT | (32'(level) << 4), jtag);
    polls = 0;
    do begin
      status(s, jtag);
      if (++polls > 200) fail("submit: BUSY for 200 polls");
    end while (s[S_BUSY]);
    ok = (resp == response(nonce, level));
    locked_out = 0;
    if (ok) begin
      r_level = level;
      r_result = R_OK;
      r_fails = 0;
      n_ok++;
    end else begin
      r_result = R_FAIL;
      if (r_fails < 65535) r_fails++;
      if (r_total < 65535) r_total++;
      n_fail++;
      locked_out = r_fails >= ((r_max_fail == 0) ? 1 : r_max_fail);
    end
    if (s[S_NONCE_VALID]) fail($sformatf("submit: AUTH_STATUS %08h: nonce still valid", s));
    if (s[S_LOCKOUT] !== locked_out)
      fail($sformatf(
           "submit: AUTH_STATUS %08h: LOCKOUT %0d, expected %0d (F %0d, M %0d)",
           s,
           s[S_LOCKOUT],
           locked_out,
           r_fails,
           r_max_fail
           ));
    acov.sample_submit(level, ok, jtag, r_fails);
    check_state($sformatf(
                "after submission %0d (level %0d, %s)", n_ok + n_fail, level, ok ? "right" : "wrong"
                ), jtag);
  endtask

  // Full unlock at a level through a host, with the reference's response.
  task unlock(int unsigned level, bit jtag);
    bit [63:0] n;
    bit        lo;
    challenge(n, jtag);
    submit(n, level, response(n, level), jtag, lo);
    if (r_level != level) fail($sformatf("unlock to level %0d failed", level));
  endtask

  task relock(bit jtag);
    awr(O_CMD, C_RELOCK, jtag);
    r_level = L_LOCKED;
    r_result = R_NONE;
  endtask

  // A command that must be refused: CMD_ERR set, nothing else changed (doc/auth.rst, Refused
  // commands). The reference state is compared afterwards.
  task refused_cmd(logic [31:0] cmd, string what, bit jtag = 0);
    logic [31:0] s0;
    logic [31:0] s;
    status(s0, jtag);
    awr(O_CMD, cmd, jtag);
    status(s, jtag);
    if (!s[S_CMD_ERR]) fail($sformatf("%s: AUTH_STATUS %08h, CMD_ERR not set", what, s));
    if ((s & ~32'h0000_0800) !== (s0 & ~32'h0000_0800))
      fail($sformatf("%s: AUTH_STATUS %08h before %08h: a refused command changed it", what, s, s0
           ));
    n_refused++;
    acov.sample_refused(what);
  endtask

  // Drives the strap and waits for it to pass the synchronizer.
  task set_required(bit r);
    aif.required <= r;
    env.wait_sys(8);
  endtask

  // Resets the DUT (keeping the SoC inputs) and the reference.
  task reset_all();
    env.reset_dut();
    ref_reset();
  endtask

  function void report_auth();
    $display({"auth: %0d unlocks, %0d failures, %0d refused commands, %0d nonces,",
              " %0d values taken (%0d repeats offered), %0d denied"}, n_ok, n_fail, n_refused,
               nonces.size(), rng.taken.size(), rng.n_offered_repeats, r_denied);
  endfunction
endclass
