// idl_reg_bridge_chk: bound checker of idl_reg_bridge.
// System side: ack only while req, one cycle wide, req low after it; no access waits longer
//   than timeout_i + 1 cycles (timeout_i captured when req rises, 0 counting as 1); an
//   access is handed to the crossing only while it is free; timeout_o only with an err ack;
//   an access to a stale busy crossing fails the next cycle without timeout_o; an ack
//   without err carries a response of the crossing. Destination side: down keeps the
//   idl_reg_if host rules; a request that arrives with the cancel level set never raises
//   down.req.
module idl_reg_bridge_chk
  import idl_pkg::*;
(
  input logic                   clk_i,        // system clock
  input logic                   rst_ni,       // system reset
  input logic                   up_req,       // from the fabric
  input logic                   up_ack,
  input logic                   up_err,
  input logic [15:0]            timeout_i,
  input logic                   timeout_o,
  input logic                   issue,        // internal: hand over to the crossing
  input logic                   reject,       // internal: fail at once
  input logic                   complete,     // internal: response for the open access
  input logic                   src_busy,     // internal: crossing busy
  input logic                   dst_clk_i,    // destination clock
  input logic                   dst_rst_ni,   // destination reset
  input logic                   dst_req,      // internal: request delivered by the crossing
  input logic                   dst_cancel,   // internal: stale level in the destination
  input logic                   down_req,     // to the frame
  input logic                   down_we,
  input logic [FRAME_OFS_W-1:0] down_addr,
  input logic [REG_DATA_W-1:0]  down_wdata,
  input logic [REG_STRB_W-1:0]  down_wstrb,
  input logic                   down_ack
);

  localparam int unsigned CMD_W = 1 + FRAME_OFS_W + REG_DATA_W + REG_STRB_W;

  logic [16:0]      wait_q;     // cycles since up_req rose
  logic [16:0]      limit_q;    // longest allowed wait of the open access
  logic             up_req_q;   // up_req in the previous cycle
  logic [16:0]      limit_now;  // limit, from timeout_i in the first cycle of an access
  logic [CMD_W-1:0] down_cmd;   // {we, addr, wdata, wstrb} towards the frame
  logic             stale_q;    // a time-out was reported and the crossing has not closed

  assign down_cmd  = {down_we, down_addr, down_wdata, down_wstrb};
  assign limit_now = (up_req && !up_req_q) ?
                     ((timeout_i == '0) ? 17'd2 : 17'(timeout_i) + 17'd1) : limit_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q   <= '0;
      limit_q  <= '0;
      up_req_q <= 1'b0;
      stale_q  <= 1'b0;
    end else begin
      stale_q  <= (stale_q || timeout_o) && src_busy;
      up_req_q <= up_req;
      limit_q  <= limit_now;
      wait_q   <= (up_req && !up_ack) ? wait_q + 17'd1 : '0;
    end
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  // ---- system side ------------------------------------------------------------------------
  a_up_bounded: assert property (@(posedge clk_i) disable iff (!rst_ni)
    up_req |-> (wait_q <= limit_now))
    else $error("idl_reg_bridge_chk: access waited longer than timeout_i + 1 cycles");

  a_up_ack_with_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    up_ack |-> up_req)
    else $error("idl_reg_bridge_chk: ack without req");

  a_up_ack_single: assert property (@(posedge clk_i) disable iff (!rst_ni)
    up_ack |=> !up_ack)
    else $error("idl_reg_bridge_chk: ack two cycles wide");

  a_up_req_drop: assert property (@(posedge clk_i) disable iff (!rst_ni)
    up_ack |=> !up_req)
    else $error("idl_reg_bridge_chk: fabric req high in the cycle after ack");

  a_issue_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> !src_busy)
    else $error("idl_reg_bridge_chk: access issued while the crossing is busy");

  a_timeout_err: assert property (@(posedge clk_i) disable iff (!rst_ni)
    timeout_o |-> (up_ack && up_err))
    else $error("idl_reg_bridge_chk: timeout_o without an err ack");

  a_reject_fast: assert property (@(posedge clk_i) disable iff (!rst_ni)
    reject |=> (up_ack && up_err && !timeout_o))
    else $error("idl_reg_bridge_chk: access to a stale crossing not failed at once");

  a_stale_fails_fast: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ($rose(up_req) && stale_q && src_busy) |=> (up_ack && up_err && !timeout_o))
    else $error("idl_reg_bridge_chk: access after a time-out, crossing busy, not failed at once");

  a_ok_has_rsp: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (up_ack && !up_err) |-> $past(complete))
    else $error("idl_reg_bridge_chk: ack without err but no response");

  // ---- destination side -------------------------------------------------------------------
  a_down_held: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    (down_req && !down_ack) |=> (down_req && $stable(down_cmd)))
    else $error("idl_reg_bridge_chk: down req or command changed before ack");

  a_down_drop: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    (down_req && down_ack) |=> !down_req)
    else $error("idl_reg_bridge_chk: down req high in the cycle after ack");

  a_cancel_no_access: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    (dst_req && dst_cancel) |=> !down_req)
    else $error("idl_reg_bridge_chk: cancelled request reached the frame");

  a_down_ack_with_req: assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    down_ack |-> down_req)
    else $error("idl_reg_bridge_chk: frame ack without req");
  // verilog_format: on

endmodule
