// test_auth_relock: relock, commands refused during a computation, and reset in the middle of
// a computation (doc/auth.rst, Refused commands, Relock, Reset), auth_required_i = 1.
// 1. A right submission, then RELOCK while BUSY (through APB, within the 18 cycles): the
//    outcome is never applied (level locked, RESULT 0, counts unchanged), no nonce left.
// 2. The same from the invasive level: locked afterwards.
// 3. CHALLENGE and SUBMIT written while BUSY are refused (CMD_ERR), the computation's outcome
//    is applied as if they had not come.
// 4. RELOCK with a pending random-number request: rng_ready_o falls, RNG_WAIT clears.
// 5. Reset in the middle of a right submission (+RST_AT=<n> cycles after the accept, default
//    random in 1..17): the path stays locked after the reset.
class test_auth_relock #(
  int RW = 2
) extends test_auth_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // Writes the right response and SUBMIT through APB; returns the cycle after the write.
  task start_right(int unsigned lvl, output bit [63:0] n, output longint t_acc);
    bit [63:0] r;
    challenge(n, 0);
    r = response(n, lvl);
    awr(O_RESP_LO, r[31:0], 0);
    awr(O_RESP_HI, r[63:32], 0);
    awr(O_CMD, C_SUBMIT | (32'(lvl) << 4), 0);
    t_acc = env.ctl.sys_cycles;
  endtask

  task run();
    bit [63:0]   n;
    longint      t_acc;
    longint      t;
    logic [31:0] s;
    int unsigned rst_at;
    start_rng();
    // 1. Relock in the computation.
    start_right(L_INV, n, t_acc);
    awr(O_CMD, C_RELOCK, 0);
    t = env.ctl.sys_cycles;
    if (t - t_acc >= COMPUTE)
      fail($sformatf("relock came %0d cycles after the accept: not in the computation", t - t_acc));
    r_level = L_LOCKED;
    r_result = R_NONE;
    env.wait_sys(COMPUTE + 4);
    check_state("relock during a right submission");
    status(s, 0);
    if (s[S_NONCE_VALID] || s[S_RNG_WAIT]) fail($sformatf("after relock: AUTH_STATUS %08h", s));
    expect_locked(A_FUN_SYNC_PERIOD, 0, "frame 2 after the abandoned submission");
    // 2. From the invasive level.
    unlock(L_INV, 0);
    start_right(L_INV, n, t_acc);
    awr(O_CMD, C_RELOCK, 0);
    r_level = L_LOCKED;
    r_result = R_NONE;
    env.wait_sys(COMPUTE + 4);
    check_state("relock during a submission at the invasive level");
    expect_locked(A_FUN_SYNC_PERIOD, 0, "frame 2 after relock from invasive");
    // 3. Commands while BUSY.
    start_right(L_NONINV, n, t_acc);
    awr(O_CMD, C_CHALLENGE, 0);
    awr(O_CMD, C_SUBMIT | (32'(L_INV) << 4), 0);
    t = env.ctl.sys_cycles;
    if (t - t_acc >= COMPUTE)
      fail($sformatf("the commands came %0d cycles after the accept: not while BUSY", t - t_acc));
    env.wait_sys(COMPUTE + 4);
    status(s, 0);
    if (!s[S_CMD_ERR]) fail($sformatf("commands while BUSY: AUTH_STATUS %08h, CMD_ERR not set", s));
    if (s[S_RNG_WAIT] || s[S_NONCE_VALID]) fail($sformatf("CHALLENGE while BUSY acted: %08h", s));
    r_level = L_NONINV;
    r_result = R_OK;
    r_fails = 0;
    n_ok++;
    n_refused += 2;
    acov.sample_refused("busy");
    check_state("commands while BUSY");
    // 4. Relock with a pending request.
    rng.avail = 0;
    env.wait_sys(2);
    awr(O_CMD, C_CHALLENGE, 0);
    env.wait_sys(4);
    if (aif.rng_ready !== 1'b1) fail("rng_ready_o low after a challenge with no value");
    relock(0);
    env.wait_sys(2);
    if (aif.rng_ready !== 1'b0) fail("rng_ready_o high after the relock");
    status(s, 0);
    if (s[S_RNG_WAIT]) fail($sformatf("RNG_WAIT after the relock: %08h", s));
    check_state("relock with a pending request");
    rng.avail = 1;
    // 5. Reset in the middle of a right submission.
    rst_at = arg_int("RST_AT", 1 + ($urandom() % 17));
    start_right(L_INV, n, t_acc);
    t = env.ctl.sys_cycles;
    if (t - t_acc < rst_at) env.wait_sys(int'(rst_at - (t - t_acc)));
    reset_all();
    check_state($sformatf("reset %0d cycles into the computation", rst_at), 1);
    expect_locked(A_FUN_SYNC_PERIOD, 0, "frame 2 after a reset in the computation");
    expect_locked(A_CTM_GATE_ADDR, 1, "frame 6 write after a reset in the computation");
    report_auth();
    report();
  endtask

  localparam logic [16:0] A_CTM_GATE_ADDR = 17'h06000;
endclass
