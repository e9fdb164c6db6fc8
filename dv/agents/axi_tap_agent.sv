// axi_tap_agent: drives every signal of one AXI4 port (idl_axi_if) as an interconnect port
// would, so that a passive tap sees legal traffic: a master model (AW, W, AR valid and
// payload; B and R ready) and a slave model (AW, W, AR ready; B and R valid and payload).
// Timing: a process started by the constructor waits for each rising edge of cif.clk,
// counts it (cycle: 1 at the first edge after construction), samples the handshakes of the
// cycle that ended (what the tap registers at that edge), and right after the edge drives
// the next values with nonblocking assignments. A handshake, beat or response carries the
// number of the edge that completed it.
// Master: transactions are generated one per cycle at most while start() has some left,
// within max_rd / max_wr in flight (generated, not completed), with the knobs below. A
// write's W beats follow AW order (AXI4 has no write interleaving); with w_first_pct its
// data is offered before its address (the AW waits for the first W handshake), otherwise
// its W beats start with its AW. INCR bursts never cross 4 KiB, WRAP bursts have 2, 4, 8 or
// 16 beats at an address aligned to the beat size, FIXED bursts have at most 16 beats.
// Slave: responses come resp_dly_min..resp_dly_max cycles after the address (read) or after
// the address and the last data beat (write), in order within an ID; with ooo across IDs in
// any order, else in address order; with interleave, read beats of different IDs interleave.
// inject_orphan() queues a B or an R beat (RLAST set) whose ID matches no transaction in
// flight in that direction. Faults of the slave for the tracker's protocol checks:
// early_b_n writes (of at least two beats) get their B offered as soon as their address and
// first data beat are taken, before their last beat (an AXI4 violation; the master still
// sends the remaining beats). freeze holds the port still: no new valid is raised and every
// ready is low, so no handshake completes (a held valid stays). recs holds every transaction
// in address-handshake order (a write
// before a read in the same cycle); orphans holds the injected responses. With log_cycles,
// cyc_log gets one entry per cycle with every channel as sampled at the edge.
// Needs idl_pkg, idl_axi_if, clk_if and idl_bte_model_pkg (per-cycle type) compiled first.
class axi_tap_agent;
  localparam int unsigned ID_W = idl_pkg::AXI_ID_W;
  localparam int unsigned ADDR_W = idl_pkg::AXI_ADDR_W;
  localparam int unsigned DATA_W = idl_pkg::AXI_DATA_W;
  localparam int unsigned STRB_W = idl_pkg::AXI_STRB_W;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned MAX_FIXED_BEATS = 16;
  localparam int unsigned NUM_IDS = 1 << ID_W;

  typedef enum int {
    PAT_RANDOM,  // random data
    PAT_COUNT,   // counting: one more per beat
    PAT_CONST    // data_const on every beat
  } pattern_e;

  typedef enum int {
    IDLE_ZERO,   // payload 0 while valid is low
    IDLE_HOLD,   // payload keeps its last value while valid is low
    IDLE_RANDOM  // random payload while valid is low
  } idle_payload_e;

  virtual idl_axi_if vif;
  virtual clk_if     cif;
  string             name;

  // ---------------------------------------------------------------------------------------
  // Knobs (percentages are 0..100)
  // ---------------------------------------------------------------------------------------
  int unsigned   id_bits = 4;           // number of distinct IDs: id_base .. id_base+id_bits-1
  int unsigned   id_base = 0;
  int unsigned   max_rd = 8;            // reads in flight
  int unsigned   max_wr = 8;            // writes in flight
  int unsigned   len_max = 15;          // largest AxLEN generated
  int unsigned   rd_pct = 50;           // share of reads
  int unsigned   fixed_pct = 10;        // FIXED bursts
  int unsigned   wrap_pct = 15;         // WRAP bursts (rest INCR)
  int unsigned   narrow_pct = 20;       // beats narrower than the bus
  int unsigned   unaligned_pct = 10;    // INCR / FIXED start address not size-aligned
  int unsigned   strb_pct = 20;         // writes with random strobes inside the active lanes
  int unsigned   w_first_pct = 20;      // writes whose data comes before the address
  int unsigned   lock_pct = 0;          // exclusive accesses (single beat, aligned)
  int unsigned   ctrl_pool = 4;         // distinct {cache, prot, qos} tuples (1..64)
  int unsigned   aw_stall_pct = 10;     // master: AW valid held back in a cycle
  int unsigned   w_stall_pct = 10;
  int unsigned   ar_stall_pct = 10;
  int unsigned   bready_stall_pct = 10; // master: ready low in a cycle
  int unsigned   rready_stall_pct = 10;
  int unsigned   awready_stall_pct = 20;  // slave: ready low in a cycle
  int unsigned   wready_stall_pct = 20;
  int unsigned   arready_stall_pct = 20;
  int unsigned   b_stall_pct = 10;      // slave: response valid held back in a cycle
  int unsigned   r_stall_pct = 10;
  int unsigned   resp_dly_min = 1;      // response delay range, cycles
  int unsigned   resp_dly_max = 10;
  bit            ooo = 1;               // responses out of order across IDs
  bit            interleave = 0;        // read beats of different IDs interleave
  int unsigned   err_pct = 5;           // SLVERR / DECERR responses
  int unsigned   idle_pct = 0;          // after a transaction, an idle phase starts
  int unsigned   idle_min = 20;         // idle phase length range, cycles
  int unsigned   idle_max = 100;
  int unsigned   seq_pct = 50;          // next address follows the last of its direction
  int unsigned   near_pct = 30;         // else within +-4 KiB of it (else anywhere)
  bit [ADDR_W-1:0] addr_mask = '1;      // random addresses are masked with this
  pattern_e      pattern = PAT_RANDOM;
  bit [DATA_W-1:0] data_const = 64'h5a5a_0f0f_c3c3_9696;
  idle_payload_e idle_payload = IDLE_HOLD;
  bit            idle_ready_random = 0; // idle(): slave readies random, else low
  bit            log_cycles = 0;        // append to cyc_log every cycle
  int unsigned   early_b_n = 0;         // writes still to answer before their last beat
  bit            freeze = 0;            // no handshake: no new valid, every ready low
  int            orphan_id_from = -1;   // orphans: first ID tried (-1: above the IDs in use)
  longint        timeout_cycles = 200000;  // wait_done / drain watchdog

  // ---------------------------------------------------------------------------------------
  // Record
  // ---------------------------------------------------------------------------------------
  axi_txn_rec                        recs[$];     // address-handshake order
  axi_txn_rec                        orphans[$];  // injected responses, in driving order
  axi_txn_rec                        wgen[$];     // every write generated: AW and W order
  idl_bte_model_pkg::bte_axi_cyc_t   cyc_log[$];
  longint                            cycle;       // rising edges of cif.clk since new()
  int unsigned                       n_rd;        // completed reads
  int unsigned                       n_wr;        // completed writes
  int unsigned                       n_ooo;       // completions ahead of an older one
  int unsigned                       peak_rd;     // most reads with address done, no RLAST
  int unsigned                       peak_wr;     // most writes with address done, no B

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  protected bit [31:0]     rng_state;
  protected int unsigned   to_issue;      // transactions still to generate
  protected int unsigned   gap;           // idle-phase cycles left
  protected int unsigned   serial_next;
  protected int unsigned   rd_live;       // generated reads not completed
  protected int unsigned   wr_live;
  protected axi_txn_rec    aw_q[$];       // writes before their AW handshake
  protected axi_txn_rec    w_q[$];        // writes before their last W handshake
  protected axi_txn_rec    ar_q[$];       // reads before their AR handshake
  protected axi_txn_rec    s_wr[$];       // slave: writes with AW done, no B yet
  protected axi_txn_rec    s_rd[$];       // slave: reads with AR done, no RLAST yet
  protected longint        rdy_at[int unsigned];  // slave: response delay, then ready time
  protected bit            aw_hold;       // AWVALID driven high
  protected bit            w_hold;
  protected bit            ar_hold;
  protected bit            b_hold;
  protected bit            r_hold;
  protected axi_txn_rec    b_cur;         // response driven on B
  protected axi_txn_rec    r_cur;         // burst whose beat is driven on R
  protected axi_txn_rec    r_burst;       // burst in progress (no interleave)
  protected bit [DATA_W-1:0] r_data;      // data of the R beat driven
  protected bit            orphan_q[$];   // queued orphans: 1 write (B), 0 read (R)
  protected bit [ADDR_W-1:0] last_addr[2];  // per direction: address after the last burst
  protected bit [DATA_W-1:0] count_data;
  protected bit            idled;         // idle() called, no start() since

  function new(virtual idl_axi_if vif_i, virtual clk_if cif_i, int unsigned seed, string name_i);
    vif = vif_i;
    cif = cif_i;
    name = name_i;
    rng_state = (seed == 0) ? 32'h2545_f491 : seed;
    cycle = 0;
    last_addr[0] = 40'h00_8000_0000;
    last_addr[1] = 40'h00_9000_0000;
    count_data = 64'h0001_0002_0003_0004;
    drive_idle_now();
    fork
      clock_loop();
    join_none
  endfunction

  // xorshift32: deterministic, independent of the simulator's seed.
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

  protected function bit chance(int unsigned pct);
    return (pct != 0) && (rand_range(1, 100) <= pct);
  endfunction

  protected function void fail(string reason);
    $display("TEST FAILED: axi_tap_agent %s cycle %0d: %s", name, cycle, reason);
    $fatal(1);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Public methods
  // ---------------------------------------------------------------------------------------
  // Issues n more transactions (returns at once).
  task start(int unsigned n_txns);
    idled = 0;
    to_issue += n_txns;
  endtask

  // Returns when every transaction started so far has completed and every queued orphan
  // has been driven.
  task wait_done();
    longint t0 = cycle;
    while (!all_done()) begin
      @(posedge cif.clk);
      if (cycle - t0 > timeout_cycles)
        fail(
          $sformatf(
          "wait_done: %0d generations, %0d reads, %0d writes still open", to_issue, rd_live, wr_live
          ));
    end
    #0;
  endtask

  task run(int unsigned n_txns);
    start(n_txns);
    wait_done();
  endtask

  // Stops generating and waits for everything in flight.
  task drain();
    to_issue = 0;
    gap = 0;
    wait_done();
  endtask

  // All valids low, slave readies low (or random with idle_ready_random), generation
  // stopped. Called with a valid held before its handshake it ends the test (AXI4 forbids
  // the withdrawal); call it after drain() or before start().
  function void idle();
    if (aw_hold || w_hold || ar_hold || b_hold || r_hold)
      fail("idle() with a valid held before its handshake");
    to_issue = 0;
    gap = 0;
    idled = 1;
    drive_idle_now();
  endfunction

  // Queues a response with no request: a B (is_write) or a single R beat with RLAST.
  function void inject_orphan(bit is_write);
    orphan_q.push_back(is_write);
  endfunction

  function bit all_done();
    return to_issue == 0 && rd_live == 0 && wr_live == 0 && orphan_q.size() == 0 && !b_hold &&
        !r_hold && w_q.size() == 0 && !w_hold;
  endfunction

  function int unsigned in_flight_rd();
    return s_rd.size();
  endfunction

  function int unsigned in_flight_wr();
    return s_wr.size();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Transaction generation
  // ---------------------------------------------------------------------------------------
  protected function bit [3:0] pool_field(int unsigned k, int unsigned which);
    // a fixed table of control tuples: entry k, field which (0 cache, 1 prot, 2 qos)
    bit [31:0] h = 32'h9e37_79b9 * (k + 1) + which * 32'h85eb_ca6b;
    h ^= h >> 15;
    return h[3:0];
  endfunction

  protected function bit [DATA_W-1:0] next_data();
    case (pattern)
      PAT_COUNT: begin
        count_data += 64'd1;
        return count_data;
      end
      PAT_CONST: return data_const;
      default: return {rand32(), rand32()};
    endcase
  endfunction

  protected function bit [ADDR_W-1:0] pick_addr(bit is_write);
    bit [ADDR_W-1:0] a;
    if (chance(seq_pct)) begin
      a = last_addr[is_write];
    end else if (chance(near_pct)) begin
      a = last_addr[is_write] + ADDR_W'(rand_range(0, 8191)) - ADDR_W'(4096);
    end else begin
      a = {rand32(), rand32()};
      a &= addr_mask;
    end
    return a;
  endfunction

  protected function axi_txn_rec gen_txn(bit is_write);
    axi_txn_rec t = new();
    int unsigned k;
    int unsigned nbytes;
    t.dir = is_write ? axi_txn_rec::WR : axi_txn_rec::RD;
    t.serial = serial_next++;
    t.id = ID_W'(id_base + rand_range(0, (id_bits == 0 ? 1 : id_bits) - 1));
    t.size = chance(narrow_pct) ? 3'(rand_range(0, 2)) : 3'd3;
    nbytes = 1 << t.size;
    t.addr = pick_addr(is_write);
    k = rand_range(1, 100);
    t.lock = chance(lock_pct);
    if (t.lock) begin
      // exclusive: one beat, address aligned to the transfer
      t.burst = idl_pkg::AXI_BURST_INCR;
      t.len = 8'd0;
      t.addr = t.addr & ~ADDR_W'(nbytes - 1);
    end else if (k <= wrap_pct && len_max >= 1) begin
      int unsigned lg = rand_range(1, 4);  // 2, 4, 8 or 16 beats
      while (lg > 1 && (1 << lg) - 1 > len_max) lg--;
      t.burst = idl_pkg::AXI_BURST_WRAP;
      t.len = 8'((1 << lg) - 1);
      t.addr = t.addr & ~ADDR_W'(nbytes - 1);
    end else if (k <= wrap_pct + fixed_pct) begin
      t.burst = idl_pkg::AXI_BURST_FIXED;
      t.len = 8'(rand_range(0, (len_max < MAX_FIXED_BEATS - 1) ? len_max : MAX_FIXED_BEATS - 1));
      if (!chance(unaligned_pct)) t.addr = t.addr & ~ADDR_W'(nbytes - 1);
    end else begin
      int unsigned room;
      t.burst = idl_pkg::AXI_BURST_INCR;
      if (!chance(unaligned_pct)) t.addr = t.addr & ~ADDR_W'(nbytes - 1);
      t.len = 8'(rand_range(0, len_max));
      // 4 KiB rule: from the size-aligned start to the end of the last beat
      room = (PAGE_BYTES - int'((t.addr & ~ADDR_W'(nbytes - 1)) % PAGE_BYTES)) / nbytes;
      if (int'(t.len) + 1 > room) t.len = 8'(room - 1);
    end
    k = rand_range(0, ((ctrl_pool == 0) ? 1 : ctrl_pool) - 1);
    t.cache = pool_field(k, 0);
    t.prot = 3'(pool_field(k, 1));
    t.qos = pool_field(k, 2);
    last_addr[is_write] = t.beat_addr(t.len) + ADDR_W'(nbytes);
    if (is_write) begin
      bit rnd_strb = chance(strb_pct);
      t.w_first = chance(w_first_pct);
      for (int unsigned b = 0; b <= t.len; b++) begin
        bit [STRB_W-1:0] ln = t.lanes(b);
        t.data.push_back(next_data());
        t.strb.push_back(rnd_strb ? (ln & STRB_W'(rand32())) : ln);
        t.beat_last.push_back(b == t.len);
      end
    end
    return t;
  endfunction

  protected function void generate_step();
    bit want_rd;
    axi_txn_rec t;
    if (gap > 0) begin
      gap--;
      return;
    end
    if (to_issue == 0) return;
    want_rd = chance(rd_pct);
    if (want_rd && rd_live >= max_rd) want_rd = 0;
    if (!want_rd && wr_live >= max_wr) want_rd = (rd_live < max_rd);
    if (want_rd && rd_live >= max_rd) return;
    if (!want_rd && wr_live >= max_wr) return;
    t = gen_txn(!want_rd);
    to_issue--;
    if (want_rd) begin
      ar_q.push_back(t);
      rd_live++;
    end else begin
      aw_q.push_back(t);
      w_q.push_back(t);
      wgen.push_back(t);
      wr_live++;
    end
    if (chance(idle_pct)) gap = rand_range(idle_min, idle_max);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Slave decisions
  // ---------------------------------------------------------------------------------------
  protected function bit [1:0] pick_resp(bit lock);
    if (chance(err_pct)) return chance(50) ? idl_pkg::AXI_RESP_SLVERR : idl_pkg::AXI_RESP_DECERR;
    if (lock && chance(50)) return idl_pkg::AXI_RESP_EXOKAY;
    return idl_pkg::AXI_RESP_OKAY;
  endfunction

  protected function bit id_busy(axi_txn_rec q[$], bit [ID_W-1:0] id);
    foreach (q[i]) if (q[i].id == id) return 1;
    return 0;
  endfunction

  // An ID that no transaction of this direction in flight uses (nor one about to be
  // offered), preferring IDs outside the generated range.
  protected function bit [ID_W-1:0] orphan_id(bit is_write);
    for (int unsigned k = 0; k < NUM_IDS; k++) begin
      bit [ID_W-1:0] id = ID_W'(((orphan_id_from >= 0) ? orphan_id_from : id_base + id_bits) + k);
      if (is_write && (id_busy(s_wr, id) || id_busy(aw_q, id))) continue;
      if (!is_write && (id_busy(s_rd, id) || id_busy(ar_q, id))) continue;
      return id;
    end
    fail("no free ID for an orphan response");
    return '0;
  endfunction

  protected function bit w_data_done(axi_txn_rec t);
    return t.cyc_beat.size() == t.nbeats();
  endfunction

  // Index in s_wr of the write whose B is driven next, -1 for none.
  protected function int pick_b();
    int cand[$];
    foreach (s_wr[i]) begin
      bit older_same = 0;
      longint rdy;
      for (int j = 0; j < i; j++) if (s_wr[j].id == s_wr[i].id) older_same = 1;
      // Early response (early_b_n): address and first beat taken, the last beat not yet.
      if (early_b_n != 0 && !older_same && !w_data_done(
          s_wr[i]
        ) && s_wr[i].cyc_beat.size() != 0 && s_wr[i].cyc_addr >= 0) begin
        cand.delete();
        cand.push_back(i);
        break;
      end
      if (!w_data_done(s_wr[i])) begin
        if (!ooo) break;
        continue;
      end
      if (older_same) continue;
      rdy = s_wr[i].cyc_beat[s_wr[i].cyc_beat.size()-1];
      if (s_wr[i].cyc_addr > rdy) rdy = s_wr[i].cyc_addr;
      rdy += rdy_at[s_wr[i].serial];
      if (cycle + 1 >= rdy) cand.push_back(i);
      if (!ooo) break;
    end
    if (cand.size() == 0) return -1;
    return cand[rand_range(0, cand.size()-1)];
  endfunction

  // Index in s_rd of the read whose next beat is driven, -1 for none.
  protected function int pick_r();
    int cand[$];
    if (r_burst != null && !interleave) begin
      foreach (s_rd[i]) if (s_rd[i] == r_burst) return i;
    end
    foreach (s_rd[i]) begin
      bit older_same = 0;
      for (int j = 0; j < i; j++) if (s_rd[j].id == s_rd[i].id) older_same = 1;
      if (older_same) continue;
      if (cycle + 1 >= s_rd[i].cyc_addr + rdy_at[s_rd[i].serial]) cand.push_back(i);
      if (!ooo) break;
    end
    if (cand.size() == 0) return -1;
    return cand[rand_range(0, cand.size()-1)];
  endfunction

  // ---------------------------------------------------------------------------------------
  // Per-cycle process
  // ---------------------------------------------------------------------------------------
  protected task clock_loop();
    forever begin
      @(posedge cif.clk);
      cycle++;
      tick();
    end
  endtask

  protected function void log_cycle();
    idl_bte_model_pkg::bte_axi_cyc_t c;
    c.cycle = cycle;
    c.awvalid = vif.awvalid;
    c.awready = vif.awready;
    c.aw.id = vif.awid;
    c.aw.addr = vif.awaddr;
    c.aw.len = vif.awlen;
    c.aw.size = vif.awsize;
    c.aw.burst = vif.awburst;
    c.aw.lock = vif.awlock;
    c.aw.cache = vif.awcache;
    c.aw.prot = vif.awprot;
    c.aw.qos = vif.awqos;
    c.wvalid = vif.wvalid;
    c.wready = vif.wready;
    c.wdata = vif.wdata;
    c.wstrb = vif.wstrb;
    c.wlast = vif.wlast;
    c.bvalid = vif.bvalid;
    c.bready = vif.bready;
    c.bid = vif.bid;
    c.bresp = vif.bresp;
    c.arvalid = vif.arvalid;
    c.arready = vif.arready;
    c.ar.id = vif.arid;
    c.ar.addr = vif.araddr;
    c.ar.len = vif.arlen;
    c.ar.size = vif.arsize;
    c.ar.burst = vif.arburst;
    c.ar.lock = vif.arlock;
    c.ar.cache = vif.arcache;
    c.ar.prot = vif.arprot;
    c.ar.qos = vif.arqos;
    c.rvalid = vif.rvalid;
    c.rready = vif.rready;
    c.rid = vif.rid;
    c.rdata = vif.rdata;
    c.rresp = vif.rresp;
    c.rlast = vif.rlast;
    cyc_log.push_back(c);
  endfunction

  // An older transaction of the same direction is still open: out of order.
  protected function void note_complete(axi_txn_rec t, axi_txn_rec q[$]);
    if (q.size() > 0 && q[0] != t) n_ooo++;
  endfunction

  protected function void remove(ref axi_txn_rec q[$], input axi_txn_rec t);
    foreach (q[i])
    if (q[i] == t) begin
      q.delete(i);
      return;
    end
  endfunction

  // Handshakes of the cycle that ended at this edge.
  protected function void sample ();
    bit aw_fire = aw_hold && vif.awready;
    bit ar_fire = ar_hold && vif.arready;
    if (log_cycles) log_cycle();
    if (aw_fire) begin
      axi_txn_rec t = aw_q.pop_front();
      t.cyc_addr = cycle;
      t.resp = pick_resp(t.lock);
      rdy_at[t.serial] = rand_range(resp_dly_min, resp_dly_max);
      recs.push_back(t);
      s_wr.push_back(t);
      if (s_wr.size() > peak_wr) peak_wr = s_wr.size();
      aw_hold = 0;
    end
    if (ar_fire) begin
      axi_txn_rec t = ar_q.pop_front();
      bit [1:0] r = pick_resp(t.lock);
      t.cyc_addr = cycle;
      for (int unsigned b = 0; b < t.nbeats(); b++) begin
        // an error read has its error on some beats; the others are OKAY
        if (r == idl_pkg::AXI_RESP_SLVERR || r == idl_pkg::AXI_RESP_DECERR)
          t.beat_resp.push_back((b == t.len || chance(50)) ? r : idl_pkg::AXI_RESP_OKAY);
        else t.beat_resp.push_back(r);
      end
      rdy_at[t.serial] = rand_range(resp_dly_min, resp_dly_max);
      recs.push_back(t);
      s_rd.push_back(t);
      if (s_rd.size() > peak_rd) peak_rd = s_rd.size();
      ar_hold = 0;
    end
    if (w_hold && vif.wready) begin
      axi_txn_rec t = w_q[0];
      t.cyc_beat.push_back(cycle);
      if (w_data_done(t)) void'(w_q.pop_front());
      w_hold = 0;
    end
    if (b_hold && vif.bready) begin
      b_cur.cyc_resp = cycle;
      if (!b_cur.orphan && !w_data_done(b_cur) && early_b_n != 0) early_b_n--;
      if (!b_cur.orphan) begin
        note_complete(b_cur, s_wr);
        remove(s_wr, b_cur);
        rdy_at.delete(b_cur.serial);
        wr_live--;
        n_wr++;
      end
      b_hold = 0;
      b_cur = null;
    end
    if (r_hold && vif.rready) begin
      axi_txn_rec t = r_cur;
      t.cyc_beat.push_back(cycle);
      t.data.push_back(r_data);
      if (t.orphan || t.cyc_beat.size() == t.nbeats()) begin
        t.cyc_resp = cycle;
        t.resp = t.burst_resp();
        if (!t.orphan) begin
          note_complete(t, s_rd);
          remove(s_rd, t);
          rdy_at.delete(t.serial);
          rd_live--;
          n_rd++;
        end
        if (r_burst == t) r_burst = null;
      end
      r_hold = 0;
      r_cur = null;
    end
  endfunction

  protected function void drive_aw_payload(axi_txn_rec t);
    vif.awid <= t.id;
    vif.awaddr <= t.addr;
    vif.awlen <= t.len;
    vif.awsize <= t.size;
    vif.awburst <= t.burst;
    vif.awlock <= t.lock;
    vif.awcache <= t.cache;
    vif.awprot <= t.prot;
    vif.awqos <= t.qos;
  endfunction

  protected function void drive_ar_payload(axi_txn_rec t);
    vif.arid <= t.id;
    vif.araddr <= t.addr;
    vif.arlen <= t.len;
    vif.arsize <= t.size;
    vif.arburst <= t.burst;
    vif.arlock <= t.lock;
    vif.arcache <= t.cache;
    vif.arprot <= t.prot;
    vif.arqos <= t.qos;
  endfunction

  // Payload of a channel whose valid is low.
  protected function axi_txn_rec junk_txn();
    axi_txn_rec t = new();
    t.id = ID_W'(rand32());
    t.addr = {rand32(), rand32()};
    t.len = 8'(rand32());
    t.size = 3'(rand32());
    t.burst = 2'(rand32());
    t.lock = 1'(rand32());
    t.cache = 4'(rand32());
    t.prot = 3'(rand32());
    t.qos = 4'(rand32());
    return t;
  endfunction

  protected function void idle_aw();
    axi_txn_rec zero = new();
    vif.awvalid <= 1'b0;
    if (idle_payload == IDLE_ZERO) drive_aw_payload(zero);
    else if (idle_payload == IDLE_RANDOM) drive_aw_payload(junk_txn());
  endfunction

  protected function void idle_ar();
    axi_txn_rec zero = new();
    vif.arvalid <= 1'b0;
    if (idle_payload == IDLE_ZERO) drive_ar_payload(zero);
    else if (idle_payload == IDLE_RANDOM) drive_ar_payload(junk_txn());
  endfunction

  protected function void idle_w();
    vif.wvalid <= 1'b0;
    if (idle_payload == IDLE_ZERO) begin
      vif.wdata <= '0;
      vif.wstrb <= '0;
      vif.wlast <= 1'b0;
    end else if (idle_payload == IDLE_RANDOM) begin
      vif.wdata <= {rand32(), rand32()};
      vif.wstrb <= STRB_W'(rand32());
      vif.wlast <= 1'(rand32());
    end
  endfunction

  protected function void idle_b();
    vif.bvalid <= 1'b0;
    if (idle_payload == IDLE_ZERO) begin
      vif.bid <= '0;
      vif.bresp <= '0;
    end else if (idle_payload == IDLE_RANDOM) begin
      vif.bid <= ID_W'(rand32());
      vif.bresp <= 2'(rand32());
    end
  endfunction

  protected function void idle_r();
    vif.rvalid <= 1'b0;
    if (idle_payload == IDLE_ZERO) begin
      vif.rid <= '0;
      vif.rdata <= '0;
      vif.rresp <= '0;
      vif.rlast <= 1'b0;
    end else if (idle_payload == IDLE_RANDOM) begin
      vif.rid <= ID_W'(rand32());
      vif.rdata <= {rand32(), rand32()};
      vif.rresp <= 2'(rand32());
      vif.rlast <= 1'(rand32());
    end
  endfunction

  protected function void drive_idle_now();
    idle_aw();
    idle_w();
    idle_b();
    idle_ar();
    idle_r();
    vif.awready <= idle_ready_random ? 1'(rand32()) : 1'b0;
    vif.wready <= idle_ready_random ? 1'(rand32()) : 1'b0;
    vif.arready <= idle_ready_random ? 1'(rand32()) : 1'b0;
    vif.bready <= 1'b0;
    vif.rready <= 1'b0;
  endfunction

  protected function void drive_master();
    // AW: a held valid keeps its payload; a write with w_first waits for its first W beat
    if (!aw_hold && aw_q.size() > 0 && !chance(
        aw_stall_pct
      ) && (!aw_q[0].w_first || aw_q[0].cyc_beat.size() > 0)) begin
      aw_hold = 1;
      vif.awvalid <= 1'b1;
      drive_aw_payload(aw_q[0]);
    end else if (!aw_hold) begin
      idle_aw();
    end
    // W: beats in AW order; a write without w_first starts its data with its address
    if (!w_hold && w_q.size() > 0 && !chance(
        w_stall_pct
      ) && (w_q[0].w_first || w_q[0].cyc_addr >= 0 || (aw_hold && aw_q[0] == w_q[0]))) begin
      axi_txn_rec t = w_q[0];
      int unsigned b = t.cyc_beat.size();
      w_hold = 1;
      vif.wvalid <= 1'b1;
      vif.wdata <= t.data[b];
      vif.wstrb <= t.strb[b];
      vif.wlast <= t.beat_last[b];
    end else if (!w_hold) begin
      idle_w();
    end
    if (!ar_hold && ar_q.size() > 0 && !chance(ar_stall_pct)) begin
      ar_hold = 1;
      vif.arvalid <= 1'b1;
      drive_ar_payload(ar_q[0]);
    end else if (!ar_hold) begin
      idle_ar();
    end
    vif.bready <= !chance(bready_stall_pct);
    vif.rready <= !chance(rready_stall_pct);
  endfunction

  protected function void drive_slave();
    vif.awready <= !chance(awready_stall_pct);
    vif.wready <= !chance(wready_stall_pct);
    vif.arready <= !chance(arready_stall_pct);
    // B
    if (!b_hold) begin
      int       k = -1;
      bit       orph = 0;
      foreach (orphan_q[i])
      if (orphan_q[i]) begin
        orph = 1;
        orphan_q.delete(i);
        break;
      end
      if (orph) begin
        b_cur = new();
        b_cur.orphan = 1;
        b_cur.dir = axi_txn_rec::WR;
        b_cur.id = orphan_id(1);
        b_cur.resp = idl_pkg::AXI_RESP_OKAY;
        b_cur.serial = serial_next++;
        orphans.push_back(b_cur);
      end else if (!chance(b_stall_pct)) begin
        k = pick_b();
        if (k >= 0) b_cur = s_wr[k];
      end
      if (b_cur != null) begin
        b_hold = 1;
        vif.bvalid <= 1'b1;
        vif.bid <= b_cur.id;
        vif.bresp <= b_cur.resp;
      end else begin
        idle_b();
      end
    end
    // R
    if (!r_hold) begin
      int k = -1;
      bit orph = 0;
      if (r_burst == null)
        foreach (orphan_q[i])
        if (!orphan_q[i]) begin
          orph = 1;
          orphan_q.delete(i);
          break;
        end
      if (orph) begin
        r_cur = new();
        r_cur.orphan = 1;
        r_cur.dir = axi_txn_rec::RD;
        r_cur.id = orphan_id(0);
        r_cur.beat_resp.push_back(idl_pkg::AXI_RESP_OKAY);
        r_cur.beat_last.push_back(1'b1);
        r_cur.serial = serial_next++;
        orphans.push_back(r_cur);
      end else if (!chance(r_stall_pct)) begin
        k = pick_r();
        if (k >= 0) r_cur = s_rd[k];
      end
      if (r_cur != null) begin
        int unsigned b = r_cur.cyc_beat.size();
        bit last = r_cur.orphan || (b == r_cur.len);
        r_hold = 1;
        r_data = next_data();
        if (!r_cur.orphan) begin
          r_cur.beat_last.push_back(last);
          if (!interleave) r_burst = r_cur;
        end
        vif.rvalid <= 1'b1;
        vif.rid <= r_cur.id;
        vif.rdata <= r_data;
        vif.rresp <= r_cur.beat_resp[b];
        vif.rlast <= last;
      end else begin
        idle_r();
      end
    end
  endfunction

  protected function void tick();
    sample ();
    if (idled && orphan_q.size() == 0) begin
      drive_idle_now();
      return;
    end
    generate_step();
    if (freeze) begin
      drive_frozen();
      return;
    end
    drive_master();
    drive_slave();
  endfunction

  // freeze: held valids stay with their payload, idle channels stay idle, every ready low.
  protected function void drive_frozen();
    if (!aw_hold) idle_aw();
    if (!w_hold) idle_w();
    if (!ar_hold) idle_ar();
    if (!b_hold) idle_b();
    if (!r_hold) idle_r();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.arready <= 1'b0;
    vif.bready <= 1'b0;
    vif.rready <= 1'b0;
  endfunction
endclass
