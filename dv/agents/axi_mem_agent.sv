// axi_mem_agent: AXI4 slave memory answering a write master on the slave side of an
// idl_axi_if (the memory sink's m_axi_* ports in tb_dts), clocked and reset through a
// clk_rst_if. A byte-addressed memory (associative array) takes every strobed byte of every
// beat whose burst is answered OKAY (also of failing bursts with write_on_error set).
// Timing: run() wakes right after each rising edge, reads the handshakes of the cycle that
// ended (valid and the agent's own ready as they were before the edge), then drives its next
// outputs with nonblocking assignments, so the master samples stable values at the next edge.
// Cycle numbers count those edges (cyc); a handshake gets the number of its edge.
// Ready: AWREADY and WREADY each low in a fixed stall window (the first *_stall_len cycles of
// every *_stall_period cycles) and otherwise high with probability *_ready_pct.
// Write data may come before its address (AXI4): beats wait in order for the next AW.
// Response: BVALID rises so that the B handshake can happen at the earliest b_lat cycles after
// the later of the last beat and the AW handshake; b_lat is b_lat_min, or drawn from
// b_lat_min..b_lat_max per burst. In order by default; with reorder set, the due response
// with the earliest due cycle goes first, never ahead of an older burst of the same ID.
// Errors: SLVERR or DECERR on chosen bursts, by burst number (err_at_num) or by address range
// (add_err_range); the response is fixed at the AW handshake.
// Records: every burst (axi_burst_rec), the cycle of every WVALID && WREADY beat (wbeat_cyc)
// and counters. A read request (ARVALID) or a bad WLAST ends the test with TEST FAILED.
class axi_mem_agent;
  localparam int unsigned AW_W = idl_pkg::AXI_ADDR_W;
  localparam int unsigned DW = idl_pkg::AXI_DATA_W;
  localparam int unsigned SW = idl_pkg::AXI_STRB_W;
  localparam int unsigned IW = idl_pkg::AXI_ID_W;
  localparam int unsigned RESP_W = idl_pkg::AXI_RESP_W;

  typedef logic [AW_W-1:0] addr_t;

  // An error rule by address: bursts touching [lo, hi] get resp.
  typedef struct {
    addr_t                         lo;
    addr_t                         hi;
    logic [RESP_W-1:0]             resp;
  } err_range_t;

  virtual idl_axi_if vif;
  virtual clk_rst_if cvif;
  string             name = "axi_mem_agent";

  // Knobs
  int unsigned aw_ready_pct = 100;   // probability (0..100) of AWREADY outside a stall window
  int unsigned aw_stall_period = 0;  // fixed stalls: period in cycles (0: none)
  int unsigned aw_stall_len = 0;     // fixed stalls: low cycles at the start of each period
  int unsigned w_ready_pct = 100;    // the same for WREADY
  int unsigned w_stall_period = 0;
  int unsigned w_stall_len = 0;
  int unsigned b_lat_min = 40;       // response latency in cycles (at least 1)
  int unsigned b_lat_max = 40;       // above b_lat_min: random latency per burst
  bit          reorder = 0;          // out-of-order responses where IDs allow
  bit          write_on_error = 0;   // failing bursts also write the memory
  logic [RESP_W-1:0] err_at_num[int unsigned];  // burst number -> response
  err_range_t  err_ranges[$];
  bit          verbose = 0;

  // Memory
  byte unsigned mem[addr_t];

  // Records
  axi_burst_rec bursts[$];           // every burst since clear(), AW order
  longint       wbeat_cyc[$];        // cycle of every WVALID && WREADY beat since clear()
  longint       cyc;                 // rising edges seen
  int unsigned  n_aw;                // AW handshakes since clear()
  int unsigned  n_wbeats;            // W handshakes since clear()
  int unsigned  n_b;                 // B handshakes since clear()
  int unsigned  n_err_resp;          // B handshakes with SLVERR or DECERR since clear()
  int unsigned  n_wvalid_cycles;     // cycles with WVALID high since clear()
  int unsigned  n_aborted;           // bursts cut by reset
  int unsigned  max_outstanding;     // most AW handshakes without their B handshake
  int unsigned  n_resets;            // resets seen while running
  protected int unsigned n_out;      // AW handshakes without their B handshake
  axi_mem_cov   cov;                 // covergroups of the bursts, responses and resets

  // Channel state
  protected int unsigned pend_w[$];  // bursts with AW taken and data incomplete (index)
  protected logic [DW-1:0] early_data[$];  // beats that came before their AW
  protected logic [SW-1:0] early_strb[$];
  protected bit            early_last[$];
  protected longint        early_cyc[$];
  protected int unsigned   resp_q[$];  // bursts with all data, waiting for B (index)
  protected bit            aw_rdy;
  protected bit            w_rdy;
  protected bit            b_vld;
  protected int unsigned   b_idx;
  protected bit            in_reset;
  protected bit            aw_seen;    // AWVALID seen high, its handshake not yet
  protected longint        aw_since;   // first edge at which that AWVALID was seen
  protected bit [31:0]     rng_state;

  function new(virtual idl_axi_if vif_i, virtual clk_rst_if cvif_i, int unsigned seed = 1);
    cov = new();
    vif       = vif_i;
    cvif      = cvif_i;
    rng_state = (seed == 0) ? 32'h2545_f491 : seed;
    cyc       = 0;
    in_reset  = 1;
    clear();
  endfunction

  // xorshift32: deterministic and fast, independent of the simulator's seed.
  protected function int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  protected function int unsigned rand_range(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + (rand32() % (hi - lo + 1));
  endfunction

  function void fail(string why);
    $display("TEST FAILED: %s: %s (cycle %0d, time %0t)", name, why, cyc, $time);
    $fatal(1);
  endfunction

  // Forgets the records and the error rules (not the memory); call between captures, with
  // no burst in flight.
  function void clear();
    if (pend_w.size() != 0 || resp_q.size() != 0 || b_vld || early_data.size() != 0)
      fail("clear() with a burst in flight");
    bursts.delete();
    wbeat_cyc.delete();
    err_at_num.delete();
    err_ranges.delete();
    n_aw            = 0;
    n_wbeats        = 0;
    n_b             = 0;
    n_err_resp      = 0;
    n_wvalid_cycles = 0;
    n_aborted       = 0;
    max_outstanding = n_out;
  endfunction

  function void clear_mem();
    mem.delete();
  endfunction

  function void add_err_range(addr_t lo, addr_t hi, logic [RESP_W-1:0] resp);
    err_range_t r;
    r.lo   = lo;
    r.hi   = hi;
    r.resp = resp;
    err_ranges.push_back(r);
  endfunction

  // Drives the slave outputs idle (call once at time 0).
  function void init();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
    vif.arready <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
    aw_rdy = 0;
    w_rdy  = 0;
    b_vld  = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Memory access for the checks
  // ---------------------------------------------------------------------------------------
  function bit written(addr_t a);
    return mem.exists(a);
  endfunction

  function byte unsigned rd8(addr_t a);
    return mem.exists(a) ? mem[a] : 8'h00;
  endfunction

  function logic [63:0] rd64(addr_t a);
    logic [63:0] d;
    for (int k = 0; k < 8; k++) d[8*k+:8] = rd8(a + addr_t'(k));
    return d;
  endfunction

  // Appends n bytes from address a to q.
  function void get_bytes(addr_t a, int unsigned n, ref byte unsigned q[$]);
    for (int unsigned i = 0; i < n; i++) q.push_back(rd8(a + addr_t'(i)));
  endfunction

  // Bytes written in [a, a + n).
  function int unsigned count_written(addr_t a, int unsigned n);
    int unsigned k;
    k = 0;
    for (int unsigned i = 0; i < n; i++) if (mem.exists(a + addr_t'(i))) k++;
    return k;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------------------
  // W handshakes at cycles from <= c < to.
  function int unsigned beats_between(longint from, longint to);
    int unsigned k;
    k = 0;
    foreach (wbeat_cyc[i]) if (wbeat_cyc[i] >= from && wbeat_cyc[i] < to) k++;
    return k;
  endfunction

  // Bursts issued (AW taken) and not yet answered (B taken), reset-aborted ones excluded.
  function int unsigned outstanding();
    return n_out;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Channel model
  // ---------------------------------------------------------------------------------------
  protected function logic [RESP_W-1:0] resp_for(axi_burst_rec b);
    addr_t last_a;
    if (err_at_num.exists(b.num)) return err_at_num[b.num];
    last_a = b.lane_addr(b.beats() - 1, SW - 1);
    foreach (err_ranges[i])
    if (b.addr <= err_ranges[i].hi && last_a >= err_ranges[i].lo) return err_ranges[i].resp;
    return idl_pkg::AXI_RESP_OKAY;
  endfunction

  protected function bit ready_now(int unsigned pct, int unsigned period, int unsigned len);
    if (period != 0 && (cyc % period) < len) return 0;
    if (pct >= 100) return 1;
    return rand_range(1, 100) <= pct;
  endfunction

  // Adds one beat to burst b; writes the memory unless the burst fails.
  protected function void add_beat(axi_burst_rec b, logic [DW-1:0] d, logic [SW-1:0] s, bit l,
                                   longint c);
    int unsigned k;
    k = b.data.size();
    if (k >= b.beats())
      fail($sformatf("beat %0d of a %0d-beat burst (%s)", k + 1, b.beats(), b.sprint()));
    b.data.push_back(d);
    b.strb.push_back(s);
    b.last.push_back(l);
    b.beat_cyc.push_back(c);
    if (l != (k + 1 == b.beats()))
      fail($sformatf("WLAST %0d on beat %0d of %0d (%s)", l, k + 1, b.beats(), b.sprint()));
    if (b.resp == idl_pkg::AXI_RESP_OKAY || write_on_error) begin
      for (int unsigned ln = 0; ln < SW; ln++) if (s[ln]) mem[b.lane_addr(k, ln)] = d[8*ln+:8];
    end
    if (k + 1 == b.beats()) begin
      longint done_c;
      done_c = (c > b.aw_cyc) ? c : b.aw_cyc;
      b.data_done = 1;
      b.due = done_c + rand_range(b_lat_min < 1 ? 1 : b_lat_min, b_lat_max);
    end
  endfunction

  protected function void take_aw();
    axi_burst_rec b;
    int unsigned idx;
    b        = new();
    b.num    = n_aw;
    b.id     = vif.awid;
    b.addr   = vif.awaddr;
    b.len    = vif.awlen;
    b.size   = vif.awsize;
    b.burst  = vif.awburst;
    b.lock   = vif.awlock;
    b.cache  = vif.awcache;
    b.prot   = vif.awprot;
    b.qos    = vif.awqos;
    b.aw_cyc = cyc;
    b.aw_valid_cyc = aw_seen ? aw_since : cyc;
    b.resp   = resp_for(b);
    n_aw++;
    n_out++;
    if (n_out > max_outstanding) max_outstanding = n_out;
    bursts.push_back(b);
    idx = bursts.size() - 1;
    if (verbose) $display("%0t %s: AW %s", $time, name, b.sprint());
    // Beats that came first belong to this burst, in order.
    while (early_data.size() != 0 && !b.data_done) begin
      add_beat(b, early_data[0], early_strb[0], early_last[0], early_cyc[0]);
      void'(early_data.pop_front());
      void'(early_strb.pop_front());
      void'(early_last.pop_front());
      void'(early_cyc.pop_front());
    end
    if (b.data_done) resp_q.push_back(idx);
    else pend_w.push_back(idx);
  endfunction

  protected function void take_w();
    n_wbeats++;
    wbeat_cyc.push_back(cyc);
    if (pend_w.size() == 0) begin
      if (early_data.size() >= 256) fail("256 write beats without a write address");
      early_data.push_back(vif.wdata);
      early_strb.push_back(vif.wstrb);
      early_last.push_back(vif.wlast);
      early_cyc.push_back(cyc);
      return;
    end
    add_beat(bursts[pend_w[0]], vif.wdata, vif.wstrb, vif.wlast, cyc);
    if (bursts[pend_w[0]].data_done) resp_q.push_back(pend_w.pop_front());
  endfunction

  // Chooses the next response to offer (index into resp_q), or -1. A response may be offered
  // in the cycle before its due edge.
  protected function int pick_resp();
    int best;
    best = -1;
    foreach (resp_q[i]) begin
      axi_burst_rec b;
      bit older_same_id;
      b = bursts[resp_q[i]];
      if (!reorder) return (b.due <= cyc + 1) ? i : -1;
      if (b.due > cyc + 1) continue;
      older_same_id = 0;
      for (int j = 0; j < i; j++) if (bursts[resp_q[j]].id == b.id) older_same_id = 1;
      if (older_same_id) continue;
      if (best < 0 || b.due < bursts[resp_q[best]].due) best = i;
    end
    return best;
  endfunction

  protected function void do_reset();
    if (!in_reset) cov.cg_reset.sample(n_out);  // bursts outstanding as the reset begins
    foreach (bursts[i]) begin
      if (bursts[i].b_cyc < 0 && !bursts[i].aborted) begin
        bursts[i].aborted = 1;
        n_aborted++;
      end
    end
    n_out = 0;
    pend_w.delete();
    resp_q.delete();
    early_data.delete();
    early_strb.delete();
    early_last.delete();
    early_cyc.delete();
    if (!in_reset) n_resets++;
    aw_seen = 0;
    in_reset = 1;
    aw_rdy = 0;
    w_rdy = 0;
    b_vld = 0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.bvalid  <= 1'b0;
  endfunction

  // One cycle: the handshakes at the edge just seen, then the outputs for the next cycle.
  protected function void step();
    bit aw_hs;
    bit w_hs;
    bit b_hs;
    if (vif.arvalid === 1'b1) fail($sformatf("read request, ARADDR %010h", vif.araddr));
    aw_hs = aw_rdy && (vif.awvalid === 1'b1);
    w_hs  = w_rdy && (vif.wvalid === 1'b1);
    b_hs  = b_vld && (vif.bready === 1'b1);
    if (vif.wvalid === 1'b1) n_wvalid_cycles++;
    if (vif.awvalid === 1'b1 && !aw_seen) begin
      aw_seen  = 1;
      aw_since = cyc;
    end
    if (aw_hs) begin
      take_aw();
      aw_seen = 0;
    end
    if (w_hs) take_w();
    if (b_hs) begin
      axi_burst_rec b;
      b = bursts[b_idx];
      b.b_cyc = cyc;
      n_b++;
      n_out--;
      cov.cg_burst.sample(b.beats(), 8'(b.strb[b.strb.size()-1]));
      if (b.resp != idl_pkg::AXI_RESP_OKAY) begin
        cov.cg_err.sample(b.resp, n_out, n_err_resp);
        n_err_resp++;
      end
      if (verbose) $display("%0t %s: B %s", $time, name, b.sprint());
      b_vld = 0;
    end
    aw_rdy = ready_now(aw_ready_pct, aw_stall_period, aw_stall_len);
    w_rdy  = ready_now(w_ready_pct, w_stall_period, w_stall_len);
    if (!b_vld) begin
      int k;
      k = pick_resp();
      if (k >= 0) begin
        b_idx = resp_q[k];
        resp_q.delete(k);
        b_vld = 1;
        vif.bid   <= bursts[b_idx].id;
        vif.bresp <= bursts[b_idx].resp;
      end
    end
    vif.awready <= aw_rdy;
    vif.wready  <= w_rdy;
    vif.bvalid  <= b_vld;
  endfunction

  task run();
    forever begin
      @(posedge cvif.clk);
      cyc++;
      if (cvif.rst_n !== 1'b1) begin
        do_reset();
        continue;
      end
      in_reset = 0;
      step();
    end
  endtask
endclass
