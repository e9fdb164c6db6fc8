// idl_auth_lock_chk: bound checker of idl_auth (bind_auth_lock.sv), the concurrent twins of
// the properties proved in dv/formal/auth_lock (doc/formal.rst), with the same reference
// written from doc/auth.rst: a level that is locked at reset and at an accepted RELOCK (an
// AUTH_CMD write of RELOCK alone) and takes the requested level at A+18 of a computation
// whose tag equals the response registers as written before the accept A (byte strobes
// honoured), unless a RELOCK or a reset came between. The accept is the start of the SipHash
// unit; in simulation its tag is the real SipHash-2-4 (in the proof a free value).
// Checks: dap_level_o is the registered effective level of that reference (locked in the
//   cycle after reset); AUTH_STATUS.LEVEL reads the reference of the request cycle;
//   dap_policy_ro_o = required_i; a start only in the acknowledge of SUBMIT alone with LEVEL 1
//   or 2, never during a computation, only with a fresh nonce (taken after the last start,
//   relock, reset or challenge, differing from the value taken before it) handed over as m0,
//   m1 = 0x0D << 56 | level << 32 | DEVICE_ID and the key of auth_key_i; rng_ready_o rises
//   only after an AUTH_CMD write with CHALLENGE, and is low after an accepted RELOCK.
module idl_auth_lock_chk
  import idl_pkg::*;
  import idl_auth_pkg::*;
#(
  parameter logic [DEVID_W-1:0] DEVICE_ID = 32'h0000_0001  // message device ID
) (
  input logic                   clk_i,          // system clock
  input logic                   rst_ni,         // system reset
  // frame 11
  input logic                   req,
  input logic                   we,
  input logic [FRAME_OFS_W-1:0] addr,
  input logic [REG_DATA_W-1:0]  wdata,
  input logic [REG_STRB_W-1:0]  wstrb,
  input logic                   ack,
  input logic [REG_DATA_W-1:0]  rdata,
  // ports
  input logic                   required_i,
  input logic [KEY_W-1:0]       auth_key_i,
  input logic                   rng_valid_i,
  input logic                   rng_ready_o,
  input logic [NONCE_W-1:0]     rng_data_i,
  input logic [1:0]             dap_level_o,
  input logic                   dap_policy_ro_o,
  // the SipHash unit's ports
  input logic                   start,
  input logic [KEY_W-1:0]       key_in,
  input logic [63:0]            m0,
  input logic [63:0]            m1,
  input logic                   done,
  input logic [TAG_W-1:0]       tag
);
  logic wr_ack;
  logic cmd_ack;
  logic relock_acc;
  logic submit_cmd;
  logic chal_cmd;
  logic take;
  logic st_rd;
  assign wr_ack     = req && ack && we;
  assign cmd_ack    = wr_ack && addr == 12'h004 && wstrb[0];
  assign relock_acc = cmd_ack && wdata[2:0] == 3'b100;
  assign submit_cmd = cmd_ack && wdata[2:0] == 3'b010 && (wdata[5:4] == 2'd1 || wdata[5:4] == 2'd2);
  assign chal_cmd   = cmd_ack && wdata[2:0] == 3'b001;
  assign take       = rng_valid_i && rng_ready_o;
  assign st_rd      = req && ack && !we && addr == 12'h000;

  logic        run_q;
  logic        reqd_q;
  logic [1:0]  lvl_q;
  logic        rdy_q;
  logic        chal_q;
  logic        relock_q;
  logic [63:0] sh_resp;
  logic [1:0]  sh_lvl;
  logic        pend_q;
  logic [4:0]  pend_cnt;
  logic [1:0]  pend_lvl;
  logic [63:0] pend_resp;
  logic        match_q;
  logic        last_v;
  logic [63:0] last_take;
  logic        fresh_q;
  logic [63:0] fresh_val;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q    <= 1'b0;
      reqd_q   <= 1'b0;
      lvl_q    <= 2'd0;
      rdy_q    <= 1'b0;
      chal_q   <= 1'b0;
      relock_q <= 1'b0;
    end else begin
      run_q    <= 1'b1;
      reqd_q   <= required_i;
      lvl_q    <= sh_lvl;
      rdy_q    <= rng_ready_o;
      chal_q   <= cmd_ack && wdata[0];
      relock_q <= relock_acc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start) begin
      sh_resp <= '0;
    end else if (wr_ack && (addr == 12'h010 || addr == 12'h014)) begin
      for (int b = 0; b < 4; b++) begin
        if (wstrb[b]) begin
          if (addr == 12'h010) sh_resp[8*b+:8] <= wdata[8*b+:8];
          else sh_resp[32+8*b+:8] <= wdata[8*b+:8];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || relock_acc) begin
      pend_q   <= 1'b0;
      pend_cnt <= '0;
    end else if (start) begin
      pend_q    <= 1'b1;
      pend_cnt  <= 5'd1;
      pend_lvl  <= wdata[5:4];
      pend_resp <= sh_resp;
    end else if (pend_q) begin
      pend_q   <= (pend_cnt != 5'd18);
      pend_cnt <= pend_cnt + 5'd1;
    end
    if (!rst_ni) match_q <= 1'b0;
    else if (done) match_q <= (tag == pend_resp);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || relock_acc) sh_lvl <= 2'd0;
    else if (pend_q && pend_cnt == 5'd18 && match_q) sh_lvl <= pend_lvl;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_v  <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      // A value handed over in the cycle of a relock does not count as the last value taken
      // (doc/known_issues.rst).
      if (take && !relock_acc) begin
        last_v    <= 1'b1;
        last_take <= rng_data_i;
      end
      if (relock_acc || start || (chal_cmd && !rng_ready_o)) fresh_q <= 1'b0;
      else if (take && !(last_v && rng_data_i == last_take)) begin
        fresh_q   <= 1'b1;
        fresh_val <= rng_data_i;
      end
    end
  end

  ap_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                             dap_level_o == (!run_q ? 2'd0 : (reqd_q ? lvl_q : 2'd2)));
  ap_status_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q && st_rd |-> rdata[1:0] == lvl_q);
  ap_policy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dap_policy_ro_o == required_i);
  ap_start_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> submit_cmd);
  ap_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !pend_q);
  ap_start_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> fresh_q && m0 == fresh_val);
  ap_start_msg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 start |-> m1 == {8'h0D, 22'h0, wdata[5:4], DEVICE_ID} &&
                                           key_in == auth_key_i);
  ap_rng_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                run_q && !rdy_q && rng_ready_o |-> chal_q);
  ap_rng_relock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) relock_q |-> !rng_ready_o);
endmodule
