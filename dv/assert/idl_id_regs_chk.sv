// idl_id_regs_chk: bound checker of idl_id_regs (frame 0).
// Protocol: ack one cycle after req rises, one cycle wide; err exactly for offsets that are
//   not frame-0 registers (the map of doc/registers.rst, listed here independently); ID and
//   VERSION read their constants. Status: each input sets its bit in the next cycle;
//   IRQ_STATUS[2] is set whenever ERR_STATUS is not zero; the interrupt outputs equal
//   status AND enable; bridge_timeout_o is BRIDGE_TIMEOUT raised to at least 16.
module idl_id_regs_chk
  import idl_pkg::*;
(
  input logic                   clk_i,          // system clock
  input logic                   rst_ni,         // system reset
  input logic                   regs_req,       // register bus
  input logic                   regs_we,
  input logic [FRAME_OFS_W-1:0] regs_addr,
  input logic                   regs_ack,
  input logic [REG_DATA_W-1:0]  regs_rdata,
  input logic                   regs_err,
  input logic                   evt_trigger_i,  // status inputs
  input logic                   evt_sink_i,
  input logic                   err_bridge_i,
  input logic                   err_msink_i,
  input logic                   err_tap_i,
  input logic                   err_dap_i,
  input logic                   err_msink_prot_i,
  input logic                   err_tslock_i,
  input logic                   irq_trigger_o,  // outputs
  input logic                   irq_sink_o,
  input logic                   irq_error_o,
  input logic [15:0]            bridge_timeout_o,
  input logic [2:0]             irq_status_q,   // internal registers
  input logic [2:0]             irq_enable_q,
  input logic [5:0]             err_status_q,
  input logic [15:0]            tmo_q
);

  logic mapped;  // regs_addr is a register of frame 0
  always_comb begin
    unique case (regs_addr)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014,
      12'h020, 12'h024, 12'h028, 12'h02C: mapped = 1'b1;
      default:                             mapped = 1'b0;
    endcase
  end

  logic [5:0] err_in;  // {timestamp lock, memory sink protocol, debug access, tap, memory
                       // sink, bridge}
  assign err_in = {err_tslock_i, err_msink_prot_i, err_dap_i, err_tap_i, err_msink_i, err_bridge_i};

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_ack_latency: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(regs_req) |=> regs_ack)
    else $error("idl_id_regs_chk: no ack one cycle after req");

  a_ack_single: assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_ack |=> !regs_ack)
    else $error("idl_id_regs_chk: ack two cycles wide");

  a_ack_with_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_ack |-> regs_req)
    else $error("idl_id_regs_chk: ack without req");

  a_err_unmapped: assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_ack |-> (regs_err == !mapped))
    else $error("idl_id_regs_chk: err does not match the register map");

  a_id_value: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (regs_ack && !regs_we && regs_addr == 12'h000) |-> (regs_rdata == ID_VALUE))
    else $error("idl_id_regs_chk: ID reads wrong");

  a_version_value: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (regs_ack && !regs_we && regs_addr == 12'h004) |-> (regs_rdata == VERSION_VALUE))
    else $error("idl_id_regs_chk: VERSION reads wrong");

  a_set_trigger: assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_trigger_i |=> irq_status_q[0])
    else $error("idl_id_regs_chk: trigger event did not set IRQ_STATUS[0]");

  a_set_sink: assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_sink_i |=> irq_status_q[1])
    else $error("idl_id_regs_chk: sink event did not set IRQ_STATUS[1]");

  a_set_errors: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (err_in != '0) |=> ((err_status_q & $past(err_in)) == $past(err_in)))
    else $error("idl_id_regs_chk: error input did not set its ERR_STATUS bit");

  a_error_summary: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (err_status_q != '0) |-> irq_status_q[2])
    else $error("idl_id_regs_chk: ERR_STATUS set but IRQ_STATUS[2] clear");

  a_irq_levels: assert property (@(posedge clk_i) disable iff (!rst_ni)
    {irq_error_o, irq_sink_o, irq_trigger_o} == (irq_status_q & irq_enable_q))
    else $error("idl_id_regs_chk: interrupt output differs from status & enable");

  a_timeout_min: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bridge_timeout_o == ((tmo_q < 16'd16) ? 16'd16 : tmo_q))
    else $error("idl_id_regs_chk: bridge_timeout_o is not BRIDGE_TIMEOUT raised to 16");
  // verilog_format: on

endmodule
