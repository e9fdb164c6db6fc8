// msink_test: base of the memory-sink tests of tb_dts (doc/sink_mem.rst). It sets the slave
// agent from plusargs (+MS_LAT=<min> +MS_LAT_MAX=<max> response latency, default 40 fixed;
// +MS_AW_PCT, +MS_W_PCT ready probability; +MS_AW_STALL=<period>,<len> and +MS_W_STALL fixed
// stall windows), runs captures with the memory sink as the sink (or with both sinks), and
// checks what only the specification decides:
// - every burst of a capture: AWADDR = MSINK_BASE + (stream offset mod MSINK_SIZE), where the
//   stream offset counts the strobed bytes of the bursts before it in issue order; AWID 0,
//   AWSIZE 3, INCR, attributes from MSINK_AXI; 16 beats (AWLEN 15) except the last of the
//   capture; WSTRB 0xFF except, with FUNNEL_W 32, 0x0F on the very last beat; every burst
//   answered (check_bursts);
// - the stream rebuilt from the bursts (stream_of_bursts) against the ring as software reads
//   it from memory (check_ring), and MSINK_WPTR, MSINK_FILL and the wrapped flag against the
//   bytes answered OKAY;
// - the ring's bytes decoded by stream_decoder with the environment's full check (pc sequence
//   of each core against its commit log, every packet against the model).
class msink_test #(
  int RW = 2
) extends dts_test #(RW);
  typedef logic [39:0] addr_t;

  // Ring of the current capture
  addr_t       base = 40'h80_0000_0000;
  int unsigned size = 65536;
  int unsigned mode;
  logic [31:0] axi_attr = 32'h023;  // MSINK_AXI at reset
  logic [31:0] attr_val[$];         // MSINK_AXI values written in this capture
  longint      attr_cyc[$];         // slave cycle after each of those writes
  int unsigned wb;                  // bytes per funnel word

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    wb = env.funnel_w / 8;
  endfunction

  // Agent settings from plusargs (called at the start of run()).
  function void setup_agent();
    string s;
    env.mem.b_lat_min    = arg_int("MS_LAT", 40);
    env.mem.b_lat_max    = arg_int("MS_LAT_MAX", env.mem.b_lat_min);
    env.mem.aw_ready_pct = arg_int("MS_AW_PCT", 100);
    env.mem.w_ready_pct  = arg_int("MS_W_PCT", 100);
    s = arg_str("MS_AW_STALL", "");
    if (s != "") parse_pair(s, env.mem.aw_stall_period, env.mem.aw_stall_len);
    s = arg_str("MS_W_STALL", "");
    if (s != "") parse_pair(s, env.mem.w_stall_period, env.mem.w_stall_len);
    $display("%s: slave latency %0d..%0d, AWREADY %0d %% (stall %0d/%0d), WREADY %0d %% (%0d/%0d)",
             name, env.mem.b_lat_min, env.mem.b_lat_max, env.mem.aw_ready_pct,
             env.mem.aw_stall_len, env.mem.aw_stall_period, env.mem.w_ready_pct,
             env.mem.w_stall_len, env.mem.w_stall_period);
  endfunction

  function void parse_pair(string s, ref int unsigned a, ref int unsigned b);
    string items[$];
    split(s, items);
    if (items.size() != 2) env.fail({"plusarg pair expected, got ", s});
    a = items[0].atoi();
    b = items[1].atoi();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Capture set-up and stop
  // ---------------------------------------------------------------------------------------
  // Starts the memory sink on the ring (base, size) in mode m, then the funnel; the on-chip
  // sink is disabled (it discards) unless both is set, when it captures in circular mode from
  // word 0. The slave's records are cleared first (nothing may be in flight).
  task start_msink(int unsigned m, bit both = 0, logic [31:0] post = 0,
                   logic [31:0] thresh = 32'hFFFF_FFFF);
    logic [31:0] st;
    mode = m;
    env.mem.clear();
    env.wr(env.A_FUN_CTRL, 0);
    env.wr(env.A_MSINK_AXI, axi_attr);
    attr_val.delete();
    attr_cyc.delete();
    attr_val.push_back(axi_attr);
    attr_cyc.push_back(env.mem.cyc);
    env.msink_start(base, size, m, post, thresh, st);
    if (st[11:9] != 0 || !st[0])
      env.fail($sformatf("MSINK_STATUS %08h after a start on a valid ring (code %0d)", st, st[11:9]
               ));
    if (both) begin
      env.start_capture(0);
    end else begin
      env.wr(env.A_SINK_CTRL, 0);
      env.wr(env.A_FUN_CTRL, 1);
    end
  endtask

  // Writes MSINK_AXI during a capture ("used from the next issued burst"): a burst whose
  // AWVALID rose after the write's completion must carry the new value. Call it only while no
  // complete burst waits for issue (retirement quiet, the buffer drained), so that no burst
  // is issued around the write.
  task set_axi(logic [31:0] v);
    env.wr(env.A_MSINK_AXI, v);
    attr_val.push_back(v);
    attr_cyc.push_back(env.mem.cyc);
  endtask

  // MSINK_AXI in effect for a burst whose AWVALID first rose at cycle c.
  function logic [31:0] attr_at(longint c);
    logic [31:0] v;
    v = axi_attr;
    foreach (attr_cyc[i]) if (attr_cyc[i] < c) v = attr_val[i];
    return v;
  endfunction

  // Waits until MSINK_STATUS.busy is low (at most max_polls reads).
  task wait_not_busy(int unsigned max_polls = 4000);
    logic [31:0] st;
    int unsigned polls;
    polls = 0;
    do begin
      env.rd(env.A_MSINK_STATUS, st);
      polls++;
      if (polls > max_polls) env.fail($sformatf("MSINK_STATUS %08h: still busy", st));
    end while (st[6]);
  endtask

  // ---------------------------------------------------------------------------------------
  // What the slave saw
  // ---------------------------------------------------------------------------------------
  // Bytes of the bursts numbered first .. last (inclusive; last < 0: to the end) in issue
  // order, strobed bytes only. With okay_only the bytes stop at the first failing burst.
  function void stream_of_bursts(ref byte unsigned q[$], input int first = 0, input int last = -1,
                                 input bit okay_only = 0);
    q.delete();
    foreach (env.mem.bursts[i]) begin
      axi_burst_rec b;
      if (i < first || (last >= 0 && i > last)) continue;
      b = env.mem.bursts[i];
      if (okay_only && b.resp[1]) break;
      foreach (b.data[k])
      for (int l = 0; l < 8; l++) if (b.strb[k][l]) q.push_back(b.data[k][8*l+:8]);
    end
  endfunction

  // Checks every burst of the capture (see the class header). Returns the stream length.
  function int unsigned check_bursts();
    logic [31:0] attr;
    longint unsigned pos;
    int unsigned nb;
    nb = env.mem.bursts.size();
    pos = 0;
    foreach (env.mem.bursts[i]) begin
      axi_burst_rec b;
      addr_t want;
      b = env.mem.bursts[i];
      want = base + addr_t'(pos % size);
      if (b.addr != want)
        env.fail($sformatf("%s: at stream offset %0d, expected AWADDR %010h", b.sprint(), pos, want
                 ));
      if (b.id != 0 || b.size != 3 || b.burst != idl_pkg::AXI_BURST_INCR || b.lock != 0)
        env.fail($sformatf(
                 "%s: AWID %0h AWSIZE %0d AWBURST %0d AWLOCK %0d",
                 b.sprint(),
                 b.id,
                 b.size,
                 b.burst,
                 b.lock
                 ));
      attr = attr_at(b.aw_valid_cyc);
      if (b.cache != attr[3:0] || b.prot != attr[6:4] || b.qos != attr[11:8])
        env.fail($sformatf(
                 "%s: AWCACHE %0h AWPROT %0h AWQOS %0h, MSINK_AXI %03h",
                 b.sprint(),
                 b.cache,
                 b.prot,
                 b.qos,
                 attr[11:0]
                 ));
      if (i + 1 < nb && b.len != 15)
        env.fail($sformatf("%s: not the last burst of the capture, but AWLEN %0d", b.sprint(), b.len
                 ));
      if (b.aborted || b.b_cyc < 0 || b.data.size() != b.beats())
        env.fail($sformatf("%s: not completed", b.sprint()));
      foreach (b.strb[k]) begin
        bit last_beat;
        last_beat = (i + 1 == nb) && (k + 1 == b.strb.size());
        if (b.strb[k] == 8'hFF) pos += 8;
        else if (b.strb[k] == 8'h0F && last_beat && wb == 4) pos += 4;
        else
          env.fail(
            $sformatf(
            "%s: beat %0d has WSTRB %02h (FUNNEL_W %0d)", b.sprint(), k, b.strb[k], env.funnel_w));
      end
    end
    return int'(pos);
  endfunction

  // Both sinks stopped with SYNC (the model and the expectation told one flush) and read: the
  // on-chip sink's bytes and the ring's, neither wrapped, equal byte for byte up to the
  // shorter. ctx starts every failure message (the test or the round); hint follows a wrap.
  task read_both_sinks(ref byte unsigned onchip[$], ref byte unsigned ring[$], input string ctx,
                       input string hint);
    bit          wrapped;
    int unsigned n;
    env.stop_both_sinks();
    env.sdec.read_sink();
    if (env.sdec.wrapped) env.fail({ctx, ": the on-chip sink wrapped", hint});
    onchip = env.sdec.raw;
    n = check_bursts();
    read_ring(ring, wrapped, n);
    if (wrapped) env.fail({ctx, ": the ring wrapped", hint});
    for (int unsigned i = 0; i < onchip.size() && i < ring.size(); i++)
      if (onchip[i] != ring[i])
        env.fail($sformatf("%s: byte %0d: on-chip sink %02h, ring %02h", ctx, i, onchip[i], ring[i]
                 ));
  endtask

  // Reads the ring as software would after a capture: MSINK_STATUS (wrapped), MSINK_WPTR and
  // MSINK_FILL, then the memory from the oldest byte. Checks WPTR against the OKAY bytes
  // (okay_len: the stream bytes up to the first failing burst, total: all bursts' bytes) and
  // each ring byte against the stream rebuilt from the bursts. Returns the bytes in q and the
  // wrapped flag.
  task read_ring(ref byte unsigned q[$], output bit wrapped, input int unsigned okay_len);
    logic [31:0] st;
    logic [31:0] wp;
    logic [31:0] fl;
    byte unsigned s[$];
    env.rd(env.A_MSINK_STATUS, st);
    env.rd(env.A_MSINK_WPTR, wp);
    env.rd(env.A_MSINK_FILL, fl);
    wrapped = st[1];
    if (wp != okay_len % size)
      env.fail($sformatf(
               "MSINK_WPTR %0d, the bursts answered OKAY end at stream byte %0d (ring %0d)",
               wp,
               okay_len,
               size
               ));
    if (wrapped != (okay_len >= size))
      env.fail($sformatf(
               "MSINK_STATUS %08h: wrapped %0d after %0d bytes into a %0d-byte ring",
               st,
               wrapped,
               okay_len,
               size
               ));
    if (mode != 2 && fl != ((okay_len >= size) ? size : okay_len))
      env.fail($sformatf("MSINK_FILL %0d after %0d bytes into a %0d-byte ring", fl, okay_len, size
               ));
    stream_of_bursts(s, 0, -1, 1);
    q.delete();
    if (!wrapped) begin
      env.mem.get_bytes(base, wp, q);
      foreach (q[i])
      if (q[i] != s[i])
        env.fail($sformatf("ring byte %0d is %02h, the bursts wrote %02h", i, q[i], s[i]));
    end else begin
      // Oldest first: from WPTR to the end, then from 0; byte k of the stream is at k mod size.
      int unsigned n0;
      n0 = okay_len - size;
      env.mem.get_bytes(base + addr_t'(wp), size - wp, q);
      env.mem.get_bytes(base, wp, q);
      foreach (q[i])
      if (q[i] != s[n0+i])
        env.fail($sformatf(
                 "ring byte at offset %0d is %02h, stream byte %0d was %02h",
                 (wp + i) % size,
                 q[i],
                 n0 + i,
                 s[n0+i]
                 ));
    end
  endtask

  // Ring content of a stopped capture into the stream decoder and the environment's check.
  task check_ring(bit [3:0] mask, bit allow_ovf, bit end_at_end = 1, bit allow_trunc = 0);
    byte unsigned q[$];
    bit wrapped;
    int unsigned n;
    n = check_bursts();
    read_ring(q, wrapped, n);
    $display("%s: %0d bursts, %0d stream bytes, ring %0d bytes, wrapped %0d", name,
             env.mem.bursts.size(), n, size, wrapped);
    env.sdec.take_bytes(q, wrapped);
    env.check_capture(mask, wrapped, end_at_end, allow_trunc, allow_ovf);
  endtask

  // The pcs the monitor saw must be the commit log's; with a whole, overflow-free trace the
  // rebuilt pcs must be as many (capture_progs does the same for the on-chip sink).
  function void check_pcs(bit [3:0] mask, string progs[4], bit whole);
    for (int c = 0; c < env.num_cores; c++) begin
      if (!mask[c]) continue;
      if (env.exp[c].pcs.size() != env.rt[c].retired_pcs.size())
        env.fail($sformatf(
                 "core %0d: the monitor saw %0d retired pcs, %s has %0d",
                 c,
                 env.exp[c].pcs.size(),
                 progs[c],
                 env.rt[c].retired_pcs.size()
                 ));
      foreach (env.exp[c].pcs[i])
      if (env.exp[c].pcs[i] != env.rt[c].retired_pcs[i])
        env.fail($sformatf(
                 "core %0d: retired pc %0d seen %016h, %s has %016h",
                 c,
                 i,
                 env.exp[c].pcs[i],
                 progs[c],
                 env.rt[c].retired_pcs[i]
                 ));
      if (whole && env.idec[c].n_overflow == 0 &&
          env.idec[c].pcs.size() != env.rt[c].retired_pcs.size())
        env.fail($sformatf(
                 "core %0d: %0d pcs rebuilt, %s retires %0d",
                 c,
                 env.idec[c].pcs.size(),
                 progs[c],
                 env.rt[c].retired_pcs.size()
                 ));
    end
  endfunction

  // Loads progs on the cores of mask: a commit-log name, "random:<n>" (a random stream with
  // bubbles and partly filled cycles, as test_random drives) or "dense:<n>" (gen_dense at full
  // rate: far more trace than the funnel drains).
  function void load_progs(bit [3:0] mask, string progs[4]);
    for (int c = 0; c < env.num_cores; c++) begin
      string kind;
      int unsigned n;
      if (!mask[c]) continue;
      kind = progs[c].substr(0, 5);
      env.rt[c].bubble_pct = 0;
      env.rt[c].fill_pct   = 100;
      if (progs[c].substr(0, 6) == "random:") begin
        n = progs[c].substr(7, progs[c].len() - 1).atoi();
        env.rt[c].gen_random(n, env.seed * 31 + c + 1);
        env.rt[c].bubble_pct = 20;
        env.rt[c].fill_pct   = 70;
      end else if (kind == "dense:") begin
        n = progs[c].substr(6, progs[c].len() - 1).atoi();
        gen_dense(c, n, env.seed * 13 + c + 1);
      end else begin
        env.load_prog(c, progs[c]);
      end
    end
  endfunction

  // One capture into the ring: progs on the cores of mask, MSINK_CTRL.STOP, then the ring
  // decoded and checked whole (a wrapped ring from its oldest data).
  task capture_msink(bit [3:0] mask, string progs[4], bit allow_ovf = 0, bit both = 0);
    env.clear_expect();
    start_msink(mode, both);
    env.enable_cores(mask);
    load_progs(mask, progs);
    env.run_cores(mask);
    env.msink_stop(mode);
    check_ring(mask, allow_ovf);
  endtask
endclass
