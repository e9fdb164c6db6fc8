// tb_tap_smoke: smoke bench of the tap capture register and the outstanding
// tracker (not a CI test; the unit bench of the bus encoder tests them). Random AXI4 traffic
// on the tap pins (reads with interleaved beats across IDs, writes with data ahead of and
// behind the address, narrow, unaligned, FIXED and WRAP bursts, random ready, a few orphan
// responses); the expected events are built from doc/axi_tracker.rst (byte lanes from the
// AXI4 beat address rules) and compared with evt in every cycle. Plusargs: +seed, +cycles,
// +max_out, +wlead, +aw_div, +n_ids, +orphans, +min_done.
module tb_tap_smoke;
  import idl_pkg::*;

  parameter int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned W_EARLY = 4;
  localparam int unsigned UT_N = (MAX_OUTSTANDING < 4) ? 4 : MAX_OUTSTANDING;  // untracked IDs

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic en = 1'b0;
  logic en_q;
  logic err;

  always #1 clk = !clk;

  idl_axi_if pins ();
  idl_axi_if cp ();
  idl_axi_evt_if evt ();

  idl_axi_capture u_cap (
    .clk_i (clk),
    .rst_ni(rst_n),
    .en_i  (en),
    .en_o  (en_q),
    .tap   (pins),
    .cap   (cp)
  );

  idl_axi_tracker #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .W_EARLY        (W_EARLY)
  ) u_trk (
    .clk_i (clk),
    .rst_ni(rst_n),
    .en_i      (en_q),
    .preen_en_i(1'b0),  // release-1 classification: every unmatched response is an orphan
    .settle_i  ('0),
    .cap       (cp),
    .evt       (evt),
    .err_o     (err)
  );

  // ---------------------------------------------------------------------------------------
  // Expected events, by the cycle they appear at the outputs
  // ---------------------------------------------------------------------------------------
  typedef struct {
    bit       valid;
    axi_txn_t txn;
    bit       tracked;
  } start_t;
  typedef struct {
    bit       valid;
    axi_txn_t txn;
    int       bytes;
    int       resp;
    int       lat;
  } done_t;

  start_t exp_rs[int];
  start_t exp_ws[int];
  done_t  exp_rd[int];
  done_t  exp_wd[int];
  bit     exp_ro[int];
  bit     exp_wo[int];
  int     exp_rocc[int];
  int     exp_wocc[int];
  bit     exp_ropen[int];
  bit     ropen_skip[int];
  bit     exp_wopen[int];
  bit     w_in_burst = 0;

  int cyc = 0;
  int errors = 0;
  int n_rdone = 0;
  int n_wdone = 0;
  int n_untrk = 0;
  int n_orph = 0;

  // ---------------------------------------------------------------------------------------
  // Independent byte-lane count of one beat (AXI4 beat address rules)
  // ---------------------------------------------------------------------------------------
  function automatic int lanes(axi_txn_t t, int n);
    longint unsigned start_addr = t.addr;
    int nbytes = 1 << ((t.size > 3) ? 3 : t.size);
    longint unsigned aligned = (start_addr / nbytes) * nbytes;
    longint unsigned addr;
    longint unsigned lower;
    longint unsigned upper;
    int blen = t.len + 1;
    if (t.burst == AXI_BURST_FIXED) begin
      addr = start_addr;
    end else if (t.burst == AXI_BURST_WRAP) begin
      longint unsigned wb = (start_addr / (nbytes * blen)) * (nbytes * blen);
      addr = aligned + longint'(n) * nbytes;
      if (addr >= wb + nbytes * blen) addr = addr - nbytes * blen;
    end else begin
      addr = (n == 0) ? start_addr : aligned + longint'(n) * nbytes;
    end
    lower = addr % 8;
    if (n == 0 || t.burst == AXI_BURST_FIXED) begin
      upper = (aligned % 8) + nbytes - 1;
    end else begin
      upper = lower + nbytes - 1;
    end
    return int'(upper - lower + 1);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Model of the tracker state at the capture output (doc/axi_tracker.rst)
  // ---------------------------------------------------------------------------------------
  typedef struct {
    bit       tracked;
    axi_txn_t txn;
    int       t0;
    int       bytes;
    int       resp;
    int       beats;
    int       seq;
  } ent_t;

  ent_t rd_id_q[int][$];  // outstanding reads per ID, in AR order
  ent_t wr_id_q[int][$];  // outstanding writes per ID, in AW order
  int   rd_occ = 0;       // tracked reads outstanding
  int   wr_occ = 0;
  int   burst_bytes[int]; // bytes of data burst n
  int   aw_n = 0;
  int   wb_n = 0;
  int   wacc = 0;         // bytes of the data burst in progress
  int   e_fifo = 0;       // early bursts held (doc/axi_tracker.rst, W_EARLY bound)
  int   e_lost = 0;       // early bursts past the bound
  int   n_lost = 0;       // writes that report 0 bytes for it

  // untracked-ID table and overflow count per direction (doc/axi_tracker.rst, Full table
  // and untracked transactions): the classification of responses without a tracked entry
  int ut_cnt[2][int];  // ID -> untracked transactions counted for it
  int ut_ovf[2];       // untracked transactions without an ID entry
  int n_ovf = 0;       // starts that went to the overflow count

  // decision for an untracked start, on the table as it was before this cycle's events
  typedef enum int {
    UT_INC,
    UT_NEW,
    UT_OVF
  } ut_dec_e;

  function automatic ut_dec_e ut_decide(int d, int id);
    if (ut_cnt[d].exists(id)) return UT_INC;
    if (ut_cnt[d].num() < UT_N) return UT_NEW;
    return UT_OVF;
  endfunction

  function automatic void ut_apply(int d, int id, ut_dec_e dec);
    if (dec == UT_OVF) begin
      ut_ovf[d]++;
      n_ovf++;
    end else if (ut_cnt[d].exists(id)) ut_cnt[d][id]++;
    else ut_cnt[d][id] = 1;
  endfunction

  // an untracked completion of ID id
  function automatic void ut_done(int d, int id);
    if (ut_cnt[d].exists(id)) begin
      ut_cnt[d][id]--;
      if (ut_cnt[d][id] == 0) ut_cnt[d].delete(id);
    end else if (ut_ovf[d] > 0) begin
      ut_ovf[d]--;
    end
  endfunction

  // a response of ID id with no tracked entry at the head of its ID belongs to an untracked
  // transaction (else it is an orphan)
  function automatic bit ut_takes(int d, int id, ref ent_t q[int][$]);
    bit trk_younger = 0;
    if (q.exists(id)) foreach (q[id][i]) if (q[id][i].tracked) trk_younger = 1;
    return trk_younger || ut_cnt[d].exists(id) || (ut_ovf[d] > 0);
  endfunction

  // model one capture-output cycle (cycle c at the capture output, events at c + TRK_LAT)
  task automatic model_cycle(int c, bit ar, axi_txn_t art, bit r, int rid, int rresp, bit rlast,
                             bit aw, axi_txn_t awt, bit w, int wbytes, bit wlast, bit b, int bid,
                             int bresp);
    int e;
    int occ_r;
    int occ_w;
    bit trk;
    bit ovf_r;
    bit ovf_w;
    ut_dec_e dec_r;
    ut_dec_e dec_w;
    bit early_before;
    int push_fifo;
    int push_lost;
    e = c + TRK_LAT;
    occ_r = rd_occ;  // tables before this cycle's events
    occ_w = wr_occ;
    ovf_r = (ut_ovf[0] > 0);
    ovf_w = (ut_ovf[1] > 0);
    if (ar) dec_r = ut_decide(0, int'(art.id));
    if (aw) dec_w = ut_decide(1, int'(awt.id));
    // R beat: the oldest outstanding read of its ID (an R never answers an AR of its cycle)
    if (r) begin
      if (rd_id_q.exists(rid) && rd_id_q[rid].size() > 0 && rd_id_q[rid][0].tracked) begin
        rd_id_q[rid][0].bytes += lanes(rd_id_q[rid][0].txn, rd_id_q[rid][0].beats);
        if (rd_id_q[rid][0].resp == 0) rd_id_q[rid][0].resp = rresp;
        rd_id_q[rid][0].beats++;
        if (rlast) begin
          exp_rd[e] = '{
            1,
            rd_id_q[rid][0].txn,
            rd_id_q[rid][0].bytes,
            rd_id_q[rid][0].resp,
            c - rd_id_q[rid][0].t0
          };
          rd_occ--;
          void'(rd_id_q[rid].pop_front());
        end
      end else begin
        if (ut_takes(0, rid, rd_id_q)) begin
          if (rlast) ut_done(0, rid);
        end else begin
          exp_ro[e] = 1;
        end
        if (rd_id_q.exists(rid) && rd_id_q[rid].size() > 0) begin
          rd_id_q[rid][0].beats++;
          if (rlast) void'(rd_id_q[rid].pop_front());
        end
      end
    end
    if (ar) begin
      trk = (occ_r < MAX_OUTSTANDING) && !ovf_r;
      if (!trk) ut_apply(0, int'(art.id), dec_r);
      exp_rs[e] = '{1, art, trk};
      rd_id_q[int'(art.id)].push_back('{trk, art, c, 0, 0, 0, 0});
      if (trk) rd_occ++;
    end
    exp_rocc[e] = rd_occ;
    // with untracked reads in the overflow count the level is approximate (known issues):
    // not compared then
    exp_ropen[e] = 0;
    if (ut_ovf[0] > 0 || ovf_r) ropen_skip[e] = 1;
    foreach (rd_id_q[id]) if (rd_id_q[id].size() > 0 && rd_id_q[id][0].beats > 0) exp_ropen[e] = 1;
    // W data bursts, in AW order
    if (w) w_in_burst = !wlast;
    exp_wopen[e] = w_in_burst;
    // a burst that ends before its AW is held while the bound allows (an AW of the same
    // cycle that takes a held burst makes room), else it is past the bound and its write
    // reports 0 bytes; an AW takes the oldest early burst
    early_before = (wb_n > aw_n);
    push_fifo = 0;
    push_lost = 0;
    if (w) begin
      wacc += wbytes;
      if (wlast) begin
        burst_bytes[wb_n] = wacc;
        if ((aw_n < wb_n) || (aw_n == wb_n && !aw)) begin
          if (e_lost == 0 && (e_fifo < W_EARLY || (aw && early_before && e_fifo > 0))) begin
            push_fifo = 1;
          end else begin
            push_lost = 1;
            burst_bytes[wb_n] = 0;
            n_lost++;
          end
        end
        wb_n++;
        wacc = 0;
      end
    end
    if (aw && early_before) begin
      if (e_fifo > 0) e_fifo--;
      else e_lost--;
    end
    e_fifo += push_fifo;
    e_lost += push_lost;
    // B: the oldest outstanding write of its ID
    if (b) begin
      if (wr_id_q.exists(bid) && wr_id_q[bid].size() > 0 && wr_id_q[bid][0].tracked) begin
        exp_wd[e] = '{
          1,
          wr_id_q[bid][0].txn,
          burst_bytes[wr_id_q[bid][0].seq],
          bresp,
          c - wr_id_q[bid][0].t0
        };
        wr_occ--;
        void'(wr_id_q[bid].pop_front());
      end else begin
        if (ut_takes(1, bid, wr_id_q)) ut_done(1, bid);
        else exp_wo[e] = 1;
        if (wr_id_q.exists(bid) && wr_id_q[bid].size() > 0) void'(wr_id_q[bid].pop_front());
      end
    end
    if (aw) begin
      trk = (occ_w < MAX_OUTSTANDING) && !ovf_w;
      if (!trk) ut_apply(1, int'(awt.id), dec_w);
      exp_ws[e] = '{1, awt, trk};
      wr_id_q[int'(awt.id)].push_back('{trk, awt, c, 0, 0, 0, aw_n});
      if (trk) wr_occ++;
      aw_n++;
    end
    exp_wocc[e] = wr_occ;
  endtask

  // ---------------------------------------------------------------------------------------
  // Compare the outputs in every cycle
  // ---------------------------------------------------------------------------------------
  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cyc, what);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      start_t es;
      done_t  ed;
      es = exp_rs.exists(cyc) ? exp_rs[cyc] : '{0, '0, 0};
      if (evt.rd_start_valid !== es.valid) fail("rd_start_valid");
      else if (es.valid && (evt.rd_start_txn !== es.txn || evt.rd_start_tracked !== es.tracked))
        fail($sformatf("rd_start fields: tracked %0d exp %0d", evt.rd_start_tracked, es.tracked));
      if (es.valid && !es.tracked) n_untrk++;
      es = exp_ws.exists(cyc) ? exp_ws[cyc] : '{0, '0, 0};
      if (evt.wr_start_valid !== es.valid) fail("wr_start_valid");
      else if (es.valid && (evt.wr_start_txn !== es.txn || evt.wr_start_tracked !== es.tracked))
        fail("wr_start fields");
      ed = exp_rd.exists(cyc) ? exp_rd[cyc] : '{0, '0, 0, 0, 0};
      if (evt.rd_done_valid !== ed.valid) fail("rd_done_valid");
      else if (ed.valid) begin
        n_rdone++;
        if (evt.rd_done_txn !== ed.txn) fail("rd_done_txn");
        if (int'(evt.rd_done_bytes) != ed.bytes)
          fail($sformatf(
               "rd_done_bytes %0d exp %0d (size %0d burst %0d len %0d addr %h)",
               evt.rd_done_bytes,
               ed.bytes,
               ed.txn.size,
               ed.txn.burst,
               ed.txn.len,
               ed.txn.addr[5:0]
               ));
        if (int'(evt.rd_done_resp) != ed.resp) fail("rd_done_resp");
        if (int'(evt.rd_done_lat) != ed.lat)
          fail($sformatf("rd_done_lat %0d exp %0d", evt.rd_done_lat, ed.lat));
      end
      ed = exp_wd.exists(cyc) ? exp_wd[cyc] : '{0, '0, 0, 0, 0};
      if (evt.wr_done_valid !== ed.valid) fail("wr_done_valid");
      else if (ed.valid) begin
        n_wdone++;
        if (evt.wr_done_txn !== ed.txn) fail("wr_done_txn");
        if (int'(evt.wr_done_bytes) != ed.bytes)
          fail($sformatf("wr_done_bytes %0d exp %0d", evt.wr_done_bytes, ed.bytes));
        if (int'(evt.wr_done_resp) != ed.resp) fail("wr_done_resp");
        if (int'(evt.wr_done_lat) != ed.lat)
          fail($sformatf("wr_done_lat %0d exp %0d", evt.wr_done_lat, ed.lat));
      end
      if (evt.rd_orphan !== (exp_ro.exists(cyc) ? 1'b1 : 1'b0)) fail("rd_orphan");
      if (evt.wr_orphan !== (exp_wo.exists(cyc) ? 1'b1 : 1'b0)) fail("wr_orphan");
      if (evt.rd_orphan || evt.wr_orphan) n_orph++;
      if (exp_rocc.exists(cyc) && int'(evt.rd_occ) != exp_rocc[cyc])
        fail($sformatf("rd_occ %0d exp %0d", evt.rd_occ, exp_rocc[cyc]));
      if (exp_ropen.exists(cyc) && !ropen_skip.exists(cyc) && evt.rd_burst_open !== exp_ropen[cyc])
        fail($sformatf("rd_burst_open %0d", evt.rd_burst_open));
      if (exp_wopen.exists(cyc) && evt.wr_burst_open !== exp_wopen[cyc])
        fail($sformatf("wr_burst_open %0d", evt.wr_burst_open));
      if (exp_wocc.exists(cyc) && int'(evt.wr_occ) != exp_wocc[cyc])
        fail($sformatf("wr_occ %0d exp %0d", evt.wr_occ, exp_wocc[cyc]));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Traffic at the pins: master and slave behaviour, sampled at each rising edge
  // ---------------------------------------------------------------------------------------
  typedef struct {
    axi_txn_t txn;
    int       beats_left;
    int       n;
  } rd_out_t;

  rd_out_t  rd_out[$];      // reads accepted, in AR order
  axi_txn_t wr_list[$];     // writes generated, in order
  int       wr_aw_idx = 0;  // next write to send on AW
  int       wr_w_idx = 0;   // write whose data burst is on W
  int       wr_w_beat = 0;
  bit       wr_aw_done[int];
  bit       wr_w_done[int];
  bit       wr_b_done[int];
  int       wr_total = 0;

  int n_ids = 4;  // IDs the master uses
  bit orphans = 1;  // inject orphan R beats (+orphans=0: none)
  int min_done = 50;  // reads and writes that must complete tracked

  function automatic axi_txn_t rand_txn();
    axi_txn_t t;
    t.id    = AXI_ID_W'($urandom_range(0, n_ids - 1));
    t.size  = AXI_SIZE_W'($urandom_range(0, 3));
    t.burst = AXI_BURST_W'($urandom_range(0, 2));
    if (t.burst == AXI_BURST_WRAP) begin
      t.len  = AXI_LEN_W'((1 << $urandom_range(1, 3)) - 1);
      t.addr = {AXI_ADDR_W'($urandom) >> t.size} << t.size;
    end else begin
      t.len  = AXI_LEN_W'($urandom_range(0, 9));
      t.addr = AXI_ADDR_W'({$urandom, $urandom});
      if (t.burst == AXI_BURST_INCR) begin
        // stay inside a 4 KiB page
        t.addr[11:0] = 12'($urandom_range(0, 1024));
      end
    end
    t.lock  = 1'($urandom);
    t.cache = AXI_CACHE_W'($urandom);
    t.prot  = AXI_PROT_W'($urandom);
    t.qos   = AXI_QOS_W'($urandom);
    return t;
  endfunction

  int cycles = 4000;
  int max_out = 6;  // reads and writes the master keeps outstanding (beyond MAX: untracked)
  int wlead = 3;    // data bursts the master may send ahead of their AW
  int aw_div = 3;   // the master offers an AW in one cycle out of aw_div + 1

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("max_out=%d", max_out));
    void'($value$plusargs("wlead=%d", wlead));
    void'($value$plusargs("n_ids=%d", n_ids));
    void'($value$plusargs("orphans=%d", orphans));
    void'($value$plusargs("min_done=%d", min_done));
    void'($value$plusargs("aw_div=%d", aw_div));
    void'($urandom(seed));
    pins.arvalid = 0;
    pins.awvalid = 0;
    pins.wvalid = 0;
    pins.rvalid = 0;
    pins.bvalid = 0;
    pins.arready = 0;
    pins.awready = 0;
    pins.wready = 0;
    pins.rready = 0;
    pins.bready = 0;
    for (int i = 0; i < 4000; i++) wr_list.push_back(rand_txn());
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    en = 1'b1;
  end

  // per-cycle stimulus and model update, on the falling edge (pins stable at the rising edge)
  int          cur_rd = -1;        // index in rd_out of the read whose beat is on R
  int          cur_b = -1;         // write whose B is on the B channel
  bit cap_ar, cap_r, cap_aw, cap_w, cap_b;
  axi_txn_t cap_art, cap_awt;
  int cap_rid, cap_rresp, cap_bid, cap_bresp, cap_wbytes;
  bit cap_rlast, cap_wlast;
  int hist_c[$];

  always @(negedge clk) begin
    if (rst_n && en) begin
      // handshakes of the rising edge just past: the capture output shows them now
      bit ar, r, aw, w, b;
      ar = pins.arvalid && pins.arready;
      r  = pins.rvalid && pins.rready;
      aw = pins.awvalid && pins.awready;
      w  = pins.wvalid && pins.wready;
      b  = pins.bvalid && pins.bready;
      model_cycle(cyc, ar, axi_txn_t'({
                  pins.arid,
                  pins.araddr,
                  pins.arlen,
                  pins.arsize,
                  pins.arburst,
                  pins.arlock,
                  pins.arcache,
                  pins.arprot,
                  pins.arqos
                  }), r, int'(pins.rid), int'(pins.rresp), pins.rlast, aw, axi_txn_t'({
                  pins.awid,
                  pins.awaddr,
                  pins.awlen,
                  pins.awsize,
                  pins.awburst,
                  pins.awlock,
                  pins.awcache,
                  pins.awprot,
                  pins.awqos
                  }), w, $countones(pins.wstrb), pins.wlast, b, int'(pins.bid), int'(pins.bresp));
      // slave and master state after the handshakes
      if (ar)
        rd_out.push_back('{
                         axi_txn_t
                         '(
                         {
                           pins.arid,
                           pins.araddr,
                           pins.arlen,
                           pins.arsize,
                           pins.arburst,
                           pins.arlock,
                           pins.arcache,
                           pins.arprot,
                           pins.arqos
                         }
                         ),
                         int'(pins.arlen) + 1, 0});
      if (r && cur_rd >= 0) begin
        rd_out[cur_rd].beats_left--;
        if (rd_out[cur_rd].beats_left == 0) rd_out.delete(cur_rd);
        cur_rd = -1;
      end else if (r) begin
        cur_rd = -1;  // orphan beat sent
      end
      if (aw) begin
        wr_aw_done[wr_aw_idx] = 1;
        wr_aw_idx++;
      end
      if (w) begin
        wr_w_beat++;
        if (pins.wlast) begin
          wr_w_done[wr_w_idx] = 1;
          wr_w_idx++;
          wr_w_beat = 0;
        end
      end
      if (b) begin
        if (cur_b >= 0) wr_b_done[cur_b] = 1;
        cur_b = -1;
      end
    end
    if (rst_n && en) begin
      // master: AR
      if (!pins.arvalid || pins.arready) begin
        pins.arvalid = 0;
        if (rd_out.size() < max_out && $urandom_range(0, 3) == 0) begin
          axi_txn_t t;
          t = rand_txn();
          {pins.arid, pins.araddr, pins.arlen, pins.arsize, pins.arburst, pins.arlock,
           pins.arcache, pins.arprot, pins.arqos} = t;
          pins.arvalid = 1;
        end
      end
      pins.arready = 1'($urandom_range(0, 2) != 0);
      // slave: R, oldest read of a random ID, beats interleaved across IDs
      if (!pins.rvalid || pins.rready) begin
        pins.rvalid = 0;
        if (rd_out.size() > 0 && $urandom_range(0, 2) != 0) begin
          int pick;
          pick = $urandom_range(0, rd_out.size() - 1);
          // in order within an ID: the oldest read of that ID
          for (int i = 0; i < pick; i++) begin
            if (rd_out[i].txn.id == rd_out[pick].txn.id) begin
              pick = i;
              break;
            end
          end
          cur_rd = pick;
          pins.rvalid = 1;
          pins.rid = rd_out[pick].txn.id;
          pins.rlast = (rd_out[pick].beats_left == 1);
          pins.rresp = ($urandom_range(0, 9) == 0) ? AXI_RESP_W'($urandom_range(1, 3)) : '0;
          pins.rdata = {$urandom, $urandom};
        end else if (orphans && $urandom_range(0, 400) == 0) begin
          // orphan: an ID with no read outstanding
          pins.rvalid = 1;
          pins.rid = 8'h80;
          pins.rlast = 1;
          pins.rresp = '0;
          cur_rd = -1;
        end
      end
      pins.rready = 1'($urandom_range(0, 3) != 0);
      // master: AW, in order; W bursts in the same order, up to three bursts ahead
      if (!pins.awvalid || pins.awready) begin
        pins.awvalid = 0;
        if (wr_aw_idx < wr_list.size() && wr_aw_idx < wr_w_idx + 6 &&
            wr_aw_idx - wr_b_done.size() < max_out &&
            $urandom_range(
            0, aw_div
          ) == 0) begin
          {pins.awid, pins.awaddr, pins.awlen, pins.awsize, pins.awburst, pins.awlock,
           pins.awcache, pins.awprot, pins.awqos} = wr_list[wr_aw_idx];
          pins.awvalid = 1;
        end
      end
      pins.awready = 1'($urandom_range(0, 2) != 0);
      if (!pins.wvalid || pins.wready) begin
        pins.wvalid = 0;
        if (wr_w_idx < wr_list.size() && wr_w_idx < wr_aw_idx + wlead && $urandom_range(
            0, 2
          ) != 0) begin
          pins.wvalid = 1;
          pins.wlast = (wr_w_beat == int'(wr_list[wr_w_idx].len));
          pins.wstrb = AXI_STRB_W'($urandom);
          pins.wdata = {$urandom, $urandom};
        end
      end
      pins.wready = 1'($urandom_range(0, 2) != 0);
      // slave: B for a write with address and data done, oldest of its ID
      if (!pins.bvalid || pins.bready) begin
        pins.bvalid = 0;
        if ($urandom_range(0, 2) == 0) begin
          for (int i = 0; i < wr_aw_idx; i++) begin
            if (!wr_b_done.exists(i) && wr_w_done.exists(i) && wr_aw_done.exists(i)) begin
              bit older;
              older = 0;
              for (int j = 0; j < i; j++) begin
                if (!wr_b_done.exists(j) && wr_list[j].id == wr_list[i].id) older = 1;
              end
              if (!older) begin
                cur_b = i;
                pins.bvalid = 1;
                pins.bid = wr_list[i].id;
                pins.bresp = ($urandom_range(0, 9) == 0) ? AXI_RESP_W'(2) : '0;
                break;
              end
            end
          end
        end
      end
      pins.bready = 1'($urandom_range(0, 3) != 0);
    end
  end

  always @(posedge clk) begin
    if (rst_n) cyc <= cyc + 1;
  end

  // capture-output cycle numbering: a pin handshake at rising edge e is at the capture
  // output in the cycle after e; the model numbers it c = cyc at the falling edge after e
  // and its events are expected TRK_LAT cycles later at a rising edge's sample.
  initial begin
    wait (rst_n);
    repeat (cycles) @(posedge clk);
    repeat (20) @(posedge clk);
    $display("FIGURE tap_smoke reads %0d writes %0d untracked %0d orphans %0d past-bound %0d",
             n_rdone, n_wdone, n_untrk, n_orph, n_lost);
    $display("FIGURE tap_smoke starts into the untracked overflow count %0d", n_ovf);
    if (errors == 0 && n_rdone >= min_done && n_wdone >= min_done) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
