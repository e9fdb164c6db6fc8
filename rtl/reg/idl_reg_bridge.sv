// idl_reg_bridge: register-bus bridge from the system domain into another clock domain,
// built on idl_cdc_req_ack (request {we, addr, wdata, wstrb}, response {err, rdata}).
// Function: an access from up is accepted when idle, then issued as soon as the crossing is
//   free (src_busy_o low: the previous four-phase cycle has closed). In the destination
//   domain it drives down until down.ack, whose rdata and err go straight back into the
//   crossing. A system-cycle timer started at acceptance bounds the wait: with no response
//   after timeout_i cycles the access ends with err and a one-cycle timeout_o pulse, and the
//   crossing is marked stale. While a stale crossing is still busy, every new access fails
//   with err one cycle after its request (no timeout_o); its late response is discarded.
//   When the crossing closes, accesses work again. up never waits more than timeout_i + 1
//   cycles, whatever the destination clock does.
// Cancel: the stale level also crosses (idl_sync_2ff) into the destination; a request that
//   arrives there with it set is answered err without touching down, so an access that timed
//   out while the destination clock was stopped or held in reset never takes effect.
// Latency: 2-3 destination cycles to down.req, the frame's own latency, 3-4 system cycles
//   back to src_rsp_o, 1 more to up.ack (about 10 cycles for equal clocks).
// Handshakes: idl_reg_if device (up, system clock) and host (down, destination clock).
// Hazard: a destination that saw the request before the cancel (it answers later than
//   timeout_i, or its clock stopped while it handled the access) still carries it out.
module idl_reg_bridge
  import idl_pkg::*;
#(
  localparam int unsigned TIMER_W = REG_TMO_W  // width of timeout_i (BRIDGE_TIMEOUT)
) (
  // system domain
  input  logic               clk_i,       // system clock
  input  logic               rst_ni,      // system synchronous reset, active low
  idl_reg_if.dev             up,          // from the fabric (AW = FRAME_OFS_W)
  input  logic [TIMER_W-1:0] timeout_i,   // system cycles an access may wait
  output logic               timeout_o,   // pulse: an access timed out
  // destination domain
  input  logic               dst_clk_i,   // destination clock
  input  logic               dst_rst_ni,  // destination synchronous reset, active low
  idl_reg_if.host            down         // to the frame (AW = FRAME_OFS_W)
);

  localparam int unsigned REQ_W = 1 + FRAME_OFS_W + REG_DATA_W + REG_STRB_W;  // {we, addr, ...}
  localparam int unsigned RSP_W = 1 + REG_DATA_W;  // {err, rdata}
  localparam int unsigned RSP_ERR = RSP_W - 1;  // err bit of the response payload

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,  // no access open
    ST_PEND = 2'd1,  // accepted, waiting for the crossing to close its previous cycle
    ST_WAIT = 2'd2   // issued, waiting for the response
  } state_e;

  state_e               state_q;
  state_e               state_d;
  logic                 start;      // first cycle of an access from up
  logic                 reject;     // fail at once: a stale crossing is still busy
  logic                 issue;      // hand the access to the crossing this cycle
  logic                 expire;     // the timer has run out and no response is here
  logic                 complete;   // the response arrives for the open access
  logic [TIMER_W-1:0]   timer_q;    // system cycles left, loaded at start
  logic [TIMER_W-1:0]   timer_d;
  logic [TIMER_W-1:0]   timer_load;
  logic                 stale_q;    // the crossing holds an access that timed out
  logic                 stale_d;
  logic                 ack_q;
  logic                 ack_d;
  logic                 err_q;      // response registers (datapath, enabled by ack_d)
  logic                 err_d;
  logic [REG_DATA_W-1:0] rdata_q;
  logic [REG_DATA_W-1:0] rdata_d;
  logic                 tmo_q;
  logic                 tmo_d;
  // crossing
  logic                 src_busy;
  logic                 src_rsp;
  logic [RSP_W-1:0]     src_rsp_data;
  logic [REQ_W-1:0]     src_req_data;
  logic                 dst_req;
  logic [REQ_W-1:0]     dst_req_data;
  logic                 dst_cancel;   // stale level seen in the destination domain
  logic                 dst_drop;     // answer a cancelled request without access
  logic                 dst_rsp;
  logic [RSP_W-1:0]     dst_rsp_data;
  logic                 down_req_q;
  logic                 down_req_d;

  if (up.AW != FRAME_OFS_W || down.AW != FRAME_OFS_W) begin : g_check_aw
    $error("idl_reg_bridge: up and down must be idl_reg_if with AW = FRAME_OFS_W");
  end

  // ---- system domain: accept, issue, time out ---------------------------------------------
  assign start    = (state_q == ST_IDLE) & up.req & ~ack_q;
  assign reject   = start & stale_q & src_busy;
  // A pending access whose timer has run out is not issued: it fails without side effect.
  // No issue while stale_q is still set, so the destination sees the cancel level fall at
  // least one system cycle before the next request level rises.
  assign issue    = ((start & ~reject) | ((state_q == ST_PEND) & (timer_q != '0))) &
                    ~src_busy & ~stale_q;
  assign complete = (state_q == ST_WAIT) & src_rsp;
  assign expire   = (state_q != ST_IDLE) & ~complete & (timer_q == '0);

  // The timer counts the cycles after acceptance: the access may wait timeout_i cycles.
  assign timer_load = (timeout_i == '0) ? '0 : timeout_i - TIMER_W'(1);

  always_comb begin
    timer_d = timer_q;
    if (start) begin
      timer_d = timer_load;
    end else if (state_q != ST_IDLE && timer_q != '0) begin
      timer_d = timer_q - TIMER_W'(1);
    end
  end

  always_comb begin
    state_d = state_q;
    if (expire || complete) begin
      state_d = ST_IDLE;
    end else if (issue) begin
      state_d = ST_WAIT;
    end else if (start && !reject) begin
      state_d = ST_PEND;
    end
  end

  // A response while no access waits for it belongs to a timed-out access: discarded.
  always_comb begin
    stale_d = stale_q;
    if (expire) begin
      stale_d = 1'b1;
    end else if (!src_busy) begin
      stale_d = 1'b0;
    end
  end

  assign ack_d   = reject | expire | complete;
  assign err_d   = reject | expire | src_rsp_data[RSP_ERR];
  assign rdata_d = complete ? src_rsp_data[REG_DATA_W-1:0] : '0;
  assign tmo_d   = expire;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      stale_q <= 1'b0;
      ack_q   <= 1'b0;
      tmo_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      stale_q <= stale_d;
      ack_q   <= ack_d;
      tmo_q   <= tmo_d;
    end
  end

  // The timer decides the time-out, so it is control state: reset, enabled while in use.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (start || state_q != ST_IDLE) begin
      timer_q <= timer_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ack_d) begin
      err_q   <= err_d;
      rdata_q <= rdata_d;
    end
  end

  assign up.ack    = ack_q;
  assign up.err    = err_q;
  assign up.rdata  = rdata_q;
  assign timeout_o = tmo_q;

  // up holds its command until up.ack, so it is stable when the crossing captures it.
  assign src_req_data = {up.we, up.addr, up.wdata, up.wstrb};

  // ---- crossing ---------------------------------------------------------------------------
  idl_cdc_req_ack #(
    .REQ_W(REQ_W),
    .RSP_W(RSP_W)
  ) u_cdc (
    .src_clk_i     (clk_i),
    .src_rst_ni    (rst_ni),
    .src_req_i     (issue),
    .src_req_data_i(src_req_data),
    .src_busy_o    (src_busy),
    .src_rsp_o     (src_rsp),
    .src_rsp_data_o(src_rsp_data),
    .dst_clk_i     (dst_clk_i),
    .dst_rst_ni    (dst_rst_ni),
    .dst_req_o     (dst_req),
    .dst_req_data_o(dst_req_data),
    .dst_rsp_i     (dst_rsp),
    .dst_rsp_data_i(dst_rsp_data)
  );

  idl_sync_2ff #(
    .W(1)
  ) u_sync_cancel (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_ni),
    .d_i   (stale_q),
    .q_o   (dst_cancel)
  );

  // ---- destination domain -----------------------------------------------------------------
  // dst_req_data_o is stable from dst_req_o until the four-phase cycle closes, so down's
  // command is taken from it directly; down.req drops in the cycle after down.ack.
  // The request level is raised before stale_q, and both pass two flops, so after a stopped
  // or reset destination restarts it sees the cancel no later than the request.
  assign dst_drop     = dst_req & dst_cancel;
  assign dst_rsp      = down.ack | dst_drop;
  assign dst_rsp_data = dst_drop ? {1'b1, REG_DATA_W'(0)} : {down.err, down.rdata};

  always_comb begin
    down_req_d = down_req_q;
    if (down_req_q && down.ack) begin
      down_req_d = 1'b0;
    end else if (dst_req && !dst_cancel) begin
      down_req_d = 1'b1;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      down_req_q <= 1'b0;
    end else begin
      down_req_q <= down_req_d;
    end
  end

  assign down.req = down_req_q;
  assign {down.we, down.addr, down.wdata, down.wstrb} = dst_req_data;

endmodule
