// idl_auth_chk: bound checker of idl_auth (debug authentication lock machine), through
// bind_auth.sv (doc/auth.rst, Assertions).
// Checks: the level changes only to locked at a relock, or to the requested level when a
//   submission's outcome is applied with a response equal to SipHash-2-4 of {nonce, device
//   ID, level} under the key captured at its accept (computed here by a behavioural function);
//   an outcome is applied exactly 18 cycles after its accept unless a relock came between,
//   BUSY lasts from accept + 1 to the outcome; no accept during lock-out, which lasts
//   exactly its delay x 1024 cycles; rng_ready_o stays high until a value is taken as the
//   nonce or a relock, and falls after the take; the nonce becomes valid only with a take and
//   is hidden from the cycle after its submission; the port's level is the lock's level while
//   authentication is required, invasive otherwise.
module idl_auth_chk
  import idl_auth_pkg::*;
#(
  parameter logic [DEVID_W-1:0] DEVICE_ID = 32'h0000_0001  // message device ID
) (
  input logic               clk_i,         // system clock
  input logic               rst_ni,        // system reset
  input auth_state_e        state_q,       // lock machine state
  input auth_level_e        level_q,       // access level
  input auth_level_e        cmd_level,     // level of the command
  input auth_level_e        dap_level_o,   // effective level to the port
  input logic               required_i,    // authentication required
  input logic               submit_ok,     // accept of a submission
  input logic               chal_ok,       // accept of a challenge
  input logic               cmd_relock,    // relock command
  input logic               outcome,       // outcome applied
  input logic               mism_q,        // mismatch bit of the outcome
  input logic [TAG_W-1:0]   resp,          // response registers
  input logic [NONCE_W-1:0] nonce_q,       // nonce register
  input logic [NONCE_W-1:0] nonce_rd,      // nonce as read
  input logic [KEY_W-1:0]   auth_key_i,    // device key
  input logic               rng_valid_i,   // RNG valid
  input logic               rng_ready_o,   // RNG ready
  input logic               take_ok,       // value taken as the nonce
  input logic               lk_q,          // lock-out runs
  input logic               fail_now,      // failure applied
  input logic               lk_arm_q,      // the failure starts a lock-out
  input logic [LUNIT_W-1:0] lk_delay_q     // its delay in units
);

  // ---- reference SipHash-2-4 of the 13-byte message (behavioural) -------------------------
  function automatic logic [63:0] rl(input logic [63:0] x, input int unsigned n);
    return (x << n) | (x >> (64 - n));
  endfunction

  typedef logic [3:0][63:0] sip_state_t;  // v3, v2, v1, v0

  function automatic sip_state_t sip_round(input sip_state_t v);
    sip_state_t r;
    r = v;
    r[0] = r[0] + r[1];
    r[1] = rl(r[1], 13) ^ r[0];
    r[0] = rl(r[0], 32);
    r[2] = r[2] + r[3];
    r[3] = rl(r[3], 16) ^ r[2];
    r[0] = r[0] + r[3];
    r[3] = rl(r[3], 21) ^ r[0];
    r[2] = r[2] + r[1];
    r[1] = rl(r[1], 17) ^ r[2];
    r[2] = rl(r[2], 32);
    return r;
  endfunction

  function automatic logic [63:0] sip_ref(input logic [KEY_W-1:0] key, input logic [63:0] m0,
                                          input logic [63:0] m1);
    sip_state_t v;
    logic [1:0][63:0] m;
    v[0] = key[63:0] ^ SIP_C0;
    v[1] = key[127:64] ^ SIP_C1;
    v[2] = key[63:0] ^ SIP_C2;
    v[3] = key[127:64] ^ SIP_C3;
    m[0] = m0;
    m[1] = m1;
    for (int unsigned b = 0; b < 2; b++) begin
      v[3] = v[3] ^ m[b];
      v    = sip_round(sip_round(v));
      v[0] = v[0] ^ m[b];
    end
    v[2] = v[2] ^ SIP_FIN;
    for (int unsigned r = 0; r < 4; r++) begin
      v = sip_round(v);
    end
    return v[0] ^ v[1] ^ v[2] ^ v[3];
  endfunction

  // ---- what the accept captured --------------------------------------------------------
  logic [63:0]  exp_q;    // expected response of the submission under check
  logic [63:0]  got_q;    // response it carried
  auth_level_e  lvl_q;    // level it asked for
  logic [4:0]   cnt_q;    // cycles to its outcome, 0: none open
  logic [63:0]  m1;

  assign m1 = {MSG_LEN, 16'h0000, 6'b0, cmd_level, DEVICE_ID};

  always_ff @(posedge clk_i) begin
    if (!rst_ni || cmd_relock) begin
      cnt_q <= '0;
    end else if (submit_ok) begin
      cnt_q <= 5'(AUTH_BUSY_CYCLES);
      exp_q <= sip_ref(auth_key_i, nonce_q, m1);
      got_q <= resp;
      lvl_q <= cmd_level;
    end else if (cnt_q != '0) begin
      cnt_q <= cnt_q - 1'b1;
    end
  end

  // ---- lock-out length -----------------------------------------------------------------
  logic [47:0] lk_cnt_q;  // cycles of lock-out left by the reference

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lk_cnt_q <= '0;
    end else if (fail_now && lk_arm_q) begin
      lk_cnt_q <= 48'(lk_delay_q) << LPRE_W;
    end else if (lk_cnt_q != '0) begin
      lk_cnt_q <= lk_cnt_q - 1'b1;
    end
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_level_change: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (level_q != $past(level_q)) |->
      (($past(cmd_relock) && (level_q == LVL_LOCKED))
       || ($past(outcome) && !$past(mism_q) && (level_q == lvl_q))))
    else $error("idl_auth_chk: level changed without a relock or a matching response");

  a_match: assert property (@(posedge clk_i) disable iff (!rst_ni)
    outcome |-> (mism_q == (exp_q != got_q)))
    else $error("idl_auth_chk: outcome disagrees with SipHash-2-4 of the message");

  a_outcome_time: assert property (@(posedge clk_i) disable iff (!rst_ni)
    outcome == ((cnt_q == 5'd1) && !cmd_relock))
    else $error("idl_auth_chk: outcome not exactly 18 cycles after its accept");

  a_busy_time: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == AST_BUSY) == (cnt_q != '0))
    else $error("idl_auth_chk: BUSY does not span accept + 1 to the outcome");

  a_no_accept_lockout: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (submit_ok || chal_ok) |-> !lk_q)
    else $error("idl_auth_chk: command accepted during lock-out");

  a_lockout_time: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lk_q == (lk_cnt_q != '0))
    else $error("idl_auth_chk: lock-out not exactly its delay");

  a_rng_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rng_ready_o && !take_ok && !cmd_relock) |=> rng_ready_o)
    else $error("idl_auth_chk: rng_ready_o dropped without a take or a relock");

  a_rng_drop: assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_ok |=> !rng_ready_o)
    else $error("idl_auth_chk: rng_ready_o high after the nonce was taken");

  a_rng_take: assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_ok |-> (rng_valid_i && rng_ready_o))
    else $error("idl_auth_chk: value taken without the handshake");

  a_nonce_take: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((state_q == AST_CHAL) && ($past(state_q) != AST_CHAL)) |-> $past(take_ok))
    else $error("idl_auth_chk: nonce valid without a take");

  a_nonce_hidden: assert property (@(posedge clk_i) disable iff (!rst_ni)
    submit_ok |=> (nonce_rd == '0))
    else $error("idl_auth_chk: nonce still readable after its submission");

  a_nonce_zero: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q != AST_CHAL) |-> (nonce_rd == '0))
    else $error("idl_auth_chk: nonce readable with no challenge open");

  a_dap_level: assert property (@(posedge clk_i) disable iff (!rst_ni)
    dap_level_o == ($past(required_i) ? $past(level_q) : LVL_INV))
    else $error("idl_auth_chk: effective level of the port wrong");
  // verilog_format: on

endmodule
