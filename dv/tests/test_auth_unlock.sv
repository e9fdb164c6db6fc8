// test_auth_unlock: challenge and response at each level through JTAG with the reference's
// response (doc/auth.rst, Challenge and response; Authentication required: the level table).
// Locked -> non-invasive: every frame read; writes reach every frame but frame 6 (refused,
// locked) and the policy registers. -> invasive: frame 6 writes reach too, policy writes
// still refused. Step down to non-invasive (a lower level by success), relock (locked again,
// RESULT 0), unlock through APB. After each submission: the nonce and the response registers
// read 0, NONCE_VALID is 0, and a second SUBMIT without a new challenge is refused.
class test_auth_unlock #(
  int RW = 2
) extends test_auth_base #(RW);
  localparam logic [16:0] A_CTM_GATE = 17'h06000;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // Accesses of the level table at the reference level.
  task check_table(string where);
    string w;
    w = $sformatf("%s (level %0d)", where, r_level);
    jread_expect(A_ID, ID_VALUE, {"ID, ", w});
    if (r_level == L_LOCKED) begin
      expect_locked(A_FUN_SYNC_PERIOD, 0, {"frame 2 read, ", w});
      expect_locked(A_CTM_GATE, 0, {"frame 6 read, ", w});
    end else begin
      expect_allowed(A_FUN_SYNC_PERIOD, 1, 32'd640, {"frame 2 write, ", w});
      jread_expect(A_FUN_SYNC_PERIOD, 32'd640, {"frame 2 read back, ", w});
      expect_allowed(env.ite_addr(0, O_ITE_IDLE_CLOSE), 0, 0, {"frame 16 read, ", w});
      expect_allowed(A_CTM_GATE, 0, 0, {"frame 6 read, ", w});
      if (r_level == L_NONINV) expect_locked(A_CTM_GATE, 1, {"frame 6 write, ", w});
      else expect_allowed(A_CTM_GATE, 1, 32'h0, {"frame 6 write, ", w});
    end
    expect_locked(aaddr(O_LOCKOUT_BASE), 1, {"policy write, ", w});
  endtask

  task after_submit(string where, bit jtag);
    logic [31:0] d;
    ard(O_NONCE_LO, d, jtag);
    if (d !== 0) fail($sformatf("%s: AUTH_NONCE_LO %08h after the submission", where, d));
    ard(O_NONCE_HI, d, jtag);
    if (d !== 0) fail($sformatf("%s: AUTH_NONCE_HI %08h after the submission", where, d));
    ard(O_RESP_LO, d, jtag);
    if (d !== 0) fail($sformatf("%s: AUTH_RESP_LO %08h", where, d));
    ard(O_RESP_HI, d, jtag);
    if (d !== 0) fail($sformatf("%s: AUTH_RESP_HI %08h", where, d));
    refused_cmd(C_SUBMIT | (32'(L_INV) << 4), "no nonce", jtag);
    check_state(where, jtag);
  endtask

  task run();
    start_rng();
    check_table("after reset");
    unlock(L_NONINV, 1);
    after_submit("non-invasive unlock", 1);
    check_table("unlocked");
    unlock(L_INV, 1);
    after_submit("invasive unlock", 1);
    check_table("unlocked");
    unlock(L_NONINV, 1);
    after_submit("step down", 1);
    check_table("stepped down");
    relock(1);
    check_state("relock", 1);
    check_table("relocked");
    unlock(L_INV, 0);
    after_submit("invasive unlock through APB", 0);
    check_table("unlocked through APB");
    relock(0);
    check_state("relock through APB", 0);
    check_table("relocked through APB");
    report_auth();
    report();
  endtask
endclass
