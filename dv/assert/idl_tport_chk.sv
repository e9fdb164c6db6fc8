// idl_tport_chk: bound checker of idl_tport_tx (port clock domain, doc/tport.rst).
// Checks: the FIFO is read only at a word slot that takes a data word or the flush marker,
//   or while the port discards (disabled, stopped, pattern mode); a data word, a pattern
//   word or a fill word is loaded only at a slot; a continuous-framing pattern runs its
//   words back to back; the control pins are equal on both beats and, outside the pattern
//   generator, high only in control-pin framing with a data word; pins at or above the
//   active width are 0; every output is 0 in the cycle after the port is disabled; TP_BYTES
//   grows by W/8 exactly when a data word is loaded and holds otherwise; the port stops once
//   and stays stopped until disabled.
module idl_tport_chk
  import idl_tport_pkg::*;
#(
  parameter int unsigned W        = 64,
  parameter int unsigned TP_MAX_W = 16,
  localparam int unsigned CNT_W = $clog2(W / 2),
  localparam int unsigned LW = $clog2(TP_MAX_W)  // unused: width is at most LW
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    en_i,
  input logic                    cfg_ctl_i,
  input logic                    cfg_pat_en_i,
  input logic [TP_WIDTH_W-1:0]   cfg_width_i,
  input logic                    rd_valid_i,
  input logic                    rd_ready_o,
  input logic                    rd_marker_i,
  input logic                    slot,
  input logic [1:0]              choice,      // choice_e of idl_tport_tx
  input logic                    pat_busy_q,
  input logic                    stopped_q,
  input logic [CNT_W-1:0]        cnt_q,
  input logic [1:0]              item_q,
  input logic [TP_MAX_W-1:0]     data_rise_o,
  input logic [TP_MAX_W-1:0]     data_fall_o,
  input logic                    ctl_rise_o,
  input logic                    ctl_fall_o,
  input logic                    clk_en_o,
  input logic [TP_BYTES_W-1:0]   st_bytes_o
);

  localparam logic [1:0] CH_DATA = 2'd2;  // choice_e values of idl_tport_tx
  localparam logic [1:0] CH_PAT = 2'd3;

  logic [TP_MAX_W-1:0] act;
  logic                data_pop;

  // active pins: 2**width low bits (width at most LW)
  assign act = TP_MAX_W'((33'd1 << (6'd1 << cfg_width_i)) - 33'd1);

  assign data_pop = rd_valid_i && rd_ready_o && en_i && !stopped_q && !cfg_pat_en_i;

  // verilog_format: off
  a_pop_at_slot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_pop |-> (slot && (choice == CH_DATA || rd_marker_i)))
    else $error("idl_tport_chk: FIFO read outside a slot that takes the word");

  a_slot_when_empty: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (en_i && !cfg_pat_en_i && cnt_q != '0) |-> !slot)
    else $error("idl_tport_chk: a slot while a word is being sent");

  a_pat_back_to_back: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (slot && pat_busy_q) |-> (choice == CH_PAT))
    else $error("idl_tport_chk: a pattern was interrupted");

  a_ctl_equal: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_rise_o == ctl_fall_o)
    else $error("idl_tport_chk: control pins differ between the two beats");

  a_pins_above_width: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((data_rise_o | data_fall_o) & ~act) == '0)
    else $error("idl_tport_chk: a pin at or above the active width is driven");

  a_off_when_disabled: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !en_i |=> (data_rise_o == '0 && data_fall_o == '0 && !ctl_rise_o && !clk_en_o))
    else $error("idl_tport_chk: an output is driven after the port was disabled");

  a_ctl_data_only: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (en_i && !cfg_pat_en_i && ctl_rise_o) |-> cfg_ctl_i)
    else $error("idl_tport_chk: control pin high in continuous framing");

  // TP_BYTES restarts in the first clocked cycle with EN high (it keeps its value while
  // disabled), so the count is checked from the second such cycle on.
  a_bytes: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (en_i && $past(en_i) && $past(en_i, 2)) |->
      (st_bytes_o == $past(st_bytes_o) + (($past(slot && choice == CH_DATA)) ?
                                           TP_BYTES_W'(W / 8) : '0)))
    else $error("idl_tport_chk: TP_BYTES changed without a data word");

  a_stop_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stopped_q && en_i) |=> (stopped_q || !en_i))
    else $error("idl_tport_chk: the port left the stopped state while enabled");
  // verilog_format: on

  c_data_ctl :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctl_rise_o && cfg_ctl_i);
  c_pattern :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot && choice == CH_PAT);
  c_stopped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(stopped_q));

  logic unused;
  assign unused = ^item_q;

endmodule
