// test_auth_sat: the saturations of doc/auth.rst (Outcome, Lock-out, Registers: AUTH_FAILS and
// AUTH_DENIED saturate at 65535; the lock-out exponent e = min(F - M, 15)), with
// authentication required from reset. The counters are preloaded by a bench deposit
// (test_auth_hooks, served by tb_auth_hooks) instead of 65535 attempts; every expected value
// comes from the page:
// 1. AUTH_DENIED preloaded to 65534: a refused debug-access operation makes it 65535, the next
//    leaves it at 65535 (each still refused with the locked cause).
// 2. F and the total preloaded to 65534, M 4, B 1: a failure gives 65535 and 65535 and the
//    lock-out of e = 15 (F - M = 65531): AUTH_LOCKOUT_LEFT 2^15.
// 3. After a reset (counts zero, policy at reset), B 3, M 4, F preloaded to M + 13, M + 14 and
//    M + 15 in turn (a reset between, each lock-out being long): the failure gives F - M = 14,
//    15 and 16, lock-outs of 3 x 2^14, 3 x 2^15 and 3 x 2^15 units.
// 4. F and the total preloaded to 65535, B 65535: a failure leaves both at 65535 and locks out
//    for the largest delay, 65535 x 2^15 units (AUTH_LOCKOUT_LEFT 0x7FFF8000, [30:0]).
// 5. F and the total preloaded to 65535, no lock-out running: a success clears F (the total
//    stays 65535); a failure then gives F 1, the total still 65535, and no lock-out (M 4).
// After each failure AUTH_STATUS (LOCKOUT, RESULT 2) and AUTH_FAILS are checked and
// AUTH_LOCKOUT_LEFT read in the first unit of the lock-out, where it must equal D.
class test_auth_sat #(
  int RW = 2
) extends test_auth_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // Deposits F, the total and AUTH_DENIED; the reference takes the same values.
  task preload(int unsigned f, int unsigned tot, int unsigned den);
    test_auth_hooks::preload_fails = 16'(f);
    test_auth_hooks::preload_total = 16'(tot);
    test_auth_hooks::preload_denied = 16'(den);
    test_auth_hooks::preload_served = 0;
    test_auth_hooks::preload_req = 1;
    wait (test_auth_hooks::preload_served);
    env.wait_sys(4);
    r_fails = f;
    r_total = tot;
    r_denied = den;
    env.rd_expect(aaddr(O_FAILS), {16'(tot), 16'(f)}, "AUTH_FAILS after the preload");
    env.rd_expect(aaddr(O_DENIED), 32'(den), "AUTH_DENIED after the preload");
  endtask

  task set_policy(int unsigned m, int unsigned b);
    env.wr(aaddr(O_MAX_FAIL), 32'(m));
    env.wr(aaddr(O_LOCKOUT_BASE), 32'(b));
    r_max_fail = m;
    r_base = b;
  endtask

  // Units of the lock-out that the next failure starts (the page's formula, F after it).
  function longint unsigned exp_units(output int unsigned e_out);
    longint unsigned m;
    longint unsigned b;
    longint unsigned f;
    longint unsigned e;
    m = (r_max_fail == 0) ? 1 : r_max_fail;
    b = (r_base == 0) ? 1 : r_base;
    f = (r_fails < 65535) ? r_fails + 1 : 65535;
    e_out = 0;
    if (f < m) return 0;
    e = f - m;
    if (e > 15) e = 15;
    e_out = int'(e);
    return b << e;
  endfunction

  // A wrong submission through APB; checks the lock-out it must start (or none).
  task fail_once(string where);
    bit [63:0]       n;
    bit              lo;
    logic [31:0]     left;
    longint unsigned d;
    int unsigned     e;
    e = 0;
    d = exp_units(e);
    challenge(n, 0);
    submit(n, L_INV, ~response(n, L_INV), 0, lo);
    if (lo != (d != 0)) fail($sformatf("%s: lock-out %0d, expected %0d", where, lo, d != 0));
    ard(O_LOCKOUT_LEFT, left, 0);
    if (64'(left) != d)
      fail($sformatf(
           "%s: AUTH_LOCKOUT_LEFT %0d in the first unit, expected %0d (F %0d, M %0d, B %0d)",
           where,
           left,
           d,
           r_fails,
           r_max_fail,
           r_base
           ));
    if (d != 0) acov.sample_lockout(e);
    $display("auth_sat: %s: F %0d, total %0d, lock-out %0d units", where, r_fails, r_total, d);
  endtask

  task run();
    start_rng();
    // 1. AUTH_DENIED saturates.
    preload(0, 0, 65534);
    expect_locked(A_FUN_SYNC_PERIOD, 0, "refused read at AUTH_DENIED 65534");
    expect_locked(A_FUN_SYNC_PERIOD, 1, "refused write at AUTH_DENIED 65535");
    acov.sample_sat(auth_cov::SAT_DENIED);
    // 2. F and the total reach 65535; e at 15.
    set_policy(4, 1);
    preload(65534, 65534, 65535);
    fail_once("F 65534");
    if (r_fails != 65535 || r_total != 65535) fail("the reference did not saturate");
    acov.sample_sat(auth_cov::SAT_FAILS);
    acov.sample_sat(auth_cov::SAT_TOTAL);
    acov.sample_sat(auth_cov::SAT_EXP);
    // 3. The exponent around its cap, B 3.
    for (int k = 13; k <= 15; k++) begin
      reset_all();
      set_policy(4, 3);
      preload(4 + k, 4 + k, 0);
      fail_once($sformatf("F - M %0d after the failure", k + 1));
    end
    // 4. Both counts saturated, the largest delay.
    reset_all();
    set_policy(4, 65535);
    preload(65535, 65535, 0);
    fail_once("F 65535, B 65535");
    if (r_fails != 65535 || r_total != 65535) fail("the reference left saturation");
    acov.sample_sat(auth_cov::SAT_FAILS_HELD);
    // 5. A success at F 65535 clears F only.
    reset_all();
    preload(65535, 65535, 0);
    unlock(L_NONINV, 0);
    check_state("success at F 65535");
    fail_once("failure after the success at the saturated total");
    if (r_fails != 1 || r_total != 65535) fail("reference: F 1 and the total 65535 expected");
    report_auth();
    report();
  endtask
endclass
