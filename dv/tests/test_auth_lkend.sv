// test_auth_lkend: the lock-out's first cycle, unit boundaries and end checked to the cycle
// (doc/auth.rst, Lock-out: D = B x 2^e units of 1024 cycles, starting in the cycle the failure
// is applied; Computation and constant time: the outcome is applied at A + 18 and visible from
// A + 19, A being the cycle in which frame 11 acknowledges the SUBMIT write).
// Cycle of an access, from doc/regs_uarch.rst (Access flow and latency): frame 11 answers one
// cycle after its request, so an APB access takes 6 cycles from the setup phase T0 to the
// PREADY cycle T5; frame 11 takes the register's value of cycle T3 (its request cycle) for a
// read and acknowledges a write in T4. The APB pins are stamped by a bench probe
// (tb_auth_hooks): a read placed with its T3 at cycle S returns the register of cycle S; each
// probe is checked to have taken exactly those cycles.
// Expected register view of a failure accepted in cycle A that locks out for D units, with
// E = A + 18 + D x 1024: BUSY 1 and LOCKOUT 0 at A + 18; BUSY 0, RESULT 2 and LOCKOUT 1 from
// A + 19 to E; AUTH_LOCKOUT_LEFT the units left rounded up, ceil((E + 1 - c) / 1024) in cycle c
// (D up to A + 18 + 1024, D - 1 from A + 19 + 1024); LOCKOUT 0 and AUTH_LOCKOUT_LEFT 0 from
// E + 1. Probes are at least 7 cycles apart (6 for the read and one idle cycle), so each
// lock-out checks one side of each boundary and the next lock-out the other side.
// M 1, B 1: failures with F 1 to 4 (D 1, 2, 4, 8 units), sides 0, 1, 0, 1, each to its end.
// Then e at its cap: F preloaded to 15 (test_auth_hooks), so the failure gives F 16 and
// e = min(F - M, 15) = 15, D = 32768 units: side 0 of its first cycle and first unit
// boundary and a cycle inside; after a reset, F preloaded to 16 (F 17 after the failure, e still
// 15): side 1 of both. Their end, 33,554,432 cycles after the start, is not simulated (about
// 6,000 s at this bench's speed); a reset ends each.
class test_auth_lkend #(
  int RW = 2
) extends test_auth_sat #(RW);
  int unsigned n_probes;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // A read of frame 11 offset ofs whose T3 is cycle s. Called right after an APB transfer
  // returned (nothing waited in between): with that transfer's PREADY in cycle P, a read
  // started k edges after the next one has its setup in P + 2 + k and T3 = P + 5 + k.
  task probe(longint s, logic [11:0] ofs, output logic [31:0] d);
    longint p;
    #1;
    p = test_auth_hooks::apb_rdy_c;
    if (s < p + 5)
      fail($sformatf(
           "probe at cycle %0d: only %0d cycles after the PREADY of %05h",
           s,
           s - p,
           test_auth_hooks::apb_addr
           ));
    if (s > p + 5) env.wait_sys(int'(s - p - 5));
    env.rd(aaddr(ofs), d);
    #1;
    if (test_auth_hooks::apb_rdy_c != s + 2 || test_auth_hooks::apb_setup_c != s - 3 ||
        test_auth_hooks::apb_addr != aaddr(
        ofs
      ) || test_auth_hooks::apb_we)
      fail($sformatf(
           "probe at cycle %0d: setup in %0d, PREADY in %0d (%05h): the bench's timing is off",
           s,
           test_auth_hooks::apb_setup_c,
           test_auth_hooks::apb_rdy_c,
           test_auth_hooks::apb_addr
           ));
    n_probes++;
  endtask

  task expect_status(longint s, bit busy, bit lk, int unsigned res, string what);
    logic [31:0] st;
    probe(s, O_STATUS, st);
    acov.sample_status(st);
    if (st[S_BUSY] !== busy || st[S_LOCKOUT] !== lk || st[10:9] !== 2'(res))
      fail($sformatf(
           {
             "%s: AUTH_STATUS %08h in cycle %0d: BUSY %0d LOCKOUT %0d RESULT %0d,",
             " expected %0d %0d %0d"
           },
           what,
           st,
           s,
           st[S_BUSY],
           st[S_LOCKOUT],
           st[10:9],
           busy,
           lk,
           res
           ));
  endtask

  task expect_left(longint s, longint e_end, string what);
    logic [31:0]     v;
    longint unsigned exp_v;
    probe(s, O_LOCKOUT_LEFT, v);
    exp_v = (s > e_end) ? 0 : longint'(e_end + 1 - s + UNIT - 1) / UNIT;
    if (64'(v) != exp_v)
      fail($sformatf(
           "%s: AUTH_LOCKOUT_LEFT %0d in cycle %0d (%0d cycles before the end), expected %0d",
           what,
           v,
           s,
           e_end - s,
           exp_v
           ));
  endtask

  // A wrong submission through APB that locks out for d units; side 0 checks the last cycle
  // before each boundary, side 1 the first cycle after it. Returns after the lock-out ended.
  task lockout(int unsigned side, string where, bit to_end = 1);
    bit [63:0]       n;
    longint          a;
    longint          e_end;
    longint unsigned d;
    int unsigned     ex;
    int unsigned     res0;
    d = exp_units(ex);
    if (d == 0) fail({where, ": the failure would not lock out"});
    res0 = r_result;
    challenge(n, 0);
    awr(O_RESP_LO, ~response(n, L_INV) >> 32, 0);
    awr(O_RESP_HI, 32'h0, 0);
    awr(O_CMD, C_SUBMIT | (32'(L_INV) << 4), 0);
    #1;
    if (test_auth_hooks::apb_addr != aaddr(
        O_CMD
      ) || !test_auth_hooks::apb_we ||
        test_auth_hooks::apb_setup_c != test_auth_hooks::apb_rdy_c - 5)
      fail({where, ": the SUBMIT write was not a 6-cycle access"});
    a = test_auth_hooks::apb_rdy_c - 1;
    $display("auth_lkend: %s: SUBMIT setup in cycle %0d, PREADY %0d: accept A = %0d", where,
             test_auth_hooks::apb_setup_c, test_auth_hooks::apb_rdy_c, a);
    r_result = R_FAIL;
    r_fails = (r_fails < 65535) ? r_fails + 1 : 65535;
    r_total = (r_total < 65535) ? r_total + 1 : 65535;
    n_fail++;
    e_end = a + COMPUTE + longint'(d) * UNIT;
    // The first cycle of the lock-out.
    if (side == 0) expect_status(a + 18, 1, 0, res0, {where, ": cycle A + 18"});
    else expect_status(a + 19, 0, 1, R_FAIL, {where, ": cycle A + 19"});
    acov.sample_lkend(auth_cov::LK_START, side != 0);
    // The first unit boundary of AUTH_LOCKOUT_LEFT (for D 1 it is the end).
    if (d > 1) begin
      expect_left(a + 18 + UNIT + side, e_end, {where, ": first unit boundary"});
      acov.sample_lkend(auth_cov::LK_UNIT, side != 0);
      // A random cycle inside the lock-out, away from the end.
      if (d > 2)
        expect_left(a + 19 + UNIT + 7 + longint'($urandom_range(
                    0, ((d - 2) * UNIT - 20 < 6000) ? (d - 2) * UNIT - 20 : 6000)), e_end, {
                    where, ": inside"});
    end
    if (!to_end) begin
      acov.sample_lockout(ex);
      $display("auth_lkend: %s: F %0d, D %0d units, accept in cycle %0d: start and unit exact",
               where, r_fails, d, a);
      return;
    end
    // The end.
    if (side == 0) begin
      expect_status(e_end, 0, 1, R_FAIL, {where, ": last lock-out cycle"});
      expect_left(e_end + 7, e_end, {where, ": after the end"});
    end else begin
      expect_left(e_end - 6, e_end, {where, ": last unit"});
      expect_status(e_end + 1, 0, 0, R_FAIL, {where, ": first cycle after the lock-out"});
    end
    acov.sample_lkend(auth_cov::LK_END, side != 0);
    acov.sample_lockout(ex);
    check_state({where, ": after the lock-out"});
    $display("auth_lkend: %s: F %0d, D %0d units, accept in cycle %0d, end %0d: every probe exact",
             where, r_fails, d, a, e_end);
  endtask

  task run();
    start_rng();
    set_policy(1, 1);
    for (int k = 0; k < 4; k++) lockout(k % 2, $sformatf("failure %0d", k + 1));
    // e at its cap 15.
    preload(15, r_total, 0);
    lockout(0, "e 15 (F 16)", 0);
    reset_all();
    set_policy(1, 1);
    preload(16, 16, 0);
    lockout(1, "e 15 (F 17)", 0);
    acov.sample_sat(auth_cov::SAT_EXP);
    reset_all();
    $display("auth_lkend: %0d probes, each read at its planned cycle", n_probes);
    report_auth();
    report();
  endtask
endclass
