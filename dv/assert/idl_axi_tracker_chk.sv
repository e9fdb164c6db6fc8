// idl_axi_tracker_chk: bound checker of idl_axi_tracker (system domain).
// Checks: the allocation, selection, free and data-burst lookup vectors of both tables are
//   one-hot or zero; each table's occupancy counter equals its number of valid entries and
//   never exceeds MAX_OUTSTANDING; at the event outputs, a done never comes without an
//   outstanding tracked start of its direction (a shadow count of the events, cleared two
//   cycles after the tables are) and the occupancy level equals that count; a done never
//   comes with an orphan of its direction; a pre-enable event never with a done or an orphan
//   of its direction; wr_done_early only with a write done; every done latency is at least
//   1; the early-burst FIFO never holds more than W_EARLY bursts; AWs waiting for data and
//   early bursts are never both present; err_o is the OR of the orphans and the early write
//   responses. Address-filter outputs: the owner vectors (stage 1 and at the outputs) are
//   one-hot or zero and name no entry past MAX_OUTSTANDING; a tracked start names exactly one
//   entry and an untracked one none; a done has exactly one owner and an orphan or a
//   pre-enable response none; the waiting-AW and ahead counts are never both nonzero.
module idl_axi_tracker_chk
  import idl_pkg::*;
  import idl_axi_tracker_pkg::*;
#(
  parameter int unsigned MAX_OUTSTANDING = 16,  // entries per table
  parameter int unsigned W_EARLY         = 4,   // early bursts held
  localparam int unsigned N              = MAX_OUTSTANDING,
  localparam int unsigned ECW            = $clog2(W_EARLY + 1)
) (
  input logic                 clk_i,             // system clock
  input logic                 rst_ni,            // reset
  input logic                 en_i,              // tracking enabled
  // read table
  input logic [N-1:0]         rd_alloc_oh,       // lowest free entry
  input logic [N-1:0]         rd_sel_d,          // compare-stage selection
  input logic [N-1:0]         rd_sel_q,          // update-stage selection
  input logic [N-1:0]         rd_free_oh,        // entry freed
  input logic [N-1:0]         rd_valid_q,        // valid entries
  input logic [TXN_OCC_W-1:0] rd_occ_q,          // occupancy counter
  // write table
  input logic [N-1:0]         wr_alloc_oh,       // lowest free entry
  input logic [N-1:0]         wr_sel_d,          // compare-stage selection
  input logic [N-1:0]         wr_sel_q,          // update-stage selection
  input logic [N-1:0]         wr_free_oh,        // entry freed
  input logic [N-1:0]         wr_wait_hit,       // entry waiting for the ending burst
  input logic [N-1:0]         wr_valid_q,        // valid entries
  input logic [TXN_OCC_W-1:0] wr_occ_q,          // occupancy counter
  input logic [ECW-1:0]       wr_ecnt_q,         // early-burst FIFO count
  input logic                 wr_early_any,      // early bursts held
  input logic [AWWAIT_W-1:0]  wr_awwait_q,       // AWs waiting for data
  // events
  input logic                 rd_start_valid,    // AR event
  input logic                 rd_start_tracked,  // tracked
  input logic                 rd_done_valid,     // read done
  input logic [TXN_LAT_W-1:0] rd_done_lat,       // its latency
  input logic                 rd_orphan,         // orphan R
  input logic                 rd_preen,          // pre-enable R
  input logic [TXN_OCC_W-1:0] rd_occ,            // read occupancy level
  input logic                 wr_start_valid,    // AW event
  input logic                 wr_start_tracked,  // tracked
  input logic                 wr_done_valid,     // write done
  input logic [TXN_LAT_W-1:0] wr_done_lat,       // its latency
  input logic                 wr_done_early,     // B before the last data beat
  input logic                 wr_orphan,         // orphan B
  input logic                 wr_preen,          // pre-enable B
  input logic [TXN_OCC_W-1:0] wr_occ,            // write occupancy level
  input logic                 err_o,             // protocol error pulse
  // address-filter outputs
  input logic [N-1:0]         rd_own_q,          // stage-1 owner of an R beat with RVALID
  input logic [N-1:0]         wr_own_q,          // stage-1 owner of a B with BVALID
  input logic [TRK_ENT_MAX-1:0] rd_start_idx,    // entry of a tracked AR
  input logic [TRK_ENT_MAX-1:0] rd_own,          // owner of the R beat
  input logic [TRK_ENT_MAX-1:0] wr_start_idx,    // entry of a tracked AW
  input logic [TRK_ENT_MAX-1:0] wr_own,          // owner of the B
  input logic [TRK_CNT_W-1:0] wr_aw_wait,        // AWs waiting for data, before the cycle
  input logic [TRK_CNT_W-1:0] wr_w_ahead         // bursts ahead of their AW, before the cycle
);

  // ---------------------------------------------------------------------------------------
  // One-hot selects and occupancy
  // ---------------------------------------------------------------------------------------
  logic rd_oh_ok;   // read vectors one-hot or zero
  logic wr_oh_ok;   // write vectors one-hot or zero
  logic rd_occ_ok;  // read occupancy counter equals the valid entries
  logic wr_occ_ok;  // write occupancy counter equals the valid entries

  assign rd_oh_ok = $onehot0(rd_alloc_oh) && $onehot0(rd_sel_d) && $onehot0(rd_sel_q) &&
    $onehot0(rd_free_oh);
  assign wr_oh_ok = $onehot0(wr_alloc_oh) && $onehot0(wr_sel_d) && $onehot0(wr_sel_q) &&
    $onehot0(wr_free_oh) && $onehot0(wr_wait_hit);
  assign rd_occ_ok = (32'(rd_occ_q) == $countones(rd_valid_q)) && (rd_occ_q <= TXN_OCC_W'(N));
  assign wr_occ_ok = (32'(wr_occ_q) == $countones(wr_valid_q)) && (wr_occ_q <= TXN_OCC_W'(N));

  a_rd_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_oh_ok)
  else $error("idl_axi_tracker_chk: read allocation or selection not one-hot");

  a_wr_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_oh_ok)
  else $error("idl_axi_tracker_chk: write allocation, selection or data lookup not one-hot");

  // a freed entry is valid
  a_rd_free_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((rd_free_oh & ~rd_valid_q) == '0))
  else $error("idl_axi_tracker_chk: read entry freed while not valid");

  a_wr_free_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((wr_free_oh & ~wr_valid_q) == '0))
  else $error("idl_axi_tracker_chk: write entry freed while not valid");

  a_rd_occ :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_occ_ok)
  else $error("idl_axi_tracker_chk: read occupancy counter wrong");

  a_wr_occ :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_occ_ok)
  else $error("idl_axi_tracker_chk: write occupancy counter wrong");

  // ---------------------------------------------------------------------------------------
  // Events: shadow count of tracked transactions outstanding at the outputs
  // ---------------------------------------------------------------------------------------
  logic                 clr_d1;  // tables cleared one cycle ago
  logic                 clr_d2;  // tables cleared two cycles ago: visible at the outputs now
  logic [TXN_OCC_W:0]   rd_sh_q;
  logic [TXN_OCC_W:0]   wr_sh_q;
  logic [TXN_OCC_W:0]   rd_sh_d;
  logic [TXN_OCC_W:0]   wr_sh_d;

  logic [TXN_OCC_W:0]   rd_inc;  // tracked read start at the outputs
  logic [TXN_OCC_W:0]   rd_dec;  // read done at the outputs
  logic [TXN_OCC_W:0]   wr_inc;  // tracked write start at the outputs
  logic [TXN_OCC_W:0]   wr_dec;  // write done at the outputs
  logic                 rd_lvl_ok;
  logic                 wr_lvl_ok;

  assign rd_inc    = (TXN_OCC_W + 1)'(rd_start_valid && rd_start_tracked);
  assign rd_dec    = (TXN_OCC_W + 1)'(rd_done_valid);
  assign wr_inc    = (TXN_OCC_W + 1)'(wr_start_valid && wr_start_tracked);
  assign wr_dec    = (TXN_OCC_W + 1)'(wr_done_valid);
  assign rd_sh_d   = clr_d2 ? '0 : rd_sh_q + rd_inc - rd_dec;
  assign wr_sh_d   = clr_d2 ? '0 : wr_sh_q + wr_inc - wr_dec;
  assign rd_lvl_ok = ((TXN_OCC_W + 1)'(rd_occ) == rd_sh_d) && (rd_occ <= TXN_OCC_W'(N));
  assign wr_lvl_ok = ((TXN_OCC_W + 1)'(wr_occ) == wr_sh_d) && (wr_occ <= TXN_OCC_W'(N));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clr_d1  <= 1'b0;
      clr_d2  <= 1'b0;
      rd_sh_q <= '0;
      wr_sh_q <= '0;
    end else begin
      clr_d1  <= !en_i;
      clr_d2  <= clr_d1;
      rd_sh_q <= rd_sh_d;
      wr_sh_q <= wr_sh_d;
    end
  end

  a_rd_done_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_done_valid |-> (rd_sh_q != '0))
  else $error("idl_axi_tracker_chk: read done without a tracked start");

  a_wr_done_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_done_valid |-> (wr_sh_q != '0))
  else $error("idl_axi_tracker_chk: write done without a tracked start");

  a_rd_occ_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_lvl_ok)
  else $error("idl_axi_tracker_chk: read occupancy level disagrees with the events");

  a_wr_occ_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_lvl_ok)
  else $error("idl_axi_tracker_chk: write occupancy level disagrees with the events");

  a_done_orphan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rd_done_valid && rd_orphan) && !(wr_done_valid && wr_orphan))
  else $error("idl_axi_tracker_chk: done and orphan of one direction in one cycle");

  // a plain expression: Verilator does not evaluate the property operator "and" reliably
  logic lat_ok;  // no done with latency 0

  assign lat_ok = !(rd_done_valid && (rd_done_lat == '0)) &&
    !(wr_done_valid && (wr_done_lat == '0));

  a_lat_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lat_ok)
  else $error("idl_axi_tracker_chk: done latency below 1");

  logic preen_ok;  // a pre-enable event excludes a done and an orphan of its direction

  assign preen_ok = !(rd_preen && (rd_done_valid || rd_orphan)) &&
    !(wr_preen && (wr_done_valid || wr_orphan));

  a_preen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) preen_ok)
  else $error("idl_axi_tracker_chk: pre-enable event with a done or an orphan");

  a_early_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_done_early |-> wr_done_valid)
  else $error("idl_axi_tracker_chk: early write response without a write done");

  a_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_o == (rd_orphan || wr_orphan || (wr_done_valid && wr_done_early)))
  else $error("idl_axi_tracker_chk: err_o is not the OR of the protocol errors");

  // ---------------------------------------------------------------------------------------
  // Write data accounting
  // ---------------------------------------------------------------------------------------
  a_efifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_ecnt_q <= ECW'(W_EARLY))
  else $error("idl_axi_tracker_chk: early-burst FIFO over its depth");

  a_wait_xor_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !((wr_awwait_q != '0) && wr_early_any))
  else $error("idl_axi_tracker_chk: AWs waiting for data while early bursts are held");

  // ---------------------------------------------------------------------------------------
  // Address-filter outputs (doc/filter.rst, Pipeline and tracker additions)
  // ---------------------------------------------------------------------------------------
  localparam logic [TRK_ENT_MAX-1:0] ENT_MASK = TRK_ENT_MAX'((32'd1 << N) - 32'd1);

  logic own_oh_ok;    // owner vectors one-hot or zero, within the table
  logic start_ok;     // a tracked start names one entry, an untracked one none
  logic own_evt_ok;   // a done has one owner; an orphan or pre-enable response none

  assign own_oh_ok = $onehot0(rd_own_q) && $onehot0(wr_own_q) && $onehot0(rd_own) &&
    $onehot0(wr_own) && ((rd_own & ~ENT_MASK) == '0) && ((wr_own & ~ENT_MASK) == '0);
  assign start_ok = (!rd_start_valid || (rd_start_tracked ? $onehot(rd_start_idx & ENT_MASK) &&
    ((rd_start_idx & ~ENT_MASK) == '0) : (rd_start_idx == '0))) &&
    (!wr_start_valid || (wr_start_tracked ? $onehot(wr_start_idx & ENT_MASK) &&
    ((wr_start_idx & ~ENT_MASK) == '0) : (wr_start_idx == '0)));
  assign own_evt_ok = (!rd_done_valid || $onehot(rd_own)) && (!wr_done_valid || $onehot(wr_own)) &&
    (!(rd_orphan || rd_preen) || (rd_own == '0)) && (!(wr_orphan || wr_preen) || (wr_own == '0));

  a_own_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_oh_ok)
  else $error("idl_axi_tracker_chk: rd_own or wr_own not one-hot or zero within the table");

  a_start_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_ok)
  else $error("idl_axi_tracker_chk: start index not one entry for a tracked start");

  a_own_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_evt_ok)
  else $error("idl_axi_tracker_chk: owner vector disagrees with a done, orphan or pre-enable");

  a_order_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((wr_aw_wait != '0) && (wr_w_ahead != '0)))
  else $error("idl_axi_tracker_chk: AWs waiting and bursts ahead both counted");

endmodule
