// test_auth_lockout: lock-out and its doubling delay (doc/auth.rst, Lock-out), measured in
// system cycles through APB. AUTH_MAX_FAIL M = 2 and AUTH_LOCKOUT_BASE B = 1: the second
// consecutive failure locks out for B x 2^0 units of 1024 cycles, each further failure doubles
// (F = 3 to 6: 2, 4, 8, 16 units). For each lock-out: LOCKOUT reads 1 from the outcome on,
// AUTH_LOCKOUT_LEFT reads the units left rounded up, CHALLENGE and SUBMIT are refused, a
// relock keeps the lock-out and the counts, and the first poll that reads LOCKOUT 0 is
// within one poll of the cycle the page gives (accept A + 18 + D x 1024). A success clears
// F; then M = 0 and B = 0 act as 1. AUTH_POLICY_LOCK freezes the policy registers. A reset
// during a lock-out ends it and clears the counts.
class test_auth_lockout #(
  int RW = 2
) extends test_auth_base #(RW);
  int unsigned max_err;  // largest |measured - expected| end of a lock-out, system cycles

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function int unsigned delay_units();
    int unsigned m;
    int unsigned b;
    int unsigned e;
    m = (r_max_fail == 0) ? 1 : r_max_fail;
    b = (r_base == 0) ? 1 : r_base;
    e = r_fails - m;
    if (e > 15) e = 15;
    return b << e;
  endfunction

  // A wrong submission through APB that must lock out; measures the lock-out.
  task fail_and_measure(string where);
    bit [63:0]   n;
    logic [31:0] s;
    logic [31:0] left;
    longint      t_acc;
    longint      t_end;
    longint      t_prev;
    longint      t_exp;
    longint      err;
    int unsigned d;
    int unsigned e;
    challenge(n, 0);
    awr(O_RESP_LO, ~response(n, L_INV) >> 32, 0);
    awr(O_RESP_HI, 32'h0, 0);
    awr(O_CMD, C_SUBMIT | (32'(L_INV) << 4), 0);
    // The frame acknowledges the write in the accept cycle; the APB transfer ends one or two
    // system cycles later (doc/auth.rst: the write is registered in the cycle before).
    t_acc = env.ctl.sys_cycles;
    r_result = R_FAIL;
    r_fails++;
    r_total++;
    n_fail++;
    d = delay_units();
    e = (r_fails - ((r_max_fail == 0) ? 1 : r_max_fail));
    if (e > 15) e = 15;
    t_exp = t_acc + COMPUTE + longint'(d) * UNIT;
    env.wait_sys(COMPUTE + 4);
    status(s, 0);
    if (!s[S_LOCKOUT] || s[10:9] != 2'(R_FAIL))
      fail($sformatf(
           "%s: AUTH_STATUS %08h after the failure: LOCKOUT and RESULT 2 expected", where, s));
    ard(O_LOCKOUT_LEFT, left, 0);
    if (left !== 32'(d))
      fail($sformatf(
           "%s: AUTH_LOCKOUT_LEFT %0d just after the failure, expected %0d (F %0d)",
           where,
           left,
           d,
           r_fails
           ));
    check_state({where, ": lock-out started"});
    refused_cmd(C_CHALLENGE, "lockout");
    refused_cmd(C_SUBMIT | (32'(L_INV) << 4), "lockout");
    // Relock keeps the lock-out and the counts.
    awr(O_CMD, C_RELOCK, 0);
    r_level = L_LOCKED;
    r_result = R_NONE;
    status(s, 0);
    if (!s[S_LOCKOUT]) fail($sformatf("%s: relock ended the lock-out (%08h)", where, s));
    check_state({where, ": relock in the lock-out"});
    // Half-way: units left rounded up.
    if (d > 1) begin
      env.wait_sys((d * UNIT) / 2 - 100);
      ard(O_LOCKOUT_LEFT, left, 0);
      begin
        longint rem;
        longint lo_u;
        longint hi_u;
        rem = t_exp - env.ctl.sys_cycles;
        lo_u = (rem - 16 + UNIT - 1) / UNIT;
        hi_u = (rem + 16 + UNIT - 1) / UNIT;
        if (left < lo_u || left > hi_u)
          fail($sformatf("%s: AUTH_LOCKOUT_LEFT %0d with about %0d cycles left", where, left, rem));
      end
    end
    // Poll to the end.
    env.wait_sys(int'(t_exp - env.ctl.sys_cycles) - 200);
    t_prev = env.ctl.sys_cycles;
    forever begin
      logic [31:0] st;
      env.rd(aaddr(O_STATUS), st);
      if (!st[S_LOCKOUT]) break;
      t_prev = env.ctl.sys_cycles;
      if (t_prev > t_exp + 400) fail($sformatf("%s: LOCKOUT still 1 400 cycles late", where));
    end
    t_end = env.ctl.sys_cycles;
    // The lock-out ended between t_prev (read 1) and t_end (read 0), give or take the read's
    // own latency; the page's end cycle must lie in that window widened by 8 cycles.
    if (t_exp < t_prev - 8 || t_exp > t_end + 8)
      fail($sformatf(
           {
             "%s: lock-out of %0d units ended in (%0d, %0d] after the accept,",
             " expected %0d (D x 1024 + 18)"
           },
           where,
           d,
           t_prev - t_acc,
           t_end - t_acc,
           t_exp - t_acc
           ));
    err = (t_end - t_exp < 0) ? t_exp - t_end : t_end - t_exp;
    if (err > max_err) max_err = int'(err);
    ard(O_LOCKOUT_LEFT, left, 0);
    if (left !== 0) fail($sformatf("%s: AUTH_LOCKOUT_LEFT %0d after the lock-out", where, left));
    acov.sample_lockout(e);
    $display(
      "auth_lockout: %s: F %0d, D %0d units, end seen %0d cycles after the accept (expected %0d)",
      where, r_fails, d, t_end - t_acc, t_exp - t_acc);
  endtask

  task run();
    bit [63:0] n;
    bit        lo;
    logic [31:0] s;
    start_rng();
    env.rd_expect(aaddr(O_MAX_FAIL), 32'd4, "AUTH_MAX_FAIL reset value");
    env.rd_expect(aaddr(O_LOCKOUT_BASE), 32'd256, "AUTH_LOCKOUT_BASE reset value");
    env.wr(aaddr(O_MAX_FAIL), 32'd2);
    env.wr(aaddr(O_LOCKOUT_BASE), 32'd1);
    r_max_fail = 2;
    r_base = 1;
    // F = 1: no lock-out.
    challenge(n, 0);
    submit(n, L_NONINV, ~response(n, L_NONINV), 0, lo);
    if (lo) fail("lock-out at F 1 with M 2");
    for (int k = 0; k < 5; k++) fail_and_measure($sformatf("failure %0d", k + 2));
    // Success clears F (the total stays).
    unlock(L_INV, 0);
    // M = 0 and B = 0 act as 1: the next failure locks out for one unit.
    env.wr(aaddr(O_MAX_FAIL), 32'd0);
    env.wr(aaddr(O_LOCKOUT_BASE), 32'd0);
    r_max_fail = 0;
    r_base = 0;
    fail_and_measure("M 0 and B 0");
    // Policy lock: set once, the policy writes change nothing.
    env.wr(aaddr(O_POLICY_LOCK), 32'd1);
    env.rd_expect(aaddr(O_POLICY_LOCK), 32'd1, "AUTH_POLICY_LOCK");
    env.wr(aaddr(O_MAX_FAIL), 32'd9);
    env.wr(aaddr(O_LOCKOUT_BASE), 32'd9);
    env.wr(aaddr(O_POLICY_LOCK), 32'd0);
    env.rd_expect(aaddr(O_MAX_FAIL), 32'd0, "AUTH_MAX_FAIL under the policy lock");
    env.rd_expect(aaddr(O_LOCKOUT_BASE), 32'd0, "AUTH_LOCKOUT_BASE under the policy lock");
    env.rd_expect(aaddr(O_POLICY_LOCK), 32'd1, "AUTH_POLICY_LOCK stays set");
    // A failure, then a reset in the lock-out: no lock-out, counts zero, policy at reset.
    challenge(n, 0);
    submit(n, L_INV, 64'h0, 0, lo);
    if (!lo) fail("a failure with M 0 (acting as 1) did not lock out");
    reset_all();
    status(s, 0);
    if (s[S_LOCKOUT]) fail($sformatf("reset in a lock-out: AUTH_STATUS %08h", s));
    check_state("after the reset in a lock-out");
    env.rd_expect(aaddr(O_LOCKOUT_LEFT), 32'd0, "AUTH_LOCKOUT_LEFT after reset");
    env.rd_expect(aaddr(O_MAX_FAIL), 32'd4, "AUTH_MAX_FAIL after reset");
    env.rd_expect(aaddr(O_POLICY_LOCK), 32'd0, "AUTH_POLICY_LOCK after reset");
    unlock(L_NONINV, 0);
    $display("FIGURE auth_lockout_max_err_cycles %0d", max_err);
    report_auth();
    report();
  endtask
endclass
