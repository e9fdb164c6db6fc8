// idl_reg_fabric: frame decoder of the register space (system clock domain).
// Function: PADDR[16:12] selects one of 32 frames of 4 KiB. The first cycle of bus.req
//   registers the one-hot frame select and the command (we, offset, wdata, wstrb), so the
//   path from the APB address to a frame request is one decode stage between registers.
//   frm_req_o is then held, one-hot, until that frame's frm_ack_i; the frame's rdata and err
//   are registered and returned on bus.ack in the next cycle. A frame whose FRAME_PRESENT bit
//   is clear is never requested: the fabric answers err itself one cycle after bus.req.
// Latency: present frame: frm_req_o 1 cycle after bus.req rises, bus.ack 1 cycle after
//   frm_ack_i (3 cycles in all for a frame that acks 1 cycle after its request). Absent
//   frame: bus.ack 1 cycle after bus.req rises, with err.
// Handshakes: idl_reg_if device upstream; per frame the same protocol, flat (frm_req_o one
//   bit per frame, held until frm_ack_i; frm_req_o is low in the cycle after the ack). An
//   ack from a frame that is not requested is ignored. The fabric has no time-out of its
//   own: system-domain frames always answer, bridged frames answer through idl_reg_bridge.
module idl_reg_fabric
  import idl_pkg::*;
#(
  // bit f set: frame f exists
  parameter  logic [(1<<idl_pkg::FRAME_IDX_W)-1:0] FRAME_PRESENT = 32'h000F_000F,
  localparam int unsigned                          NUM_FRAMES    = 1 << idl_pkg::FRAME_IDX_W
) (
  // clock and reset (system domain)
  input  logic                                 clk_i,        // system clock
  input  logic                                 rst_ni,       // synchronous reset, low
  // register bus from the arbiter
  idl_reg_if.dev                               bus,          // AW = APB_ADDR_W
  // frame request, one-hot, held until the frame's ack
  output logic [NUM_FRAMES-1:0]                frm_req_o,    // request per frame
  output logic                                 frm_we_o,     // write access
  output logic [FRAME_OFS_W-1:0]               frm_addr_o,   // byte offset in the frame
  output logic [REG_DATA_W-1:0]                frm_wdata_o,  // write data
  output logic [REG_STRB_W-1:0]                frm_wstrb_o,  // write byte strobes
  // frame response
  input  logic [NUM_FRAMES-1:0]                frm_ack_i,    // one-cycle ack per frame
  input  logic [NUM_FRAMES-1:0][REG_DATA_W-1:0] frm_rdata_i, // read data per frame
  input  logic [NUM_FRAMES-1:0]                frm_err_i     // error per frame
);

  logic                         start;     // first cycle of a new access
  logic [FRAME_IDX_W-1:0]       frame;     // frame index of the access
  logic                         present;   // the addressed frame exists
  logic [NUM_FRAMES-1:0]        sel_d;     // one-hot decode of frame
  logic [NUM_FRAMES-1:0]        sel_q;     // registered one-hot frame select
  logic                         issue;     // start an access to a present frame
  logic                         hit;       // the selected frame acks this cycle
  logic                         busy_q;    // frame request open
  logic                         busy_d;
  logic                         ack_q;     // response to the host
  logic                         ack_d;
  logic [REG_DATA_W-1:0]        rdata_q;   // response data (datapath, enabled)
  logic [REG_DATA_W-1:0]        rdata_d;
  logic                         err_q;
  logic                         err_d;
  logic                         we_q;      // command registers (datapath, enabled)
  logic [FRAME_OFS_W-1:0]       addr_q;
  logic [REG_DATA_W-1:0]        wdata_q;
  logic [REG_STRB_W-1:0]        wstrb_q;

  if (bus.AW != APB_ADDR_W) begin : g_param_check_aw
    $error("idl_reg_fabric: bus must be an idl_reg_if with AW = APB_ADDR_W");
  end
  if (!FRAME_PRESENT[FRAME_ID]) begin : g_param_check_frame0
    $error("idl_reg_fabric: frame 0 (ID and discovery) must be present");
  end

  // ---- decode -----------------------------------------------------------------------------
  // bus.req stays high in the cycle of bus.ack (the host drops it one cycle later): an access
  // starts only when neither a frame request nor a response is open.
  assign start   = bus.req & ~busy_q & ~ack_q;
  assign frame   = bus.addr[APB_ADDR_W-1:FRAME_OFS_W];
  assign present = FRAME_PRESENT[frame];
  assign issue   = start & present;

  always_comb begin
    sel_d        = '0;
    sel_d[frame] = 1'b1;
  end

  // ---- request ----------------------------------------------------------------------------
  assign hit = busy_q & |(frm_ack_i & sel_q);

  always_comb begin
    busy_d = busy_q;
    if (hit) begin
      busy_d = 1'b0;
    end else if (issue) begin
      busy_d = 1'b1;
    end
  end

  // The frame select steers the request and the response: control state, reset.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sel_q <= '0;
    end else if (issue) begin
      sel_q <= sel_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      we_q    <= bus.we;
      addr_q  <= bus.addr[FRAME_OFS_W-1:0];
      wdata_q <= bus.wdata;
      wstrb_q <= bus.wstrb;
    end
  end

  assign frm_req_o   = busy_q ? sel_q : '0;
  assign frm_we_o    = we_q;
  assign frm_addr_o  = addr_q;
  assign frm_wdata_o = wdata_q;
  assign frm_wstrb_o = wstrb_q;

  // ---- response ---------------------------------------------------------------------------
  // AND-OR multiplexer on the one-hot select: a frame that is not selected contributes zero.
  always_comb begin
    rdata_d = '0;
    err_d   = start & ~present;
    for (int unsigned f = 0; f < NUM_FRAMES; f++) begin
      rdata_d = rdata_d | (frm_rdata_i[f] & {REG_DATA_W{sel_q[f] & hit}});
      err_d   = err_d | (frm_err_i[f] & sel_q[f] & hit);
    end
  end

  assign ack_d = hit | (start & ~present);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      ack_q  <= 1'b0;
    end else begin
      busy_q <= busy_d;
      ack_q  <= ack_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ack_d) begin
      rdata_q <= rdata_d;
      err_q   <= err_d;
    end
  end

  assign bus.ack   = ack_q;
  assign bus.rdata = rdata_q;
  assign bus.err   = err_q;

endmodule
