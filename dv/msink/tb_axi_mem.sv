// tb_axi_mem: self-test of the memory-sink slave agent (axi_mem_agent) and of the write-master
// checker (idl_m_axi_chk), with no design: a write master in this module issues random legal
// AXI4 bursts (INCR, 8-byte beats, 1 to 16 beats within a 4 KiB page, full strobes but 0x0F on
// some last beats, no bubble inside a burst, at most four outstanding), with W
// data up to one burst ahead of its address when +W_FIRST=1, and random BREADY.
// Checks: each response's ID and code against the bursts issued and the errors the test chose
// (same-ID responses in issue order); the agent's memory equal to a reference memory that
// takes every beat of the bursts answered OKAY; response latency at least the programmed
// minimum, and exactly max(done + latency, previous B + 1) with a fixed latency, in-order
// responses and BREADY high; no handshake inside a fixed stall window; the agent's burst
// records and beat count against what was driven; with +REORDER=1 and random latency at
// least one response overtakes an older one of another ID.
// +TEST=basic|stall|ooo|err|reset, +BURSTS=<n>, +SEED=<n>, a cycle watchdog. By hand,
// +FAULT=wlast|strb|out|4k makes the master break one rule (WLAST a beat early, a partial
// strobe inside a burst, a fifth outstanding burst, a burst across 4 KiB), so the checker's
// assertion can be seen to fire; such runs fail and are not in tests.list.
// Prints TEST PASSED as the last line before $finish.
// The configuration parameters are taken (the runner passes them) but not used: the agent
// and the checker have the same AXI widths in every configuration.
module tb_axi_mem #(
  parameter int unsigned NUM_CORES       = 4,
  parameter int unsigned RETIRE_WIDTH    = 2,
  parameter int unsigned NUM_TAPS        = 4,
  parameter int unsigned MAX_OUTSTANDING = 16,
  parameter int unsigned DICT_ENTRIES    = 16,
  parameter int unsigned FUNNEL_W        = 64,
  parameter int unsigned SINK_BYTES      = 32768,
  parameter int unsigned HIST_BINS       = 16,
  parameter int unsigned TP_MAX_W        = 16,     // release 2 (unused here)
  parameter int unsigned DTRACE          = 1,      // release 2 (unused here)
  parameter int unsigned TS_LINK         = 1,      // release 2 (unused here)
  parameter int unsigned AUTH            = 1       // release 2 (unused here)
);
  import idl_pkg::*;

  localparam int unsigned MAX_OUT = 4;
  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned NB = AXI_STRB_W;  // bytes per beat

  typedef logic [AXI_ADDR_W-1:0] addr_t;

  logic clk;
  logic rst_n;
  longint cycles;

  initial begin
    clk = 1'b0;
    forever #500 clk = ~clk;
  end
  always @(posedge clk) cycles <= cycles + 1;

  idl_axi_if bus ();
  clk_rst_if cr (
    .clk  (clk),
    .rst_n(rst_n)
  );

  idl_m_axi_chk #(
    .MAX_OUT  (MAX_OUT),
    .MAX_BEATS(MAX_BEATS),
    .SIZE     (3),
    .BLOCK    (0),
    .PART_STRB(8'h0F)
  ) u_chk (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .awvalid(bus.awvalid),
    .awready(bus.awready),
    .awid   (bus.awid),
    .awaddr (bus.awaddr),
    .awlen  (bus.awlen),
    .awsize (bus.awsize),
    .awburst(bus.awburst),
    .awlock (bus.awlock),
    .awcache(bus.awcache),
    .awprot (bus.awprot),
    .awqos  (bus.awqos),
    .wvalid (bus.wvalid),
    .wready (bus.wready),
    .wdata  (bus.wdata),
    .wstrb  (bus.wstrb),
    .wlast  (bus.wlast),
    .bvalid (bus.bvalid),
    .bready (bus.bready),
    .bid    (bus.bid),
    .bresp  (bus.bresp),
    .arvalid(bus.arvalid)
  );

  longint watchdog_limit;
  initial if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 400_000;
  always @(posedge clk) begin
    if (cycles > watchdog_limit) begin
      $display("TEST FAILED: watchdog: %0d cycles", cycles);
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Plan of bursts and the master's progress
  // ---------------------------------------------------------------------------------------
  int unsigned           n_plan;
  logic [AXI_ID_W-1:0]   p_id[$];
  addr_t                 p_addr[$];
  int unsigned           p_len[$];     // AWLEN
  logic [AXI_RESP_W-1:0] p_resp[$];    // response the test chose
  logic [63:0]           p_data[$][$];
  logic [NB-1:0]         p_strb[$][$];
  int unsigned           n_aw_sent;
  int unsigned           n_w_sent;     // bursts whose data was sent
  int unsigned           n_b_got;
  bit                    b_got[$];
  longint                b_at[$];
  bit                    w_first;
  int unsigned           bready_pct;
  int unsigned           gap_pct;
  byte unsigned          ref_mem[addr_t];
  string                 fault;        // +FAULT: a rule the master breaks once (by hand)
  bit [31:0]             rng;

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    if (hi <= lo) return lo;
    return lo + rng % (hi - lo + 1);
  endfunction

  function automatic void fail(string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycles);
    $fatal(1);
  endfunction

  // Bursts in a 64 KiB window from 0x80_0000_0000, within their page; the last beat's
  // strobes are a run from lane 0, the others full.
  function automatic void make_plan(int unsigned n, int unsigned n_ids);
    for (int unsigned i = 0; i < n; i++) begin
      addr_t a;
      int unsigned len;
      logic [63:0] d[$];
      logic [NB-1:0] s[$];
      a   = 40'h80_0000_0000 + addr_t'(rnd(0, 8191) * NB);
      len = rnd(0, MAX_BEATS - 1);
      while (int'(a[11:0]) + (len + 1) * NB > 4096) len--;
      for (int unsigned k = 0; k <= len; k++) begin
        d.push_back({rnd(0, 32'hFFFF_FFFF), rnd(0, 32'hFFFF_FFFF)});
        s.push_back((k == len && rnd(0, 1) == 1) ? 8'h0F : 8'hFF);
      end
      p_id.push_back(AXI_ID_W'(rnd(0, n_ids - 1)));
      p_addr.push_back(a);
      p_len.push_back(len);
      p_resp.push_back(AXI_RESP_OKAY);
      p_data.push_back(d);
      p_strb.push_back(s);
      b_got.push_back(0);
      b_at.push_back(-1);
    end
    n_plan = n;
  endfunction

  task automatic drive_aw();
    bus.awvalid <= 1'b0;
    while (n_aw_sent < n_plan) begin
      @(posedge clk);
      if (bus.awvalid && bus.awready) begin
        n_aw_sent++;
        bus.awvalid <= 1'b0;
      end
      if (n_aw_sent >= n_plan) break;
      if (!bus.awvalid || bus.awready) begin
        // At most MAX_OUT bursts issued and not answered; without W_FIRST the address comes
        // with or before its data.
        if (n_aw_sent - n_b_got < MAX_OUT + (fault == "out" ? 1 : 0) && rnd(
            1, 100
          ) > gap_pct && (!w_first || n_aw_sent <= n_w_sent)) begin
          bus.awvalid <= 1'b1;
          bus.awid    <= p_id[n_aw_sent];
          bus.awaddr  <= p_addr[n_aw_sent];
          bus.awlen   <= AXI_LEN_W'(p_len[n_aw_sent]);
          if (fault == "4k" && n_aw_sent == 5) bus.awaddr <= 40'h80_0000_0FF8;
          bus.awsize  <= 3'd3;
          bus.awburst <= AXI_BURST_INCR;
          bus.awlock  <= 1'b0;
          bus.awcache <= 4'h2;
          bus.awprot  <= 3'h0;
          bus.awqos   <= 4'h0;
        end else begin
          bus.awvalid <= 1'b0;
          bus.awaddr  <= addr_t'(rnd(0, 32'hFFFF_FFFF));  // junk while not valid
        end
      end
    end
    bus.awvalid <= 1'b0;
  endtask

  task automatic drive_w();
    int unsigned beat;
    bit active;
    beat   = 0;
    active = 0;
    bus.wvalid <= 1'b0;
    while (n_w_sent < n_plan) begin
      @(posedge clk);
      if (bus.wvalid && bus.wready) begin
        if (bus.wlast) begin
          n_w_sent++;
          beat   = 0;
          active = 0;
        end else begin
          beat++;
        end
      end
      if (n_w_sent >= n_plan) break;
      if (!bus.wvalid || bus.wready) begin
        // A burst's data starts when its address was sent (or up to one burst ahead with
        // W_FIRST) and then has no bubble.
        if (!active && (n_w_sent < n_aw_sent + (w_first ? 1 : 0)) &&
            (n_w_sent - n_b_got < MAX_OUT + 1) && rnd(
            1, 100
          ) > gap_pct)
          active = 1;
        if (active) begin
          bus.wvalid <= 1'b1;
          bus.wdata  <= p_data[n_w_sent][beat];
          bus.wstrb  <= p_strb[n_w_sent][beat];
          bus.wlast  <= (beat == p_len[n_w_sent]);
          if (fault == "wlast" && n_w_sent == 5 && p_len[5] > 1) begin
            bus.wlast <= (beat + 1 == p_len[n_w_sent]);
          end
          if (fault == "strb" && n_w_sent == 5 && beat == 0 && p_len[5] > 0) bus.wstrb <= 8'h0F;
        end else begin
          bus.wvalid <= 1'b0;
          bus.wdata  <= {rnd(0, 32'hFFFF_FFFF), rnd(0, 32'hFFFF_FFFF)};
        end
      end
    end
    bus.wvalid <= 1'b0;
  endtask

  // Takes responses; each must name the oldest unanswered burst of its ID.
  task automatic take_b();
    bus.bready <= 1'b0;
    while (n_b_got < n_plan) begin
      @(posedge clk);
      if (bus.bvalid === 1'b1 && bus.bready === 1'b1) begin
        int k;
        k = -1;
        for (int unsigned i = 0; i < n_aw_sent; i++) begin
          if (!b_got[i] && p_id[i] == bus.bid) begin
            k = i;
            break;
          end
        end
        if (k < 0) fail($sformatf("response with ID %0h and no burst of that ID open", bus.bid));
        if (bus.bresp != p_resp[k])
          fail($sformatf("burst %0d: BRESP %0d, the test chose %0d", k, bus.bresp, p_resp[k]));
        b_got[k] = 1;
        b_at[k]  = cycles;
        n_b_got++;
        if (p_resp[k] == AXI_RESP_OKAY) begin
          for (int unsigned b = 0; b <= p_len[k]; b++)
          for (int unsigned l = 0; l < NB; l++)
          if (p_strb[k][b][l]) ref_mem[p_addr[k]+addr_t'(b*NB+l)] = p_data[k][b][8*l+:8];
        end
      end
      bus.bready <= (rnd(1, 100) <= bready_pct);
    end
    @(posedge clk);
    bus.bready <= 1'b1;
  endtask

  task automatic run_plan();
    n_aw_sent = 0;
    n_w_sent  = 0;
    n_b_got   = 0;
    fork
      drive_aw();
      drive_w();
      take_b();
    join
  endtask

  // ---------------------------------------------------------------------------------------
  // Checks after a plan
  // ---------------------------------------------------------------------------------------
  function automatic void check_records(axi_mem_agent ag, bit exact_lat);
    int unsigned beats;
    longint prev_b;
    beats = 0;
    prev_b = -1;
    if (ag.bursts.size() != n_plan)
      fail($sformatf("agent recorded %0d bursts, %0d issued", ag.bursts.size(), n_plan));
    foreach (ag.bursts[i]) begin
      axi_burst_rec r;
      longint done_c;
      r = ag.bursts[i];
      if (r.addr != p_addr[i] || r.len != p_len[i] || r.id != p_id[i])
        fail($sformatf(
             "record %0d: %s, issued addr %010h len %0d", i, r.sprint(), p_addr[i], p_len[i]));
      if (r.data.size() != p_len[i] + 1) fail($sformatf("record %0d: %0d beats", i, r.data.size()));
      foreach (r.data[k])
      if (r.data[k] != p_data[i][k] || r.strb[k] != p_strb[i][k])
        fail($sformatf("record %0d beat %0d differs from what was driven", i, k));
      beats += r.data.size();
      done_c = r.beat_cyc[r.beat_cyc.size()-1];
      if (r.aw_cyc > done_c) done_c = r.aw_cyc;
      if (r.b_cyc < done_c + longint'(ag.b_lat_min))
        fail($sformatf(
             "record %0d: B at %0d, %0d cycles after the burst, minimum %0d",
             i,
             r.b_cyc,
             r.b_cyc - done_c,
             ag.b_lat_min
             ));
      if (exact_lat) begin
        longint want;
        want = done_c + longint'(ag.b_lat_min);
        if (prev_b + 1 > want) want = prev_b + 1;
        if (r.b_cyc != want)
          fail($sformatf("record %0d: B at %0d, expected at %0d", i, r.b_cyc, want));
      end
      prev_b = r.b_cyc;
      if (ag.aw_stall_period != 0 && ((r.aw_cyc - 1) % ag.aw_stall_period) < ag.aw_stall_len)
        fail($sformatf("record %0d: AW taken at %0d inside a stall window", i, r.aw_cyc));
      foreach (r.beat_cyc[k])
      if (ag.w_stall_period != 0 && ((r.beat_cyc[k] - 1) % ag.w_stall_period) < ag.w_stall_len)
        fail($sformatf(
             "record %0d: beat %0d taken at %0d inside a stall window", i, k, r.beat_cyc[k]));
    end
    if (ag.n_wbeats != beats || ag.wbeat_cyc.size() != beats)
      fail($sformatf("agent counted %0d beats, %0d driven", ag.n_wbeats, beats));
    if (ag.max_outstanding > MAX_OUT)
      fail($sformatf("agent saw %0d outstanding", ag.max_outstanding));
  endfunction

  function automatic void check_mem(axi_mem_agent ag);
    if (ag.mem.size() != ref_mem.size())
      fail($sformatf("agent memory holds %0d bytes, reference %0d", ag.mem.size(), ref_mem.size()));
    foreach (ref_mem[a])
    if (!ag.mem.exists(a) || ag.mem[a] != ref_mem[a])
      fail($sformatf("memory byte %010h: agent %02h, reference %02h", a, ag.rd8(a), ref_mem[a]));
  endfunction

  // Responses that overtook an older burst of another ID.
  function automatic int unsigned overtakes();
    int unsigned k;
    k = 0;
    for (int unsigned i = 1; i < n_plan; i++)
    for (int unsigned j = 0; j < i; j++) if (b_at[i] < b_at[j] && p_id[i] != p_id[j]) k++;
    return k;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  axi_mem_agent agent;

  // The agent runs in its own process, out of reach of the tests' disable fork.
  initial begin
    wait (agent != null);
    agent.run();
  end

  initial begin
    string test;
    int unsigned seed;
    int unsigned n;
    cycles = 0;
    rst_n  = 1'b0;
    if (!$value$plusargs("TEST=%s", test)) test = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("BURSTS=%d", n)) n = 400;
    if (!$value$plusargs("W_FIRST=%d", w_first)) w_first = 0;
    if (!$value$plusargs("FAULT=%s", fault)) fault = "";
    rng = seed * 32'h9e37_79b9 + 1;
    bus.awvalid = 1'b0;
    bus.wvalid  = 1'b0;
    bus.bready  = 1'b1;
    bus.arvalid = 1'b0;
    agent = new(bus, cr, seed);
    agent.init();
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    bready_pct = 100;
    gap_pct    = 0;
    case (test)
      "basic": begin
        // Fixed 40-cycle latency, always ready, BREADY high: exact response cycles; then
        // the figure counter: every WVALID cycle is a beat.
        make_plan(n, 1);
        run_plan();
        check_records(agent, 1);
        if (agent.n_wvalid_cycles != agent.n_wbeats)
          fail($sformatf(
               "%0d WVALID cycles, %0d beats with WREADY always high",
               agent.n_wvalid_cycles,
               agent.n_wbeats
               ));
      end
      "stall": begin
        // Fixed stall windows and random ready, random latency, random BREADY and gaps.
        agent.aw_stall_period = 13;
        agent.aw_stall_len    = 4;
        agent.aw_ready_pct    = 70;
        agent.w_stall_period  = 29;
        agent.w_stall_len     = 7;
        agent.w_ready_pct     = 60;
        agent.b_lat_min       = 1;
        agent.b_lat_max       = 60;
        bready_pct            = 60;
        gap_pct               = 30;
        make_plan(n, 1);
        run_plan();
        check_records(agent, 0);
      end
      "ooo": begin
        // Four IDs, random latency: responses reorder across IDs only.
        agent.reorder   = 1;
        agent.b_lat_min = 2;
        agent.b_lat_max = 80;
        bready_pct      = 80;
        make_plan(n, 4);
        run_plan();
        check_records(agent, 0);
        $display("tb_axi_mem: %0d responses overtook an older burst", overtakes());
        if (overtakes() == 0) fail("no response overtook another with reorder set");
      end
      "err": begin
        // SLVERR by burst number, DECERR by address range: those bursts do not write.
        make_plan(n, 2);
        for (int unsigned i = 0; i < n; i += 37) begin
          agent.err_at_num[i] = AXI_RESP_SLVERR;
          p_resp[i] = AXI_RESP_SLVERR;
        end
        agent.add_err_range(40'h80_0000_4000, 40'h80_0000_47FF, AXI_RESP_DECERR);
        for (int unsigned i = 0; i < n; i++) begin
          addr_t last_a;
          last_a = p_addr[i] + addr_t'((p_len[i] + 1) * NB - 1);
          if (p_resp[i] == AXI_RESP_OKAY && p_addr[i] <= 40'h80_0000_47FF &&
              last_a >= 40'h80_0000_4000)
            p_resp[i] = AXI_RESP_DECERR;
        end
        agent.b_lat_min = 5;
        agent.b_lat_max = 50;
        run_plan();
        check_records(agent, 0);
        if (agent.n_err_resp == 0) fail("no error response given");
      end
      "reset": begin
        // Reset with bursts in flight: the agent drops them and idles; the memory keeps what
        // was written; a new plan after the reset runs clean.
        make_plan(n, 1);
        fork
          run_plan();
          begin
            repeat (n * 4) @(posedge clk);
          end
        join_any
        disable fork;
        rst_n <= 1'b0;
        bus.awvalid <= 1'b0;
        bus.wvalid  <= 1'b0;
        repeat (4) @(posedge clk);
        if (bus.bvalid !== 1'b0) fail("BVALID high during reset");
        if (agent.n_aborted == 0 || agent.outstanding() != 0)
          fail($sformatf(
               "reset in flight: %0d bursts dropped, %0d outstanding",
               agent.n_aborted,
               agent.outstanding()
               ));
        $display("tb_axi_mem: %0d bursts cut by reset", agent.n_aborted);
        rst_n <= 1'b1;
        repeat (4) @(posedge clk);
        agent.clear();
        agent.clear_mem();
        ref_mem.delete();
        p_id.delete();
        p_addr.delete();
        p_len.delete();
        p_resp.delete();
        p_data.delete();
        p_strb.delete();
        b_got.delete();
        b_at.delete();
        make_plan(n / 2, 1);
        run_plan();
        check_records(agent, 1);
      end
      default: fail({"unknown test ", test});
    endcase
    check_mem(agent);
    repeat (4) @(posedge clk);
    $display("tb_axi_mem: %s, %0d bursts, %0d beats, %0d error responses, most outstanding %0d",
             test, agent.n_aw, agent.n_wbeats, agent.n_err_resp, agent.max_outstanding);
    $display("TEST PASSED");
    $finish;
  end
endmodule
