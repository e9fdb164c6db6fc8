// idl_sink_sram_chk: bound checker of idl_sink_sram (trace domain).
// Checks: the funnel holds in.valid and the word stable until taken (input rule); in.ready
//   is high whenever the sink is not capturing and low only with a full write buffer; no
//   store while stopped; write buffer never pushed while full nor popped while empty; the
//   RAM port serves at most one of read and write per cycle (one-hot select); a register
//   read request is held until granted and waits for the RAM at most WB_ENTRIES cycles;
//   each store advances the write pointer by one; the fill level never exceeds DEPTH;
//   regs.ack is a one-cycle pulse given only while req is high; flush_req_o is a one-cycle
//   pulse, never while a stop is pending; the registered zero flag of the post-trigger count
//   matches the count.
module idl_sink_sram_chk
  import idl_pkg::*;
#(
  parameter int unsigned W          = 64,     // word width
  parameter int unsigned SINK_BYTES = 32768,  // SRAM bytes
  localparam int unsigned DEPTH     = SINK_BYTES / (W / 8),
  localparam int unsigned PTR_W     = $clog2(DEPTH),
  localparam int unsigned FILL_W    = PTR_W + 1
) (
  input logic                  clk_i,        // trace clock
  input logic                  rst_ni,       // reset
  input logic                  in_valid,     // funnel word offered
  input logic                  in_ready,     // sink takes it
  input logic [W-1:0]          in_data,      // funnel word
  input logic                  regs_req,     // register request
  input logic                  regs_ack,     // register ack
  input logic                  capturing,    // words are stored
  input logic                  store,        // a word is stored
  input logic                  stopped_q,    // capture stopped
  input logic                  wb_full,      // write buffer full
  input logic                  wb_empty,     // write buffer empty
  input logic                  rd_req,       // register read wants the RAM
  input logic                  rd_go,        // RAM read this cycle
  input logic                  wr_go,        // RAM write this cycle
  input logic                  cmd_wptr,     // software write of the write pointer
  input logic [PTR_W-1:0]      wptr_q,       // write pointer
  input logic [FILL_W-1:0]     fill_q,       // fill level
  input logic                  stop_pend_q,  // stop waiting for the flush
  input logic [REG_DATA_W-1:0] post_left_q,  // words still to store after the trigger
  input logic                  post_zero_q,  // registered post_left_q == 0
  input logic                  flush_req_o   // flush request pulse
);

  localparam int unsigned WB_ENTRIES = 4;  // as in idl_sink_sram

  int unsigned rd_wait_q;  // cycles a register read has waited for the RAM

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !rd_req || rd_go) begin
      rd_wait_q <= 0;
    end else begin
      rd_wait_q <= rd_wait_q + 1;
    end
  end

  // The formatter breaks property expressions past the line limit; kept as written.
  // verilog_format: off
  a_in_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_valid && !in_ready) |=> (in_valid && $stable(in_data)))
    else $error("idl_sink_sram_chk: in.valid dropped or data changed before taken");

  a_ready_when_discarding: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !capturing |-> in_ready)
    else $error("idl_sink_sram_chk: in.ready low while not capturing");

  a_ready_low_only_full: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !in_ready |-> wb_full)
    else $error("idl_sink_sram_chk: in.ready low with a free buffer entry");

  a_no_store_stopped: assert property (@(posedge clk_i) disable iff (!rst_ni)
    stopped_q |-> !store)
    else $error("idl_sink_sram_chk: word stored while stopped");

  a_wb_no_overflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    store |-> !wb_full)
    else $error("idl_sink_sram_chk: write buffer pushed while full");

  a_wb_no_underflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_go |-> !wb_empty)
    else $error("idl_sink_sram_chk: write buffer popped while empty");

  a_ram_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rd_go && wr_go))
    else $error("idl_sink_sram_chk: RAM read and write in one cycle");

  a_rd_grant_only_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_go |-> rd_req)
    else $error("idl_sink_sram_chk: RAM read without a request");

  a_rd_req_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_req && !rd_go) |=> rd_req)
    else $error("idl_sink_sram_chk: register read request withdrawn before its grant");

  a_rd_wait_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_wait_q <= WB_ENTRIES)
    else $error("idl_sink_sram_chk: register read waited more than WB_ENTRIES cycles");

  a_wptr_step: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (store && !cmd_wptr) |=> (wptr_q == $past(wptr_q) + PTR_W'(1)))
    else $error("idl_sink_sram_chk: write pointer did not advance by one on a store");

  a_wptr_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!store && !cmd_wptr) |=> $stable(wptr_q))
    else $error("idl_sink_sram_chk: write pointer moved without a store");

  a_fill_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(fill_q) <= DEPTH)
    else $error("idl_sink_sram_chk: fill above DEPTH");

  a_post_zero: assert property (@(posedge clk_i) disable iff (!rst_ni)
    post_zero_q == (post_left_q == '0))
    else $error("idl_sink_sram_chk: post_zero_q differs from post_left_q == 0");

  a_ack_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_ack |=> !regs_ack)
    else $error("idl_sink_sram_chk: regs.ack longer than one cycle");

  a_ack_with_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_ack |-> regs_req)
    else $error("idl_sink_sram_chk: regs.ack without regs.req");

  a_flush_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_req_o |=> !flush_req_o)
    else $error("idl_sink_sram_chk: flush_req_o longer than one cycle");

  a_flush_single: assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_req_o |-> !$past(stop_pend_q))
    else $error("idl_sink_sram_chk: second flush requested while one is pending");
  // verilog_format: on

endmodule
