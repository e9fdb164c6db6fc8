// idl_auth_lock_fv: formal harness and properties of the lock machine of idl_auth
// (SymbiYosys, auth_lock.sby), with the SipHash datapath abstracted (idl_siphash_abs.sv: the
// page's schedule, a free tag per computation, so the match bit is free).
// Environment: the harness is the host of frame 11 (rtl/if/idl_reg_if.sv rules): req held
//   with a stable command until ack, low in the cycle after ack; the frame acks one cycle
//   after req (doc/auth.rst, Registers), assumed. required_i, dbgen_i, niden_i, auth_key_i,
//   rng_valid_i, rng_data_i and dap_locked_i are free in every cycle (rng_valid_i need not be
//   held). rst_ni is low in the first cycle and free afterwards.
// Reference (written from doc/auth.rst, not from the RTL): the harness's level sh_lvl is
//   locked at reset and at an accepted RELOCK (an AUTH_CMD write with RELOCK alone); it takes
//   the requested level at A+18 of a computation whose tag equals the response the
//   registers held at the accept A (byte strobes honoured), unless a RELOCK or reset came
//   between. The accept is the abstraction's start_i.
// Properties:
//   level  dap_level_o (a register) equals the effective level of the reference in the cycle
//          before: sh_lvl while required_i was 1, invasive while it was 0; locked in the cycle
//          after a reset (so: no unlock without a matching response, the level changes only
//          at an outcome, a relock or a reset, and no access level past the lock);
//          AUTH_STATUS.LEVEL read equals sh_lvl of the request cycle; dap_policy_ro_o equals
//          required_i.
//   accept start_i only in the acknowledge cycle of an AUTH_CMD write of SUBMIT alone with
//          LEVEL 1 or 2, never while a computation runs, only with a fresh nonce (a value
//          taken after the last accept, relock, reset or challenge, differing from the value
//          taken before it), and with m0 = that nonce, m1 = 0x0D << 56 | level << 32 | DEVID
//          and the key from auth_key_i.
//   rng    rng_ready_o rises only in the cycle after an AUTH_CMD write with CHALLENGE; it is
//          low in the cycle after an accepted RELOCK.
// Proof aids (lm_*): equalities between the unit's registers (level_q, resp, resp_q,
//   req_level_q, mism_q, prev_q, prev_vld_q, nonce_q) and the reference's, proved with the
//   properties; they only help PDR find the 64-bit equalities.
// Form: clocked assert property of one expression, the previous cycle in explicit registers.
module idl_auth_lock_fv
  import idl_pkg::*;
  import idl_auth_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  // frame 11 host (free, constrained below)
  input logic                   req_i,
  input logic                   we_i,
  input logic [FRAME_OFS_W-1:0] addr_i,
  input logic [REG_DATA_W-1:0]  wdata_i,
  input logic [REG_STRB_W-1:0]  wstrb_i,
  // SoC inputs (free)
  input logic                   required_i,
  input logic                   dbgen_i,
  input logic                   niden_i,
  input logic [127:0]           auth_key_i,
  input logic                   rng_valid_i,
  input logic [63:0]            rng_data_i,
  input logic                   dap_locked_i
);
  localparam logic [31:0] DEVID = 32'h11D7_5001;
  localparam logic [1:0] LOCKED = 2'd0;
  localparam logic [1:0] INV = 2'd2;

  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();
  assign regs.req   = req_i;
  assign regs.we    = we_i;
  assign regs.addr  = addr_i;
  assign regs.wdata = wdata_i;
  assign regs.wstrb = wstrb_i;

  logic        rng_ready;
  logic [1:0]  dap_level;
  logic        dap_policy_ro;

  idl_auth #(
    .DEVICE_ID(DEVID)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .regs           (regs),
    .required_i     (required_i),
    .dbgen_i        (dbgen_i),
    .niden_i        (niden_i),
    .auth_key_i     (auth_key_i),
    .rng_valid_i    (rng_valid_i),
    .rng_ready_o    (rng_ready),
    .rng_data_i     (rng_data_i),
    .dap_level_o    (dap_level),
    .dap_policy_ro_o(dap_policy_ro),
    .dap_locked_i   (dap_locked_i)
  );

  // The abstraction's ports (the accept and the message handed to the datapath).
  logic        start;
  logic [127:0] key_in;
  logic [63:0] m0;
  logic [63:0] m1;
  logic        done;
  logic [63:0] tag;
  assign start  = u_dut.u_sip.start_i;
  assign key_in = u_dut.u_sip.key_i;
  assign m0     = u_dut.u_sip.m0_i;
  assign m1     = u_dut.u_sip.m1_i;
  assign done   = u_dut.u_sip.done_o;
  assign tag    = u_dut.u_sip.tag_o;

  // ---- bus events ------------------------------------------------------------------------
  logic wr_ack;
  logic cmd_ack;     // AUTH_CMD byte 0 written
  logic relock_acc;  // RELOCK alone: always accepted
  logic submit_cmd;  // SUBMIT alone with LEVEL 1 or 2
  logic chal_cmd;    // CHALLENGE alone
  logic take;
  assign wr_ack     = regs.req && regs.ack && regs.we;
  assign cmd_ack    = wr_ack && regs.addr == 12'h004 && regs.wstrb[0];
  assign relock_acc = cmd_ack && regs.wdata[2:0] == 3'b100;
  assign submit_cmd = cmd_ack && regs.wdata[2:0] == 3'b010 &&
                      (regs.wdata[5:4] == 2'd1 || regs.wdata[5:4] == 2'd2);
  assign chal_cmd   = cmd_ack && regs.wdata[2:0] == 3'b001;
  assign take       = rng_valid_i && rng_ready;

  // ---- reference state (harness registers; initial values are the harness's only) --------
  logic        first_q = 1'b1;
  logic        req_q = 1'b0;
  logic        ack_q = 1'b0;
  logic [FRAME_OFS_W+REG_DATA_W+REG_STRB_W:0] cmd_q;
  logic [63:0] sh_resp;        // the response registers as written
  logic [1:0]  sh_lvl;
  logic        pend_q;         // a computation runs (A+1 to A+18)
  logic [4:0]  pend_cnt;       // cycles since the accept
  logic [1:0]  pend_lvl;
  logic [63:0] pend_resp;
  logic        match_q;        // tag of the computation equals its response (A+18)
  logic        last_v;         // a value was taken since reset
  logic [63:0] last_take;
  logic        fresh_q;        // a fresh nonce is held
  logic [63:0] fresh_val;
  logic        rdy_q = 1'b0;
  logic        chal_q = 1'b0;
  logic        relock_q = 1'b0;
  logic        run_q = 1'b0;
  logic        st_rd;          // an AUTH_STATUS read is acknowledged
  logic        reqd_q = 1'b0;  // required_i in the cycle before
  logic [1:0]  lvl_q = 2'd0;   // sh_lvl in the cycle before

  assign st_rd = regs.req && regs.ack && !regs.we && regs.addr == 12'h000;

  always_ff @(posedge clk_i) begin
    first_q  <= 1'b0;
    run_q    <= rst_ni;
    req_q    <= regs.req;
    ack_q    <= regs.ack;
    cmd_q    <= {regs.we, regs.addr, regs.wdata, regs.wstrb};
    rdy_q    <= rng_ready;
    chal_q   <= cmd_ack && regs.wdata[0];
    relock_q <= relock_acc && rst_ni;
    reqd_q   <= required_i;
    lvl_q    <= sh_lvl;
  end

  // Response registers: byte strobes honoured, cleared at the accept.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sh_resp <= '0;
    end else if (start) begin
      sh_resp <= '0;
    end else if (wr_ack && (regs.addr == 12'h010 || regs.addr == 12'h014)) begin
      for (int b = 0; b < 4; b++) begin
        if (regs.wstrb[b]) begin
          if (regs.addr == 12'h010) sh_resp[8*b+:8] <= regs.wdata[8*b+:8];
          else sh_resp[32+8*b+:8] <= regs.wdata[8*b+:8];
        end
      end
    end
  end

  // Computation in progress and its outcome.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || relock_acc) begin
      pend_q   <= 1'b0;
      pend_cnt <= '0;
    end else if (start) begin
      pend_q    <= 1'b1;
      pend_cnt  <= 5'd1;
      pend_lvl  <= regs.wdata[5:4];
      pend_resp <= sh_resp;
    end else if (pend_q) begin
      pend_q   <= (pend_cnt != 5'd18);
      pend_cnt <= pend_cnt + 5'd1;
    end
    if (done) match_q <= (tag == pend_resp);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || relock_acc) sh_lvl <= LOCKED;
    else if (pend_q && pend_cnt == 5'd18 && match_q) sh_lvl <= pend_lvl;
  end

  // Values taken and the fresh nonce.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_v  <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      // A value handed over in the cycle of a relock is discarded and does not count as the
      // last value taken (the unit's reading; the page does not say: doc/known_issues.rst).
      if (take && !relock_acc) begin
        last_v    <= 1'b1;
        last_take <= rng_data_i;
      end
      if (relock_acc || start || (chal_cmd && !rng_ready)) fresh_q <= 1'b0;
      else if (take && !(last_v && rng_data_i == last_take)) begin
        fresh_q   <= 1'b1;
        fresh_val <= rng_data_i;
      end
    end
  end

  // ---- environment -----------------------------------------------------------------------
  always_comb begin
    if (first_q) assume (!rst_ni);
  end
  // Host: a request held with a stable command until ack, low in the cycle after ack.
  assume property (@(posedge clk_i) first_q || !run_q || !(req_q && !ack_q) ||
                   (regs.req && {regs.we, regs.addr, regs.wdata, regs.wstrb} == cmd_q));
  assume property (@(posedge clk_i) first_q || !(req_q && ack_q) || !regs.req);
  // The frame answers one cycle after req (doc/auth.rst, Registers).
  assume property (@(posedge clk_i) first_q || !run_q || !rst_ni || !(req_q && !ack_q) || regs.ack);
  assume property (@(posedge clk_i) first_q || regs.req || !regs.ack);

  // ---- properties ------------------------------------------------------------------------
  // One group per proof task (auth_lock.sby): P_LEVEL, P_ACCEPT, P_NONCE, P_RNG.
`ifdef P_LEVEL
  // dap_level_o is a register of the effective level: locked in the cycle after a reset,
  // else the effective level of the cycle before.
  ap_level :
  assert property (@(posedge clk_i) first_q || !rst_ni ||
                             dap_level == (!run_q ? LOCKED : (reqd_q ? lvl_q : INV)));
  // The frame registers the read data in the request cycle and answers in the next one.
  ap_status_level :
  assert property (@(posedge clk_i) first_q || !rst_ni || !run_q || !st_rd ||
                                    regs.rdata[1:0] == lvl_q);
  // Proof aids (also proved): the unit's level, response and computation registers equal the
  // reference's, so that PDR need not find these 64-bit equalities itself.
  lm_level :
  assert property (@(posedge clk_i) first_q || !rst_ni || !run_q || u_dut.level_q == sh_lvl);
  // (the unit's response registers take a write in its acknowledge cycle, the reference's
  // in the cycle after)
  lm_resp :
  assert property (@(posedge clk_i) first_q || !rst_ni || !run_q ||
                            (wr_ack && (regs.addr == 12'h010 || regs.addr == 12'h014)) ||
                            u_dut.resp == sh_resp);
  // (the response under check is cleared after the compare, in A+18)
  lm_pend :
  assert property (@(posedge clk_i) first_q || !rst_ni || !run_q || !pend_q ||
                            ((pend_cnt == 5'd18 || u_dut.resp_q == pend_resp) &&
                             u_dut.req_level_q == pend_lvl));
  lm_mism :
  assert property (@(posedge clk_i) first_q || !rst_ni || !run_q || !pend_q ||
                            pend_cnt != 5'd18 || u_dut.mism_q == !match_q);
  ap_policy :
  assert property (@(posedge clk_i) first_q || !rst_ni || dap_policy_ro == required_i);
`endif
`ifdef P_ACCEPT
  ap_start_cmd :
  assert property (@(posedge clk_i) first_q || !rst_ni || !start || submit_cmd);
  ap_start_idle :
  assert property (@(posedge clk_i) first_q || !rst_ni || !start || !pend_q);
`endif
`ifdef P_NONCE
  // Proof aids (also proved): the unit's nonce and last-value registers equal the
  // reference's.
  lm_prev :
  assert property (@(posedge clk_i) first_q || !rst_ni || !run_q ||
                            (u_dut.prev_vld_q == last_v && (!last_v || u_dut.prev_q == last_take)));
  lm_nonce :
  assert property (@(posedge clk_i) first_q || !rst_ni || !run_q || !fresh_q ||
                             u_dut.nonce_q == fresh_val);
  ap_start_fresh :
  assert property (@(posedge clk_i) first_q || !rst_ni || !start || (fresh_q && m0 == fresh_val));
`endif
`ifdef P_ACCEPT
  ap_start_msg :
  assert property (@(posedge clk_i) first_q || !rst_ni || !start ||
                                 (m1 == {8'h0D, 22'h0, regs.wdata[5:4], DEVID} &&
                                  key_in == auth_key_i));
`endif
`ifdef P_RNG
  ap_rng_rise :
  assert property (@(posedge clk_i) first_q || !rst_ni || !run_q || rdy_q || !rng_ready || chal_q);
  ap_rng_relock :
  assert property (@(posedge clk_i) first_q || !rst_ni || !relock_q || !rng_ready);

`endif

  // ---- covers ----------------------------------------------------------------------------
  cp_inv :
  cover property (@(posedge clk_i) rst_ni && required_i && dap_level == INV);
  cp_noninv :
  cover property (@(posedge clk_i) rst_ni && required_i && dap_level == 2'd1);
  cp_fail :
  cover property (@(posedge clk_i) rst_ni && pend_q && pend_cnt == 5'd18 && !match_q);
  cp_relock_busy :
  cover property (@(posedge clk_i) rst_ni && pend_q && relock_acc);
  cp_repeat :
  cover property (@(posedge clk_i) rst_ni && take && last_v && rng_data_i == last_take);
endmodule
