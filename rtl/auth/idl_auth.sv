// idl_auth: debug authentication unit (system domain), unit top (doc/auth.rst).
// Function: lock machine of the debug-access path: a challenge takes one fresh 64-bit value
//   from the RNG port (a value equal to the previous one is discarded) as the nonce; a
//   submission is checked by idl_siphash over {nonce, device ID, level} keyed by auth_key_i
//   and compared in constant time (one mismatch bit over all 64 bits); success sets the
//   access level, failure counts and, from AUTH_MAX_FAIL consecutive failures on, starts a
//   lock-out of AUTH_LOCKOUT_BASE x 2^min(F - M, 15) units of 1024 cycles. Frame 11 through
//   idl_auth_regs; the effective level goes to the debug-access port's check.
// Latency: a command is acted on in the frame's acknowledge cycle (accept cycle A); the
//   outcome of a submission is applied at the end of A+18 for every response (BUSY A+1 to
//   A+18); rng_ready_o rises the cycle after a challenge is accepted and falls the cycle
//   after a take.
// Handshakes: rng_valid_i / rng_ready_o: a value is taken in a cycle with both high;
//   rng_ready_o is a register, held until a take or a relock. regs is idl_reg_if.dev.
module idl_auth
  import idl_pkg::*;
  import idl_auth_pkg::*;
#(
  parameter logic [DEVID_W-1:0] DEVICE_ID = 32'h0000_0001  // message device ID (IDCODE)
) (
  // clock and reset (system domain)
  input  logic                clk_i,            // system clock
  input  logic                rst_ni,           // synchronous reset, active low
  // register frame 11
  idl_reg_if.dev              regs,             // AW = FRAME_OFS_W
  // SoC inputs, synchronized in the system domain
  input  logic                required_i,       // authentication required (strap)
  input  logic                dbgen_i,          // invasive debug enable (status only)
  input  logic                niden_i,          // non-invasive debug enable (status only)
  // device key (static) and random-number input
  input  logic [KEY_W-1:0]    auth_key_i,       // key, byte i in [8i+7:8i]
  input  logic                rng_valid_i,      // a random value is offered
  output logic                rng_ready_o,      // the unit takes a value
  input  logic [NONCE_W-1:0]  rng_data_i,       // the random value
  // debug-access port check
  output auth_level_e         dap_level_o,      // effective level (register)
  output logic                dap_policy_ro_o,  // refuse debug-access policy writes
  input  logic                dap_locked_i      // pulse: an operation refused by the lock
);

  // ---------------------------------------------------------------------------------------
  // Frame 11
  // ---------------------------------------------------------------------------------------
  logic                  cmd_valid;
  logic [2:0]            cmd_bits;
  auth_level_e           cmd_level;
  logic [TAG_W-1:0]      resp;
  logic                  resp_clear;
  logic [MAXF_W-1:0]     max_fail;
  logic [LBASE_W-1:0]    lockout_base;
  logic [REG_DATA_W-1:0] status;
  logic [NONCE_W-1:0]    nonce_rd;
  logic [FAIL_W-1:0]     fails_q;        // consecutive failures F
  logic [FAIL_W-1:0]     fails_total_q;  // failures since reset
  logic [LUNIT_W-1:0]    lk_units_q;     // lock-out units left

  idl_auth_regs #(
    .DEVICE_ID(DEVICE_ID)
  ) u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .regs          (regs),
    .cmd_valid_o   (cmd_valid),
    .cmd_bits_o    (cmd_bits),
    .cmd_level_o   (cmd_level),
    .resp_o        (resp),
    .resp_clear_i  (resp_clear),
    .max_fail_o    (max_fail),
    .lockout_base_o(lockout_base),
    .status_i      (status),
    .nonce_i       (nonce_rd),
    .fails_i       (fails_q),
    .fails_total_i (fails_total_q),
    .lockout_left_i(lk_units_q),
    .dap_locked_i  (dap_locked_i)
  );

  // ---------------------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------------------
  auth_state_e state_q;
  auth_state_e state_d;
  logic        lk_q;        // lock-out runs
  logic        cmd_chal;    // AUTH_CMD with CHALLENGE alone
  logic        cmd_submit;  // AUTH_CMD with SUBMIT alone
  logic        cmd_relock;  // AUTH_CMD with RELOCK alone
  logic        cmd_multi;   // more than one command bit
  logic        chal_ok;     // challenge accepted
  logic        submit_ok;   // submission accepted (cycle A)
  logic        level_ok;    // requested level is non-invasive or invasive

  assign cmd_chal   = cmd_valid && (cmd_bits == 3'b001);
  assign cmd_submit = cmd_valid && (cmd_bits == 3'b010);
  assign cmd_relock = cmd_valid && (cmd_bits == 3'b100);
  assign cmd_multi  = cmd_valid && (cmd_bits != 3'b000) && (cmd_bits != 3'b001)
                      && (cmd_bits != 3'b010) && (cmd_bits != 3'b100);
  assign level_ok   = (cmd_level == LVL_NONINV) || (cmd_level == LVL_INV);
  assign chal_ok    = cmd_chal && (state_q != AST_BUSY) && !lk_q;
  assign submit_ok  = cmd_submit && (state_q == AST_CHAL) && !lk_q && level_ok;
  assign resp_clear = submit_ok;

  // ---------------------------------------------------------------------------------------
  // RNG take and repeat check
  // ---------------------------------------------------------------------------------------
  logic               rdy_q;        // rng_ready_o register
  logic               take;         // a value is offered and taken this cycle
  logic               repeat_val;   // it equals the previous value taken
  logic               take_ok;      // taken as the nonce
  logic [NONCE_W-1:0] prev_q;       // last value taken since reset (never readable)
  logic               prev_vld_q;
  logic [NONCE_W-1:0] nonce_q;      // the nonce, valid in AST_CHAL
  logic               rng_rep_q;    // AUTH_STATUS.RNG_REPEAT

  assign take       = rng_valid_i && rdy_q && (state_q == AST_RNG) && !cmd_relock;
  assign repeat_val = prev_vld_q && (rng_data_i == prev_q);
  assign take_ok    = take && !repeat_val;

  // ---------------------------------------------------------------------------------------
  // Lock machine
  // ---------------------------------------------------------------------------------------
  logic sip_busy;
  logic sip_done;
  logic outcome;   // the outcome of the submission is applied this cycle (A+18)

  always_comb begin
    state_d = state_q;
    if (cmd_relock) begin
      state_d = AST_IDLE;
    end else begin
      unique case (state_q)
        AST_IDLE: if (chal_ok) state_d = AST_RNG;
        AST_RNG:  if (take_ok) state_d = AST_CHAL;
        AST_CHAL: begin
          if (chal_ok) begin
            state_d = AST_RNG;  // the open nonce is discarded
          end else if (submit_ok) begin
            state_d = AST_BUSY;
          end
        end
        AST_BUSY: if (outcome) state_d = AST_IDLE;
        default:  state_d = AST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q    <= AST_IDLE;
      rdy_q      <= 1'b0;
      prev_vld_q <= 1'b0;
      rng_rep_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      rdy_q   <= state_d == AST_RNG;
      if (take) begin
        prev_vld_q <= 1'b1;
      end
      if (take && repeat_val) begin
        rng_rep_q <= 1'b1;
      end
    end
  end

  // Datapath: the last value taken, and the nonce (cleared whenever it stops being valid).
  always_ff @(posedge clk_i) begin
    if (take) begin
      prev_q <= rng_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (state_d != AST_CHAL)) begin
      nonce_q <= '0;
    end else if (take_ok) begin
      nonce_q <= rng_data_i;
    end
  end

  assign nonce_rd    = (state_q == AST_CHAL) ? nonce_q : '0;
  assign rng_ready_o = rdy_q;

  // ---------------------------------------------------------------------------------------
  // Computation and constant-time compare
  // ---------------------------------------------------------------------------------------
  logic [63:0]      m1;           // last block: length, level, device ID
  logic [TAG_W-1:0] tag;
  logic [TAG_W-1:0] resp_q;       // response under check
  auth_level_e      req_level_q;  // level requested by the submission under check
  logic             mism_q;       // mismatch bit of the compare (A+17)
  logic             cmp_q;        // the compare was done in the previous cycle

  assign m1 = {MSG_LEN, 16'h0000, 6'b0, cmd_level, DEVICE_ID};

  idl_siphash u_sip (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .start_i(submit_ok && !cmd_relock),
    .clear_i(cmd_relock),
    .busy_o (sip_busy),
    .done_o (sip_done),
    .key_i  (auth_key_i),
    .m0_i   (nonce_q),
    .m1_i   (m1),
    .tag_o  (tag)
  );

  // The response and the requested level are held from the accept to the compare; the
  // compare reduces all 64 bits at once, whatever they hold.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || cmd_relock || sip_done) begin
      resp_q <= '0;
    end else if (submit_ok) begin
      resp_q <= resp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_level_q <= LVL_LOCKED;
    end else if (submit_ok) begin
      req_level_q <= cmd_level;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || cmd_relock) begin
      mism_q <= 1'b0;
      cmp_q  <= 1'b0;
    end else begin
      mism_q <= sip_done ? (|(tag ^ resp_q)) : 1'b0;
      cmp_q  <= sip_done && (state_q == AST_BUSY);
    end
  end

  assign outcome = cmp_q && (state_q == AST_BUSY) && !cmd_relock;

  // ---------------------------------------------------------------------------------------
  // Level, result, command error, failure counts
  // ---------------------------------------------------------------------------------------
  auth_level_e  level_q;
  auth_result_e result_q;
  logic         cmd_err_q;
  logic         fail_now;   // a failure is applied this cycle
  logic         cmd_acc;    // a command was accepted this cycle
  logic         cmd_bad;    // a command was refused this cycle

  assign fail_now = outcome && mism_q;
  assign cmd_acc  = cmd_relock || chal_ok || submit_ok;
  assign cmd_bad  = cmd_multi || (cmd_chal && !chal_ok) || (cmd_submit && !submit_ok);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      level_q       <= LVL_LOCKED;
      result_q      <= RES_NONE;
      cmd_err_q     <= 1'b0;
      fails_q       <= '0;
      fails_total_q <= '0;
    end else begin
      if (cmd_relock) begin
        level_q  <= LVL_LOCKED;
        result_q <= RES_NONE;
      end else if (outcome) begin
        result_q <= mism_q ? RES_FAIL : RES_OK;
        if (!mism_q) begin
          level_q <= req_level_q;
        end
      end
      if (cmd_acc) begin
        cmd_err_q <= 1'b0;
      end else if (cmd_bad) begin
        cmd_err_q <= 1'b1;
      end
      if (outcome && !mism_q) begin
        fails_q <= '0;
      end else if (fail_now && (fails_q != '1)) begin
        fails_q <= fails_q + 1'b1;
      end
      if (fail_now && (fails_total_q != '1)) begin
        fails_total_q <= fails_total_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lock-out: the delay of the next failure is prepared every cycle from F, M and B (all
  // registers), so the failure cycle only loads it.
  // ---------------------------------------------------------------------------------------
  logic [FAIL_W-1:0]  f_next;      // F after one more failure, saturating
  logic [FAIL_W-1:0]  m_eff;       // M, 0 acting as 1
  logic [LBASE_W-1:0] b_eff;       // B, 0 acting as 1
  logic [FAIL_W-1:0]  f_over;      // f_next - m_eff
  logic [LEXP_W-1:0]  lk_exp;
  logic               lk_arm_q;    // the next failure starts a lock-out
  logic [LUNIT_W-1:0] lk_delay_q;  // its delay in units
  logic [LPRE_W-1:0]  lk_pre_q;    // prescaler: cycles of the current unit

  assign f_next = (fails_q == '1) ? fails_q : fails_q + 1'b1;
  assign m_eff  = (max_fail == '0) ? FAIL_W'(1) : FAIL_W'(max_fail);
  assign b_eff  = (lockout_base == '0) ? LBASE_W'(1) : lockout_base;
  assign f_over = f_next - m_eff;
  assign lk_exp = (f_over > FAIL_W'(LEXP_MAX)) ? LEXP_W'(LEXP_MAX) : f_over[LEXP_W-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lk_arm_q   <= 1'b0;
      lk_delay_q <= '0;
    end else begin
      lk_arm_q   <= f_next >= m_eff;
      lk_delay_q <= LUNIT_W'(b_eff) << lk_exp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lk_q       <= 1'b0;
      lk_units_q <= '0;
      lk_pre_q   <= '0;
    end else if (fail_now && lk_arm_q) begin
      lk_q       <= 1'b1;
      lk_units_q <= lk_delay_q;
      lk_pre_q   <= '0;
    end else if (lk_q) begin
      lk_pre_q <= lk_pre_q + 1'b1;
      if (lk_pre_q == '1) begin
        lk_units_q <= lk_units_q - 1'b1;
        lk_q       <= lk_units_q != LUNIT_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Status and the port's check
  // ---------------------------------------------------------------------------------------
  always_comb begin
    status                                = '0;
    status[AST_LEVEL+:LVL_W]              = level_q;
    status[AST_REQUIRED]                  = required_i;
    status[AST_DBGEN]                     = dbgen_i;
    status[AST_NIDEN]                     = niden_i;
    status[AST_NONCE_VALID]               = state_q == AST_CHAL;
    status[AST_RNG_WAIT]                  = state_q == AST_RNG;
    status[AST_BUSY_BIT]                  = state_q == AST_BUSY;
    status[AST_LOCKOUT]                   = lk_q;
    status[AST_RESULT+:$bits(result_q)]   = result_q;
    status[AST_CMD_ERR]                   = cmd_err_q;
    status[AST_RNG_REPEAT]                = rng_rep_q;
  end

  auth_level_e dap_level_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dap_level_q <= LVL_LOCKED;
    end else begin
      dap_level_q <= required_i ? level_q : LVL_INV;
    end
  end

  assign dap_level_o     = dap_level_q;
  assign dap_policy_ro_o = required_i;

  logic unused;
  assign unused = sip_busy;

endmodule
