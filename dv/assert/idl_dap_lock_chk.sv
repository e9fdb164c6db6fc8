// idl_dap_lock_chk: bound checker of the authentication check of idl_dap, through
// bind_auth.sv (doc/auth.rst, Authentication required).
// Checks: a debug-access operation raises the register bus request only if the table of
//   doc/auth.rst allows its frame, offset and direction at the level the port saw when the
//   command arrived (locked: frames 0 and 11; non-invasive: no write to frame 6; policy
//   writes of frame 11 never while they are read-only to the port); an operation answered
//   locked is one that the table refuses.
module idl_dap_lock_chk
  import idl_pkg::*;
  import idl_auth_pkg::*;
(
  input logic                  sys_clk_i,        // system clock
  input logic                  sys_rst_ni,       // system reset
  input auth_level_e           dap_level_i,      // effective level
  input logic                  dap_policy_ro_i,  // policy writes refused
  input logic                  dst_req,          // command arrives
  input logic                  locked_q,         // locked answer
  input logic                  bus_req,          // register bus request
  input logic                  bus_we,           // command
  input logic [APB_ADDR_W-1:0] bus_addr
);

  // The table of doc/auth.rst, written from the page.
  function automatic logic allowed(input logic [APB_ADDR_W-1:0] a, input logic we,
                                   input auth_level_e lvl, input logic pol_ro);
    int unsigned frame;
    int unsigned ofs;
    logic        policy;
    frame  = int'(a[APB_ADDR_W-1:FRAME_OFS_W]);
    ofs    = int'(a[FRAME_OFS_W-1:0]);
    policy = pol_ro && we && (frame == FRAME_AUTH) && (ofs >= 'h40) && (ofs <= 'h7C);
    if (policy) return 1'b0;
    if (lvl == LVL_INV) return 1'b1;
    if (lvl == LVL_NONINV) return !(we && (frame == FRAME_CTM));
    return (frame == FRAME_ID) || (frame == FRAME_AUTH);
  endfunction

  // The command registers hold the operation from the cycle after dst_req; the level and the
  // policy flag of the dst_req cycle decide.
  auth_level_e lvl_q;
  logic        pol_q;

  always_ff @(posedge sys_clk_i) begin
    if (dst_req) begin
      lvl_q <= dap_level_i;
      pol_q <= dap_policy_ro_i;
    end
  end

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_no_access_past_lock: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    (bus_req && !$past(bus_req)) |-> allowed(bus_addr, bus_we, lvl_q, pol_q))
    else $error("idl_dap_lock_chk: access past the authentication lock");

  a_locked_refused: assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
    locked_q |-> !allowed(bus_addr, bus_we, lvl_q, pol_q))
    else $error("idl_dap_lock_chk: operation allowed by the level answered locked");
  // verilog_format: on

endmodule
