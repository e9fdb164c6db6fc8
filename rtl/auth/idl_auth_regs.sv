// idl_auth_regs: register frame 11 of the debug authentication unit (system domain,
//   doc/auth.rst "Registers").
// Function: AUTH_STATUS, the AUTH_CMD command pulse, the nonce readout, the write-only
//   response registers (cleared when a submission is accepted), the failure counts, the count
//   of debug-access operations refused by the lock, the lock-out time left, the device ID and
//   the policy registers with their set-once lock.
// Latency: the register bus answers one cycle after req rises; an AUTH_CMD write reaches the
//   lock machine as cmd_valid_o in the acknowledge cycle; a response write is visible on
//   resp_o from the acknowledge cycle.
// Handshakes: regs is the frame's register bus (idl_reg_if.dev, AW = FRAME_OFS_W). Byte
//   strobes are honoured; unmapped offsets answer err; writes to read-only registers are
//   ignored; write-only registers read 0.
module idl_auth_regs
  import idl_pkg::*;
  import idl_auth_pkg::*;
#(
  parameter logic [DEVID_W-1:0] DEVICE_ID = 32'h0000_0001  // message device ID (IDCODE)
) (
  // clock and reset (system domain)
  input  logic                clk_i,           // system clock
  input  logic                rst_ni,          // synchronous reset, active low
  // register frame 11
  idl_reg_if.dev              regs,            // AW = FRAME_OFS_W
  // commands and response to the lock machine
  output logic                cmd_valid_o,     // pulse: AUTH_CMD byte 0 written
  output logic [2:0]          cmd_bits_o,      // {RELOCK, SUBMIT, CHALLENGE}
  output auth_level_e         cmd_level_o,     // AUTH_CMD.LEVEL
  output logic [TAG_W-1:0]    resp_o,          // {AUTH_RESP_HI, AUTH_RESP_LO}
  input  logic                resp_clear_i,    // pulse: a submission took the response
  // policy
  output logic [MAXF_W-1:0]   max_fail_o,      // AUTH_MAX_FAIL
  output logic [LBASE_W-1:0]  lockout_base_o,  // AUTH_LOCKOUT_BASE
  // status from the lock machine and the inputs
  input  logic [REG_DATA_W-1:0] status_i,      // AUTH_STATUS
  input  logic [NONCE_W-1:0]  nonce_i,         // nonce, zero unless valid
  input  logic [FAIL_W-1:0]   fails_i,         // consecutive failures
  input  logic [FAIL_W-1:0]   fails_total_i,   // failures since reset
  input  logic [LUNIT_W-1:0]  lockout_left_i,  // lock-out units left
  // debug-access port
  input  logic                dap_locked_i     // pulse: an operation refused by the lock
);

  localparam int unsigned POLICY_LOCK = 0;

  logic                  acc_q;         // ack register
  logic                  acc_stb;       // access performed this cycle
  logic                  wr_stb;
  logic [REG_DATA_W-1:0] rdata_d;
  logic [REG_DATA_W-1:0] rdata_q;
  logic                  err_d;
  logic                  err_q;
  logic                  cmd_valid_q;
  logic [2:0]            cmd_bits_q;
  auth_level_e           cmd_level_q;
  logic [REG_DATA_W-1:0] resp_lo_q;
  logic [REG_DATA_W-1:0] resp_hi_q;
  logic [MAXF_W-1:0]     max_fail_q;
  logic [LBASE_W-1:0]    lbase_q;
  logic                  plock_q;       // AUTH_POLICY_LOCK.LOCK
  logic [DENIED_W-1:0]   denied_q;      // AUTH_DENIED
  logic                  pol_wr;        // a policy register may be written this cycle

  // ---- register access -----------------------------------------------------------------
  assign acc_stb = regs.req & ~acc_q;
  assign wr_stb  = acc_stb & regs.we & ~err_d;
  assign pol_wr  = wr_stb & ~plock_q;

  always_comb begin
    rdata_d = '0;
    err_d   = 1'b0;
    unique case (regs.addr)
      AOFS_STATUS:       rdata_d = status_i;
      AOFS_CMD:          ;
      AOFS_NONCE_LO:     rdata_d = nonce_i[31:0];
      AOFS_NONCE_HI:     rdata_d = nonce_i[63:32];
      AOFS_RESP_LO:      ;
      AOFS_RESP_HI:      ;
      AOFS_FAILS:        rdata_d = {fails_total_i, fails_i};
      AOFS_DENIED:       rdata_d[DENIED_W-1:0] = denied_q;
      AOFS_LOCKOUT_LEFT: rdata_d[LUNIT_W-1:0] = lockout_left_i;
      AOFS_DEVID:        rdata_d = DEVICE_ID;
      AOFS_MAX_FAIL:     rdata_d[MAXF_W-1:0] = max_fail_q;
      AOFS_LOCKOUT_BASE: rdata_d[LBASE_W-1:0] = lbase_q;
      AOFS_POLICY_LOCK:  rdata_d[POLICY_LOCK] = plock_q;
      default:           err_d = 1'b1;
    endcase
  end

  // ---- command pulse -------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_bits_q  <= '0;
      cmd_level_q <= LVL_LOCKED;
    end else begin
      cmd_valid_q <= wr_stb && (regs.addr == AOFS_CMD) && regs.wstrb[0];
      if (wr_stb && (regs.addr == AOFS_CMD) && regs.wstrb[0]) begin
        cmd_bits_q  <= regs.wdata[ACMD_RELOCK:ACMD_CHALLENGE];
        cmd_level_q <= auth_level_e'(regs.wdata[ACMD_LEVEL+:LVL_W]);
      end
    end
  end

  // ---- response registers: cleared when a submission takes them ----------------------------
  function automatic logic [REG_DATA_W-1:0] strb_merge(input logic [REG_DATA_W-1:0] old,
                                                       input logic [REG_DATA_W-1:0] wdata,
                                                       input logic [REG_STRB_W-1:0] wstrb);
    logic [REG_DATA_W-1:0] r;
    r = old;
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      if (wstrb[b]) r[8*b+:8] = wdata[8*b+:8];
    end
    return r;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni || resp_clear_i) begin
      resp_lo_q <= '0;
      resp_hi_q <= '0;
    end else if (wr_stb) begin
      if (regs.addr == AOFS_RESP_LO) resp_lo_q <= strb_merge(resp_lo_q, regs.wdata, regs.wstrb);
      if (regs.addr == AOFS_RESP_HI) resp_hi_q <= strb_merge(resp_hi_q, regs.wdata, regs.wstrb);
    end
  end

  // ---- policy registers ----------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      max_fail_q <= MAX_FAIL_RESET;
      lbase_q    <= LOCKOUT_BASE_RESET;
      plock_q    <= 1'b0;
    end else if (pol_wr) begin
      if ((regs.addr == AOFS_MAX_FAIL) && regs.wstrb[0]) begin
        max_fail_q <= regs.wdata[MAXF_W-1:0];
      end
      if (regs.addr == AOFS_LOCKOUT_BASE) begin
        lbase_q <= LBASE_W'(strb_merge(REG_DATA_W'(lbase_q), regs.wdata, regs.wstrb));
      end
      if ((regs.addr == AOFS_POLICY_LOCK) && regs.wstrb[0] && regs.wdata[POLICY_LOCK]) begin
        plock_q <= 1'b1;
      end
    end
  end

  // ---- refused debug-access operations, saturating -----------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      denied_q <= '0;
    end else if (dap_locked_i && (denied_q != '1)) begin
      denied_q <= denied_q + 1'b1;
    end
  end

  // ---- answer --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_q <= 1'b0;
    end else begin
      acc_q <= acc_stb;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      err_q   <= 1'b0;
    end else if (acc_stb) begin
      rdata_q <= rdata_d;
      err_q   <= err_d;
    end
  end

  assign regs.ack       = acc_q;
  assign regs.rdata     = rdata_q;
  assign regs.err       = err_q;
  assign cmd_valid_o    = cmd_valid_q;
  assign cmd_bits_o     = cmd_bits_q;
  assign cmd_level_o    = cmd_level_q;
  assign resp_o         = {resp_hi_q, resp_lo_q};
  assign max_fail_o     = max_fail_q;
  assign lockout_base_o = lbase_q;

endmodule
