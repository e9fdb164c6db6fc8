// idl_reg_fabric_chk: bound checker of idl_reg_fabric.
// Frame side: at most one frame request (one-hot), only to a present frame, the frame of the
//   host's address, with the host's command; held with a stable command until that frame's
//   ack, low in the cycle after it; a frame acks only while it is requested. Host side: an
//   access to an absent frame is answered with err one cycle after req rises and requests
//   no frame; a frame's ack is returned one cycle later with that frame's rdata and err;
//   ack only while req, one cycle wide.
module idl_reg_fabric_chk
  import idl_pkg::*;
#(
  parameter logic [(1<<FRAME_IDX_W)-1:0] FRAME_PRESENT = 32'h000F_000F,  // as the fabric's
  localparam int unsigned NF = 1 << FRAME_IDX_W  // frames
) (
  input logic                          clk_i,        // system clock
  input logic                          rst_ni,       // system reset
  input logic                          bus_req,      // host side
  input logic                          bus_we,
  input logic [APB_ADDR_W-1:0]         bus_addr,
  input logic [REG_DATA_W-1:0]         bus_wdata,
  input logic [REG_STRB_W-1:0]         bus_wstrb,
  input logic                          bus_ack,
  input logic [REG_DATA_W-1:0]         bus_rdata,
  input logic                          bus_err,
  input logic [NF-1:0]                 frm_req_o,    // frame side
  input logic                          frm_we_o,
  input logic [FRAME_OFS_W-1:0]        frm_addr_o,
  input logic [REG_DATA_W-1:0]         frm_wdata_o,
  input logic [REG_STRB_W-1:0]         frm_wstrb_o,
  input logic [NF-1:0]                 frm_ack_i,
  input logic [NF-1:0][REG_DATA_W-1:0] frm_rdata_i,
  input logic [NF-1:0]                 frm_err_i
);

  localparam int unsigned CMD_W = 1 + FRAME_OFS_W + REG_DATA_W + REG_STRB_W;

  logic [FRAME_IDX_W-1:0] frame;      // frame addressed by the host
  logic                   frm_hit;    // the requested frame acks
  logic [REG_DATA_W-1:0]  hit_rdata;  // rdata of the requested frame
  logic                   hit_err;    // err of the requested frame
  logic [CMD_W-1:0]       frm_cmd;    // {we, offset, wdata, wstrb} towards the frames
  logic [CMD_W-1:0]       host_cmd;   // the same fields of the host access

  assign frame    = bus_addr[APB_ADDR_W-1:FRAME_OFS_W];
  assign frm_hit  = |(frm_req_o & frm_ack_i);
  assign frm_cmd  = {frm_we_o, frm_addr_o, frm_wdata_o, frm_wstrb_o};
  assign host_cmd = {bus_we, bus_addr[FRAME_OFS_W-1:0], bus_wdata, bus_wstrb};

  always_comb begin
    hit_rdata = '0;
    hit_err   = 1'b0;
    for (int unsigned f = 0; f < NF; f++) begin
      if (frm_req_o[f]) begin
        hit_rdata = frm_rdata_i[f];
        hit_err   = frm_err_i[f];
      end
    end
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_req_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(frm_req_o))
    else $error("idl_reg_fabric_chk: more than one frame requested");

  a_req_present: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (frm_req_o & ~FRAME_PRESENT) == '0)
    else $error("idl_reg_fabric_chk: absent frame requested");

  a_req_decode: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|frm_req_o) |-> (bus_req && frm_req_o[frame] && frm_cmd == host_cmd))
    else $error("idl_reg_fabric_chk: frame request does not match the host access");

  a_req_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((|frm_req_o) && !frm_hit) |=> ($stable(frm_req_o) && $stable(frm_cmd)))
    else $error("idl_reg_fabric_chk: frame request or command changed before ack");

  a_req_drop: assert property (@(posedge clk_i) disable iff (!rst_ni)
    frm_hit |=> (frm_req_o == '0))
    else $error("idl_reg_fabric_chk: frame request high in the cycle after ack");

  a_frm_ack_with_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (frm_ack_i & ~frm_req_o) == '0)
    else $error("idl_reg_fabric_chk: a frame acked without its request");

  a_absent_err: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ($rose(bus_req) && !FRAME_PRESENT[frame]) |=> (bus_ack && bus_err && frm_req_o == '0))
    else $error("idl_reg_fabric_chk: absent frame not answered with err in one cycle");

  a_present_request: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ($rose(bus_req) && FRAME_PRESENT[frame]) |=> frm_req_o[$past(frame)])
    else $error("idl_reg_fabric_chk: present frame not requested one cycle after req");

  a_response: assert property (@(posedge clk_i) disable iff (!rst_ni)
    frm_hit |=> (bus_ack && bus_rdata == $past(hit_rdata) && bus_err == $past(hit_err)))
    else $error("idl_reg_fabric_chk: frame response not returned one cycle after its ack");

  a_ack_with_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus_ack |-> bus_req)
    else $error("idl_reg_fabric_chk: ack without req");

  a_ack_single: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus_ack |=> !bus_ack)
    else $error("idl_reg_fabric_chk: ack two cycles wide");

  a_host_req_drop: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus_ack |=> !bus_req)
    else $error("idl_reg_fabric_chk: host req high in the cycle after ack");
  // verilog_format: on

endmodule
