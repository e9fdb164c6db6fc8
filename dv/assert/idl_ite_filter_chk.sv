// idl_ite_filter_chk: bound checker of idl_ite_filter (reads its internal signals).
// Checks: at most NW entries per cycle; an OVERFLOW marker and a flush entry never share a
//   cycle; nothing is written from a slot while an overflow is open (other than the exit
//   cycle); an event is dropped only in an overflow, and a cycle that drops writes nothing;
//   the marker is written only with NW entries free. From the entries written, in order:
//   after a restart (enable, OVERFLOW marker, SYNC_END) no entry carries an event or a
//   privilege change before the next SYNC_START, and a flush asks for SYNC_END only if a
//   SYNC_START was written since the restart, as do the off records of a filter off point
//   (also a restart); the PRIV of an on point rides only with a SYNC_START; a trap with
//   unknown handler rides only on a flush entry with SYNC_END or a failing slot's off point. Disable: the flush requested by clearing EN waits only for an
//   open overflow or a full buffer, takes no slot while it waits, is an ITE_FLUSH flush that
//   asks for SYNC_END exactly when a SYNC_START was written since the restart (unless the
//   OVERFLOW marker ends it), and after it nothing but flush entries is written until the
//   next enable.
module idl_ite_filter_chk
  import idl_pkg::*;
  import idl_ite_pkg::*;
#(
  parameter int unsigned RETIRE_WIDTH = 2,  // slots per cycle
  parameter int unsigned NW           = 3   // writes per cycle
) (
  input logic                                clk_i,            // ungated clock
  input logic                                rst_ni,           // reset
  input logic [$clog2(NW+1)-1:0]             wr_num_o,         // entries written
  input ite_entry_t [NW-1:0]                 wr_entry_o,       // entries, packed
  input logic [NW:0]                         free_ge_i,        // bit k: k entries free
  input logic                                en_rise,          // first slots after enable
  input logic                                ovf_q,            // overflow open
  input logic                                ovf_exit,         // OVERFLOW written now
  input logic                                ovf_begin,        // overflow begins now
  input logic                                fl_write,         // flush entry written now
  input logic                                fl_with_ovf,      // OVERFLOW marker ends a flush
  input logic                                flush_dis_req_i,  // EN cleared: flush request
  input logic [RETIRE_WIDTH-1:0]             cv_valid_i,       // slots filtered this cycle
  input logic [$clog2(NW+1)-1:0]             need_num,         // entries the slots need
  input logic [$clog2(2*RETIRE_WIDTH+1)-1:0] drop_num_o        // events dropped now
);

  /* verilator lint_off CMPCONST */  // constant at NW = 3 (2-bit field), a bound at NW = 2
  a_nw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_num_o <= ($clog2(NW + 1))'(NW))
  else $error("idl_ite_filter_chk: more than NW entries in a cycle");
  /* verilator lint_on CMPCONST */

  a_ovf_flush_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ovf_exit && fl_write))
  else $error("idl_ite_filter_chk: OVERFLOW and flush entry in one cycle");

  a_quiet_in_ovf :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ovf_q && !ovf_exit) |-> (wr_num_o == '0))
  else $error("idl_ite_filter_chk: entry written during an overflow");

  a_drop_in_ovf :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (drop_num_o != '0) |-> ((ovf_q && !ovf_exit) || ovf_begin))
  else $error("idl_ite_filter_chk: event dropped outside an overflow");

  a_drop_whole_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (drop_num_o != '0) |-> (wr_num_o == '0))
  else $error("idl_ite_filter_chk: part of a dropping cycle's entries written");

  a_exit_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ovf_exit |-> free_ge_i[NW])
  else $error("idl_ite_filter_chk: OVERFLOW marker written without NW entries free");

  // Restart rules, replayed over the entries in stream order. restarted_q: no SYNC_START
  // written since reset, enable, the last OVERFLOW marker or the last SYNC_END.
  logic restarted_q;
  logic restarted_d;
  logic bad_event;   // an event or privilege change before the restarting SYNC_START
  logic bad_end;     // a SYNC_END without a SYNC_START since the restart
  logic bad_trap;    // a trap with unknown handler outside a flush entry with SYNC_END
  logic fl_rst;      // at the flush entry written now: no SYNC_START since the restart
  logic fl_end;      // that flush entry asks for SYNC_END
  logic fl_reg;      // that flush entry ends an ITE_FLUSH flush
  logic only_flush;  // every entry written now is a flush entry

  always_comb begin
    restarted_d = restarted_q || en_rise;
    bad_event   = 1'b0;
    bad_end     = 1'b0;
    bad_trap    = 1'b0;
    fl_rst      = 1'b0;
    fl_end      = 1'b0;
    fl_reg      = 1'b0;
    only_flush  = 1'b1;
    for (int unsigned j = 0; j < NW; j++) begin
      if (j < 32'(wr_num_o)) begin
        only_flush = only_flush && wr_entry_o[j].flush;
        if (wr_entry_o[j].ovf) begin
          restarted_d = 1'b1;
        end else if (wr_entry_o[j].flush) begin
          fl_rst = restarted_d;
          fl_end = wr_entry_o[j].flush_sync;
          fl_reg = wr_entry_o[j].flush_reg;
          bad_end  = bad_end || (wr_entry_o[j].flush_sync && restarted_d);
          bad_trap = bad_trap || (wr_entry_o[j].ev && !(wr_entry_o[j].ev_trap &&
                                                        wr_entry_o[j].flush_sync));
          bad_event = bad_event || (wr_entry_o[j].ev && restarted_d);
          if (wr_entry_o[j].flush_sync) begin
            restarted_d = 1'b1;
          end
        end else begin
          bad_event = bad_event || (restarted_d && (wr_entry_o[j].ev || wr_entry_o[j].priv_chg));
          // a trap with unknown handler in a slot entry only at a failing slot's off point
          bad_trap = bad_trap || (wr_entry_o[j].ev_nh && !(wr_entry_o[j].ev &&
                                                          wr_entry_o[j].ev_trap &&
                                                          wr_entry_o[j].off));
          if (wr_entry_o[j].sync) begin
            restarted_d = 1'b0;
          end
          // the off records (TRACE_OFF, SYNC_END) follow the slot's SYNC_START, if any, and
          // need one since the restart, like the SYNC_END of a flush; the PRIV of an on point
          // rides only on a SYNC_START
          bad_end   = bad_end || (wr_entry_o[j].off && restarted_d);
          bad_event = bad_event || (wr_entry_o[j].on_priv && !wr_entry_o[j].sync);
          if (wr_entry_o[j].off) begin
            restarted_d = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      restarted_q <= 1'b1;
    end else begin
      restarted_q <= restarted_d;
    end
  end

  a_no_event_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_event)
  else $error("idl_ite_filter_chk: event or privilege change before the restarting SYNC_START");

  a_end_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_end)
  else $error("idl_ite_filter_chk: SYNC_END without a SYNC_START since the restart");

  a_trap_nh_on_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_trap)
  else $error("idl_ite_filter_chk: trap of a flush entry without SYNC_END");

  // Disable. dis_open_q: the flush requested by clearing EN waits (its entry not yet
  // written); dis_after_q: it was written, or ended by the OVERFLOW marker, and EN has not
  // risen since.
  logic dis_open;     // the request is open in this cycle
  logic dis_end;      // its flush entry or the OVERFLOW marker is written now
  logic dis_open_q;
  logic dis_after_q;

  assign dis_open = dis_open_q || flush_dis_req_i;
  assign dis_end  = dis_open && (fl_write || fl_with_ovf);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dis_open_q  <= 1'b0;
      dis_after_q <= 1'b0;
    end else begin
      dis_open_q  <= dis_open && !dis_end;
      dis_after_q <= dis_end || (dis_after_q && !en_rise);
    end
  end

  a_dis_wait_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dis_open && !dis_end) |-> (ovf_q || !free_ge_i[need_num+1'b1]))
  else $error("idl_ite_filter_chk: flush of a disable waits with room and no overflow");

  a_dis_no_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dis_open_q |-> (cv_valid_i == '0))
  else $error("idl_ite_filter_chk: slot taken while the flush of a disable waits");

  a_dis_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dis_open && fl_write) |-> (fl_reg && (fl_end == !fl_rst)))
  else $error("idl_ite_filter_chk: flush of a disable without ITE_FLUSH flag or SYNC_END rule");

  a_dis_nothing_after :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dis_after_q && !en_rise) |-> only_flush)
  else $error("idl_ite_filter_chk: slot or OVERFLOW entry after the flush of a disable");

endmodule
