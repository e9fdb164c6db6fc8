// idl_sink_mem_chk: bound checker of idl_sink_mem (system domain).
// Checks: AW and W hold valid and payload until accepted; every burst INCR of 8-byte beats,
//   AWLEN at most 15, inside one 128-byte block (so never across 4 KiB), AWLOCK 0, fixed
//   AWID; WLAST bursts never ahead of the bursts issued; WVALID only for an issued burst whose
//   WLAST has not been sent, WLAST exactly at its beat AWLEN, WSTRB full but on the last beat
//   of a half burst, each beat the buffer's head beat, popped exactly when sent; the read
//   channels idle; at most MAX_OUTSTANDING bursts outstanding (credit counter), equal to
//   issues minus responses taken (the sink's BID with a burst outstanding); a burst issued
//   only with fewer than MAX_OUTSTANDING outstanding, into write-data and response queues
//   with room; BREADY high; no issue after a bus or protocol error of the capture, nor in the
//   cycle of a failing or stray response, and the halt held until the next start; a stray
//   response (another BID, or none outstanding) leaves MSINK_ERR[3] set; the write
//   master busy while a burst is outstanding; no beat written into a full buffer, no
//   descriptor pushed into a full queue, buffer and queue counts within their depths;
//   in.ready high whenever capture does not run; capture never runs after it ended; err_o,
//   prot_err_o and flush_req_o one-cycle pulses; no stop flush while one is outstanding;
//   regs.ack a one-cycle
//   pulse within req.
module idl_sink_mem_chk
  import idl_pkg::*;
  import idl_sink_mem_pkg::*;
#(
  parameter logic [AXI_ID_W-1:0] AXI_ID = '0  // AWID
) (
  input logic                   clk_i,        // system clock
  input logic                   rst_ni,       // reset
  // AXI master
  input logic                   awvalid,
  input logic                   awready,
  input logic [AXI_ID_W-1:0]    awid,
  input logic [AXI_ADDR_W-1:0]  awaddr,
  input logic [AXI_LEN_W-1:0]   awlen,
  input logic [AXI_SIZE_W-1:0]  awsize,
  input logic [AXI_BURST_W-1:0] awburst,
  input logic                   awlock,
  input logic                   wvalid,
  input logic                   wready,
  input logic [AXI_DATA_W-1:0]  wdata,
  input logic [AXI_STRB_W-1:0]  wstrb,
  input logic                   wlast,
  input logic                   bvalid,
  input logic [AXI_ID_W-1:0]    bid,
  input logic                   bready,
  input logic [AXI_RESP_W-1:0]  bresp,
  input logic                   arvalid,
  input logic                   rready,
  // internal state
  input logic                   issue,        // a burst is issued
  input logic                   halt,         // a bus error was logged in this capture
  input logic [OUTST_W-1:0]     outstanding,  // bursts outstanding
  input logic                   queue_room,   // the master's write-data and response queues
  input logic                   start,        // capture starts (clears the halt)
  input logic                   axi_busy,     // the write master's busy
  input logic [NBEATS_W-1:0]    issue_nbeats, // beats of the burst issued
  input logic                   issue_half,   // its last beat holds only its low half
  input logic                   beat_valid,   // the buffer's head beat
  input logic [AXI_DATA_W-1:0]  beat_data,
  input logic                   beat_pop,     // it is sent
  input logic                   beat_wr,      // a beat is written into the buffer
  input logic                   buf_room,     // the buffer has room
  input logic                   desc_push,    // a descriptor is pushed
  input logic                   desc_room,    // the descriptor queue has room
  input logic [6:0]             buf_count,    // beats in the RAM
  input logic [3:0]             desc_count,   // descriptors queued
  input logic [2:0]             outq_count,   // beats read ahead
  input logic                   in_valid,     // FIFO word offered
  input logic                   in_ready,     // FIFO word taken
  input logic                   capture,      // capture running
  input logic                   ended,        // capture ended
  input logic                   marker_out,   // a flush marker is still to come
  input logic                   flush_req_o,  // stop flush pulse
  input logic                   err_o,        // first bus error pulse
  input logic                   prot_err_o,   // protocol error logged pulse
  input logic                   prot_err_q,   // MSINK_ERR[3]
  input logic                   regs_req,     // register request
  input logic                   regs_ack      // register ack
);

  int unsigned bursts_issued_q;  // AW handshakes
  int unsigned bursts_wlast_q;   // WLAST handshakes
  int unsigned outst_ref_q;      // AW issues minus responses taken
  logic        b_own;            // a response the sink takes: its BID, a burst outstanding
  logic        b_stray;          // any other response: a protocol error

  assign b_own   = bvalid && bready && (bid == AXI_ID) && (outst_ref_q != 0);
  assign b_stray = bvalid && bready && !((bid == AXI_ID) && (outst_ref_q != 0));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bursts_issued_q <= 0;
      bursts_wlast_q  <= 0;
      outst_ref_q     <= 0;
    end else begin
      bursts_issued_q <= bursts_issued_q + 32'(issue);
      bursts_wlast_q  <= bursts_wlast_q + 32'(wvalid && wready && wlast);
      outst_ref_q     <= outst_ref_q + 32'(issue) - 32'(b_own);
    end
  end

  // Bursts issued whose WLAST has not been sent, oldest first: {beats - 1, half}.
  logic [NBEATS_W:0] wref_q[$];
  int unsigned       wbeat_q;    // beats of the oldest one sent
  logic              wref_any;
  logic [NBEATS_W:0] wref_head;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wref_q.delete();
      wbeat_q <= 0;
    end else begin
      if (issue) wref_q.push_back({issue_nbeats - NBEATS_W'(1), issue_half});
      if (wvalid && wready && wlast) begin
        if (wref_q.size() != 0) void'(wref_q.pop_front());
        wbeat_q <= 0;
      end else if (wvalid && wready) begin
        wbeat_q <= wbeat_q + 1;
      end
    end
  end

  always_comb begin
    wref_any  = wref_q.size() != 0;
    wref_head = wref_any ? wref_q[0] : '0;
  end

  // verilog_format: off
  a_w_burst: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wvalid |-> (wref_any && wlast == (wbeat_q == 32'(wref_head[NBEATS_W:1])) &&
                wstrb == ((wlast && wref_head[0]) ? STRB_HALF : STRB_FULL)))
    else $error("idl_sink_mem_chk: W beat %0d of a burst of %0d beats, WLAST %0d, WSTRB %02h",
                wbeat_q, 32'(wref_head[NBEATS_W:1]) + 1, wlast, wstrb);

  a_w_beat: assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_pop == (wvalid && wready) && (!wvalid || (beat_valid && wdata == beat_data)))
    else $error("idl_sink_mem_chk: W beat is not the buffer's head beat, or popped unsent");

  a_aw_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (awvalid && !awready) |=> (awvalid && $stable({awid, awaddr, awlen, awsize, awburst})))
    else $error("idl_sink_mem_chk: AW dropped or changed before accepted");

  a_w_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wvalid && !wready) |=> (wvalid && $stable({wdata, wstrb, wlast})))
    else $error("idl_sink_mem_chk: W dropped or changed before accepted");

  a_aw_form: assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> (awburst == AXI_BURST_INCR && awsize == AXI_SIZE_BEAT && !awlock &&
                 awid == AXI_ID && awlen < AXI_LEN_W'(BURST_BEATS)))
    else $error("idl_sink_mem_chk: AW not INCR of 8-byte beats, AWLEN %0d", awlen);

  a_aw_block: assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> (32'(awaddr[BLOCK_LSB-1:0]) + ((32'(awlen) + 1) << BEAT_LSB) <= BLOCK_BYTES))
    else $error("idl_sink_mem_chk: burst at %010h AWLEN %0d leaves its block", awaddr, awlen);

  a_wlast_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wvalid && wready && wlast) |-> (bursts_wlast_q < bursts_issued_q))
    else $error("idl_sink_mem_chk: a write burst ended before its burst was issued");

  a_reads_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !arvalid && rready && bready)
    else $error("idl_sink_mem_chk: ARVALID high, RREADY or BREADY low");

  a_outstanding: assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding <= OUTST_W'(MAX_OUTSTANDING) && 32'(outstanding) == outst_ref_q)
    else $error("idl_sink_mem_chk: %0d outstanding, reference %0d, limit %0d", outstanding,
                outst_ref_q, MAX_OUTSTANDING);

  a_issue_credit: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> (outstanding < OUTST_W'(MAX_OUTSTANDING) && queue_room))
    else $error("idl_sink_mem_chk: burst issued with %0d outstanding or a queue full",
                outstanding);

  a_halt_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((halt || (b_own && bresp[1]) || b_stray) && !start) |=> halt)
    else $error("idl_sink_mem_chk: error halt cleared without a start");

  a_busy_outstanding: assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding != '0 |-> axi_busy)
    else $error("idl_sink_mem_chk: write master idle with a burst outstanding");

  a_no_issue_halted: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> (!halt && !(b_own && bresp[1]) && !b_stray))
    else $error("idl_sink_mem_chk: burst issued after a bus error");

  a_buf_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!beat_wr || buf_room) && (!desc_push || desc_room))
    else $error("idl_sink_mem_chk: beat or descriptor written into a full buffer");

  a_buf_counts: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(buf_count) <= BUF_BEATS && 32'(desc_count) <= DESC_DEPTH &&
    32'(outq_count) <= OUTQ_DEPTH)
    else $error("idl_sink_mem_chk: buffer %0d, descriptors %0d, read-ahead %0d", buf_count,
                desc_count, outq_count);

  a_discard: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !capture |-> in_ready)
    else $error("idl_sink_mem_chk: FIFO not drained while capture does not run");

  a_ended: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(capture && ended))
    else $error("idl_sink_mem_chk: capture running after it ended");

  a_err_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_o |=> !err_o)
    else $error("idl_sink_mem_chk: err_o longer than one cycle");

  a_prot_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
    prot_err_o |=> !prot_err_o)
    else $error("idl_sink_mem_chk: prot_err_o longer than one cycle");

  a_prot_log: assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_stray |=> prot_err_q)
    else $error("idl_sink_mem_chk: stray write response not logged as a protocol error");

  a_flush_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_req_o |-> (!$past(flush_req_o) && $past(!marker_out)))
    else $error("idl_sink_mem_chk: stop flush while one is outstanding");

  a_ack_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_ack |-> (regs_req && !$past(regs_ack)))
    else $error("idl_sink_mem_chk: regs.ack without req or longer than one cycle");
  // verilog_format: on

  c_outstanding_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni) outstanding == OUTST_W'(MAX_OUTSTANDING));
  c_w_before_aw :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wvalid && wready && awvalid && !awready);
  c_short_burst :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid && awready && awlen != AXI_LEN_W'(BURST_BEATS - 1));
  c_half_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wvalid && wready && wstrb == STRB_HALF);

endmodule
