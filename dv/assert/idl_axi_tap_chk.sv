// idl_axi_tap_chk: AXI4 handshake and burst rules on one tap (all five channels), as the
// AXI4 protocol specification states them: a valid is not withdrawn before its ready and its
// payload is stable meanwhile; WLAST is on the last beat of each write burst, the bursts taken
// in AW order (write data may come before its address); RLAST is on the last beat of the
// oldest read of its ID; a B comes only for a write whose address and last data beat have
// both been seen; no more than MAX_RD reads or MAX_WR writes are in flight; an INCR burst does
// not cross 4 KiB, a WRAP burst has 2, 4, 8 or 16 beats and an address aligned to its beat
// size, a FIXED burst has at most 16 beats; no beat is wider than the bus.
// A response whose ID matches nothing in flight is a protocol error; with orphan_ok_i high it
// is counted (n_orphan_rd, n_orphan_wr) instead of flagged, for tests that inject one. A B
// before the last data beat of its write is a protocol error; with early_ok_i high it is
// counted (n_early_b) and retires the write, whose remaining beats are then expected.
// rst_ni resets the tracking: tie it to the reset of the bus, not to the tracer's, when the
// tracer is reset under traffic. Instantiated by the bench next to the agent it checks
// (dv/assert/bind_axi_tap.sv binds it to every idl_axi_capture).
module idl_axi_tap_chk
  import idl_pkg::*;
#(
  parameter int unsigned MAX_RD = 256,  // reads in flight allowed
  parameter int unsigned MAX_WR = 256   // writes in flight allowed
) (
  input logic                   clk_i,        // bus clock
  input logic                   rst_ni,       // bus reset (synchronous, active low)
  input logic                   orphan_ok_i,  // responses with no request are expected
  input logic                   early_ok_i,   // B before the last data beat is expected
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
  input logic                   arvalid,
  input logic                   arready,
  input logic [AXI_ID_W-1:0]    arid,
  input logic [AXI_ADDR_W-1:0]  araddr,
  input logic [AXI_LEN_W-1:0]   arlen,
  input logic [AXI_SIZE_W-1:0]  arsize,
  input logic [AXI_BURST_W-1:0] arburst,
  input logic                   arlock,
  input logic [AXI_CACHE_W-1:0] arcache,
  input logic [AXI_PROT_W-1:0]  arprot,
  input logic [AXI_QOS_W-1:0]   arqos,
  // read data channel
  input logic                   rvalid,
  input logic                   rready,
  input logic [AXI_ID_W-1:0]    rid,
  input logic [AXI_DATA_W-1:0]  rdata,
  input logic [AXI_RESP_W-1:0]  rresp,
  input logic                   rlast
);
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned FIXED_MAX_LEN = 15;
  localparam int unsigned BUS_SIZE = $clog2(AXI_STRB_W);  // AxSIZE of a full-width beat
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;

  // An address-channel payload breaks a burst rule (0: legal).
  function automatic bit burst_bad(logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len,
                                   logic [AXI_SIZE_W-1:0] size, logic [AXI_BURST_W-1:0] burst);
    longint unsigned nb = longint'(1) << size;
    longint unsigned start = (longint'(addr) >> size) << size;
    longint unsigned last = start + nb * (longint'(len) + 1) - 1;
    if (int'(size) > BUS_SIZE) return 1;
    case (burst)
      AXI_BURST_INCR: return (start / PAGE_BYTES) != (last / PAGE_BYTES);
      AXI_BURST_WRAP:
      return !(len inside {8'd1, 8'd3, 8'd7, 8'd15}) || (longint'(addr) != start);
      AXI_BURST_FIXED: return int'(len) > FIXED_MAX_LEN;
      default: return 1;  // reserved burst type
    endcase
  endfunction

  // The formatter breaks property expressions apart; the properties are kept as written.
  // verilog_format: off
  a_aw_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (awvalid && !awready) |=> (awvalid && $stable({awid, awaddr, awlen, awsize, awburst,
                                                   awlock, awcache, awprot, awqos})))
    else $error("idl_axi_tap_chk: AW withdrawn or changed before AWREADY");
  a_w_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wvalid && !wready) |=> (wvalid && $stable({wdata, wstrb, wlast})))
    else $error("idl_axi_tap_chk: W withdrawn or changed before WREADY");
  a_b_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bvalid && !bready) |=> (bvalid && $stable({bid, bresp})))
    else $error("idl_axi_tap_chk: B withdrawn or changed before BREADY");
  a_ar_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (arvalid && !arready) |=> (arvalid && $stable({arid, araddr, arlen, arsize, arburst,
                                                   arlock, arcache, arprot, arqos})))
    else $error("idl_axi_tap_chk: AR withdrawn or changed before ARREADY");
  a_r_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rvalid && !rready) |=> (rvalid && $stable({rid, rdata, rresp, rlast})))
    else $error("idl_axi_tap_chk: R withdrawn or changed before RREADY");
  a_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid,
                 rready}))
    else $error("idl_axi_tap_chk: a valid or ready is X");
  a_aw_burst: assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> !burst_bad(awaddr, awlen, awsize, awburst))
    else $error("idl_axi_tap_chk: AW burst breaks the 4 KiB, WRAP, FIXED or size rule");
  a_ar_burst: assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid |-> !burst_bad(araddr, arlen, arsize, arburst))
    else $error("idl_axi_tap_chk: AR burst breaks the 4 KiB, WRAP, FIXED or size rule");
  // verilog_format: on

  // ---------------------------------------------------------------------------------------
  // Burst bookkeeping (behavioural: this module is never synthesized)
  // ---------------------------------------------------------------------------------------
  int unsigned aw_len_q[$];  // AW taken, W burst not finished: AxLEN, in AW order
  int unsigned aw_id_q[$];   // the same writes' IDs
  int unsigned w_ahead_q[$];  // W bursts finished before their AW: beat counts
  int unsigned w_beats;      // beats of the W burst in progress
  int unsigned wr_open[NUM_IDS];   // AW taken, no B, per ID
  int unsigned wr_ready[NUM_IDS];  // of those, W finished too: a B may come
  int unsigned rd_len_q[NUM_IDS][$];  // AR taken, RLAST not seen, per ID: AxLEN
  int unsigned rd_beats[NUM_IDS];     // beats of the oldest read of each ID
  int unsigned n_rd_open;
  int unsigned n_wr_open;
  int unsigned n_orphan_rd;
  int unsigned n_orphan_wr;
  int unsigned n_early_b;
  int unsigned wr_early[NUM_IDS];  // writes answered before their last beat, burst not ended

  function automatic void w_burst_done(int unsigned beats);
    if (aw_len_q.size() > 0) begin
      int unsigned id;
      void'(aw_len_q.pop_front());
      id = aw_id_q.pop_front();
      if (wr_early[id] > 0) wr_early[id]--;
      else wr_ready[id]++;
    end else begin
      w_ahead_q.push_back(beats);
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_len_q.delete();
      aw_id_q.delete();
      w_ahead_q.delete();
      w_beats = 0;
      for (int i = 0; i < NUM_IDS; i++) begin
        wr_open[i] = 0;
        wr_ready[i] = 0;
        wr_early[i] = 0;
        rd_len_q[i].delete();
        rd_beats[i] = 0;
      end
      n_rd_open = 0;
      n_wr_open = 0;
      n_orphan_rd = 0;
      n_orphan_wr = 0;
      n_early_b = 0;
    end else begin
      // AW before W in the same cycle: the address names the burst the beat belongs to
      if (awvalid && awready) begin
        wr_open[awid]++;
        n_wr_open++;
        if (w_ahead_q.size() > 0) begin
          int unsigned beats;
          beats = w_ahead_q.pop_front();
          a_wlast_early :
          assert (beats == int'(awlen) + 1)
          else
            $error(
              "idl_axi_tap_chk: write burst of %0d beats before an AW of %0d",
              beats,
              int'(awlen) + 1
            );
          wr_ready[awid]++;
        end else begin
          aw_len_q.push_back(int'(awlen));
          aw_id_q.push_back(int'(awid));
          if (aw_len_q.size() == 1) begin
            a_w_overrun :
            assert (w_beats <= int'(awlen))
            else
              $error(
                "idl_axi_tap_chk: %0d beats without WLAST before an AW of %0d",
                w_beats,
                int'(awlen) + 1
              );
          end
        end
        a_wr_max :
        assert (n_wr_open <= MAX_WR)
        else $error("idl_axi_tap_chk: more than %0d writes in flight", MAX_WR);
      end
      if (wvalid && wready) begin
        if (aw_len_q.size() > 0) begin
          bit exp_last;
          exp_last = (w_beats == aw_len_q[0]);
          a_wlast :
          assert (wlast == exp_last)
          else
            $error(
              "idl_axi_tap_chk: WLAST %0b on beat %0d of a %0d-beat burst",
              wlast,
              w_beats,
              aw_len_q[0] + 1
            );
          if (exp_last) begin
            w_burst_done(w_beats + 1);
            w_beats = 0;
          end else begin
            w_beats++;
          end
        end else if (wlast) begin
          w_burst_done(w_beats + 1);
          w_beats = 0;
        end else begin
          w_beats++;
          a_w_long :
          assert (w_beats < 256)
          else $error("idl_axi_tap_chk: write burst longer than 256 beats");
        end
      end
      if (bvalid && bready) begin
        if (wr_ready[bid] > 0) begin
          wr_ready[bid]--;
          wr_open[bid]--;
          n_wr_open--;
        end else if (wr_open[bid] > 0) begin
          a_b_early :
          assert (early_ok_i)
          else $error("idl_axi_tap_chk: B for ID %02h before the write's last data beat", bid);
          n_early_b++;
          wr_open[bid]--;
          n_wr_open--;
          wr_early[bid]++;
        end else begin
          n_orphan_wr++;
          a_b_orphan :
          assert (orphan_ok_i)
          else $error("idl_axi_tap_chk: B for ID %02h with no write in flight", bid);
        end
      end
      if (arvalid && arready) begin
        rd_len_q[arid].push_back(int'(arlen));
        n_rd_open++;
        a_rd_max :
        assert (n_rd_open <= MAX_RD)
        else $error("idl_axi_tap_chk: more than %0d reads in flight", MAX_RD);
      end
      if (rvalid && rready) begin
        if (rd_len_q[rid].size() > 0) begin
          bit exp_last;
          exp_last = (rd_beats[rid] == rd_len_q[rid][0]);
          a_rlast :
          assert (rlast == exp_last)
          else
            $error(
              "idl_axi_tap_chk: RLAST %0b on beat %0d of a %0d-beat read, ID %02h",
              rlast,
              rd_beats[rid],
              rd_len_q[rid][0] + 1,
              rid
            );
          if (exp_last) begin
            void'(rd_len_q[rid].pop_front());
            rd_beats[rid] = 0;
            n_rd_open--;
          end else begin
            rd_beats[rid]++;
          end
        end else begin
          n_orphan_rd++;
          a_r_orphan :
          assert (orphan_ok_i)
          else $error("idl_axi_tap_chk: R beat for ID %02h with no read in flight", rid);
        end
      end
    end
  end

  // Payload fields that no rule above reads (kept on the port list so that one
  // instantiation covers the whole interface).
  logic unused_payload;
  assign unused_payload = ^{awlock, awcache, awprot, awqos, wdata, wstrb, bresp, arlock,
                            arcache, arprot, arqos, rdata, rresp};
endmodule
