// idl_m_axi_chk: bound checker of the memory sink's AXI4 write master (idl_dts m_axi_*
// ports, system domain), with the slave's side of the response channel.
// Checks: AW and W payload stable and valid held until the handshake; B likewise (slave);
// no read request; every burst INCR, beat size SIZE, AWLEN below MAX_BEATS, address aligned
// to the beat, no exclusive access, no 4 KiB crossing, and (BLOCK > 0) starting on a BLOCK
// boundary and inside that block; WLAST on the last beat of its burst and only there (write
// data may come before its address); no WVALID bubble inside a burst; WSTRB all ones, or
// PART_STRB on a last beat; at most MAX_OUT bursts issued and not answered; no response
// without an outstanding burst and (CHECK_ID) every BID equal to AXI_ID, unless fault_ok_i
// (the slave injects such faulty responses on purpose; they are not counted as answers);
// AWVALID and WVALID low from the second cycle of a reset on (resets after the first
// release).
module idl_m_axi_chk
  import idl_pkg::*;
#(
  parameter int unsigned MAX_OUT   = 4,   // bursts outstanding (AW taken, B not yet)
  parameter int unsigned MAX_BEATS = 16,  // beats per burst
  parameter int unsigned SIZE      = 3,   // AWSIZE: log2 of the bytes per beat
  parameter int unsigned BLOCK     = 128,  // bursts start on and stay inside BLOCK bytes (0: any)
  parameter logic [AXI_STRB_W-1:0] PART_STRB = 8'h0F,  // the one partial WSTRB of a last beat
  parameter bit CHECK_ID = 0,  // the master has one AWID, AXI_ID, and every BID must be it
  parameter logic [AXI_ID_W-1:0] AXI_ID = '0  // that AWID
) (
  input logic                   clk_i,       // system clock
  input logic                   rst_ni,      // reset, active low
  input logic                   fault_ok_i,  // the slave may answer with faulty responses
  // write address channel
  input logic                   awvalid,
  input logic                   awready,
  input logic [AXI_ID_W-1:0]    awid,
  input logic [AXI_ADDR_W-1:0]  awaddr,
  input logic [AXI_LEN_W-1:0]   awlen,
  input logic [AXI_SIZE_W-1:0]  awsize,
  input logic [AXI_BURST_W-1:0] awburst,
  input logic                   awlock,
  input logic [AXI_CACHE_W-1:0] awcache,
  input logic [AXI_PROT_W-1:0]  awprot,
  input logic [AXI_QOS_W-1:0]   awqos,
  // write data channel
  input logic                   wvalid,
  input logic                   wready,
  input logic [AXI_DATA_W-1:0]  wdata,
  input logic [AXI_STRB_W-1:0]  wstrb,
  input logic                   wlast,
  // write response channel
  input logic                   bvalid,
  input logic                   bready,
  input logic [AXI_ID_W-1:0]    bid,
  input logic [AXI_RESP_W-1:0]  bresp,
  // read address channel
  input logic                   arvalid
);

  localparam int unsigned PAGE_BYTES = 4096;  // AXI4: a burst never crosses a 4 KiB page
  localparam int unsigned CNT_W = 16;

  logic                  aw_hs;
  logic                  w_hs;
  logic                  b_hs;
  logic                  b_fault;      // a B with another BID, or with nothing outstanding
  logic [12:0]           aw_end;       // page offset one past the burst's last byte
  logic [CNT_W-1:0]      outstanding;  // AW handshakes minus B handshakes
  logic [3:0]            rst_cycles;   // cycles in reset, saturating
  int unsigned           w_beat;       // beats of the current W burst already taken
  int unsigned           aw_len_q[$];  // AWLEN of issued bursts whose data is not complete
  int unsigned           w_done_q[$];  // beat counts of W bursts complete before their AW
  logic                  len_known;    // the current W burst's AWLEN is known
  logic                  armed = 1'b0;  // reset was released once: rst_cycles is meaningful
  int unsigned           cur_len;      // that AWLEN

  assign aw_hs  = awvalid && awready;
  assign w_hs   = wvalid && wready;
  assign b_hs   = bvalid && bready;
  assign b_fault = (CHECK_ID && bid != AXI_ID) || (outstanding == '0 && !aw_hs);
  assign aw_end = 13'(awaddr[11:0]) + 13'((int'(awlen) + 1) << awsize);

  // The counter starts from random state; a reset is checked from the second one on (a reset
  // under traffic), once a release has cleared it (not the settling of the reset input at
  // time 0).
  always @(posedge rst_ni) if ($time > 0) armed <= 1'b1;

  // An AW taken in the same cycle as a beat of a burst with no AW yet is that burst's.
  always_comb begin
    len_known = (aw_len_q.size() != 0) || (aw_hs && w_done_q.size() == 0);
    cur_len   = (aw_len_q.size() != 0) ? aw_len_q[0] : int'(awlen);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding <= '0;
      rst_cycles  <= (rst_cycles == '1) ? rst_cycles : rst_cycles + 1;
      w_beat      <= 0;
      aw_len_q.delete();
      w_done_q.delete();
    end else begin
      rst_cycles  <= '0;
      outstanding <= outstanding + CNT_W'(aw_hs) - CNT_W'(b_hs && !b_fault);
      if (aw_hs) begin
        // This AW belongs to the oldest burst without one: a finished W burst, the W burst in
        // progress, or one still to come.
        if (w_done_q.size() != 0) begin
          a_len_early :
          assert (w_done_q[0] == int'(awlen) + 1)
          else $error("idl_m_axi_chk: %0d beats before an AW of AWLEN %0d", w_done_q[0], awlen);
          void'(w_done_q.pop_front());
        end else if (!(aw_len_q.size() == 0 && w_hs && wlast)) begin
          aw_len_q.push_back(int'(awlen));
        end
      end
      if (w_hs) begin
        if (len_known) begin
          a_wlast_len :
          assert (wlast == (w_beat == cur_len))
          else
            $error(
              "idl_m_axi_chk: WLAST %0d on beat %0d of a burst with AWLEN %0d",
              wlast,
              w_beat,
              cur_len
            );
          if (wlast || w_beat == cur_len) begin
            // Pop the burst's AWLEN: pushed earlier, or not pushed when taken this cycle.
            if (aw_len_q.size() != 0) void'(aw_len_q.pop_front());
          end
        end else if (wlast) begin
          w_done_q.push_back(w_beat + 1);
        end
        a_w_beats :
        assert (w_beat < MAX_BEATS)
        else $error("idl_m_axi_chk: more than %0d beats without WLAST", MAX_BEATS);
        w_beat <= wlast ? 0 : w_beat + 1;
      end
    end
  end

  // The formatter breaks property expressions past the line limit; kept as written.
  // verilog_format: off
  a_aw_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (awvalid && !awready) |=> (awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awlock,
                                                   awcache, awprot, awqos})))
    else $error("idl_m_axi_chk: AWVALID dropped or AW payload changed before AWREADY");

  a_w_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wvalid && !wready) |=> (wvalid && $stable({wdata, wstrb, wlast})))
    else $error("idl_m_axi_chk: WVALID dropped or W payload changed before WREADY");

  a_b_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bvalid && !bready) |=> (bvalid && $stable({bid, bresp})))
    else $error("idl_m_axi_chk: slave dropped BVALID or changed B before BREADY");

  a_no_read: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !arvalid)
    else $error("idl_m_axi_chk: read request issued (the memory sink only writes)");

  a_aw_incr: assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> (awburst == AXI_BURST_INCR && awlock == 1'b0))
    else $error("idl_m_axi_chk: AWBURST %0d AWLOCK %0d, expected INCR, normal access",
                awburst, awlock);

  a_aw_size: assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> (awsize == AXI_SIZE_W'(SIZE)))
    else $error("idl_m_axi_chk: AWSIZE %0d, expected %0d", awsize, SIZE);

  a_aw_len: assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> (int'(awlen) < MAX_BEATS))
    else $error("idl_m_axi_chk: AWLEN %0d, at most %0d beats", awlen, MAX_BEATS);

  a_aw_align: assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> ((awaddr & AXI_ADDR_W'((1 << SIZE) - 1)) == '0))
    else $error("idl_m_axi_chk: AWADDR %010h not aligned to the beat", awaddr);

  a_aw_4k: assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> (aw_end <= 13'(PAGE_BYTES)))
    else $error("idl_m_axi_chk: burst at %010h, AWLEN %0d crosses a 4 KiB boundary", awaddr,
                awlen);

  a_w_no_bubble: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (w_hs && !wlast) |=> wvalid)
    else $error("idl_m_axi_chk: WVALID bubble inside a burst");

  a_strb_nonzero: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wvalid |-> (wstrb != '0))
    else $error("idl_m_axi_chk: beat with no strobe");

  a_strb_full: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wvalid && !wlast) |-> (wstrb == '1))
    else $error("idl_m_axi_chk: WSTRB %02h on a beat that is not the last", wstrb);

  a_strb_last: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wvalid |-> (wstrb == '1 || wstrb == PART_STRB))
    else $error("idl_m_axi_chk: WSTRB %02h, expected %02h or %02h", wstrb, {AXI_STRB_W{1'b1}},
                PART_STRB);

  a_aw_block: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (awvalid && BLOCK != 0) |-> ((awaddr & AXI_ADDR_W'(BLOCK - 1)) == '0 &&
                                 ((int'(awlen) + 1) << SIZE) <= BLOCK))
    else $error("idl_m_axi_chk: burst at %010h, AWLEN %0d, not inside one %0d-byte block",
                awaddr, awlen, BLOCK);

  a_outstanding: assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding <= CNT_W'(MAX_OUT))
    else $error("idl_m_axi_chk: %0d bursts outstanding, at most %0d", outstanding, MAX_OUT);

  a_b_expected: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bvalid |-> (outstanding != '0 || aw_hs || fault_ok_i))
    else $error("idl_m_axi_chk: BVALID with no burst outstanding");

  a_b_id: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bvalid |-> (!CHECK_ID || bid == AXI_ID || fault_ok_i))
    else $error("idl_m_axi_chk: BID %02h, the master's AWID is %02h", bid, AXI_ID);

  a_reset_idle: assert property (@(posedge clk_i)
    (armed && !rst_ni && rst_cycles >= 4'd2) |-> (!awvalid && !wvalid))
    else $error("idl_m_axi_chk: AWVALID or WVALID high during reset");
  // verilog_format: on

  // Cover: a full burst, a short burst, the limit of outstanding bursts, W before AW.
  c_full_burst :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_hs && int'(awlen) == MAX_BEATS - 1);
  c_short_burst :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_hs && int'(awlen) < MAX_BEATS - 1);
  c_max_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni) outstanding == CNT_W'(MAX_OUT));
  c_partial_strb :
  cover property (@(posedge clk_i) disable iff (!rst_ni) w_hs && wstrb != '1);

  logic unused_ok;
  assign unused_ok = ^{bresp, awcache, awprot, awqos, wdata};
endmodule
