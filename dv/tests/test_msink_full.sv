// test_msink_full: stop-on-full (mode 2) with a read pointer moved by the test. A ring of
// +RING=<bytes> (default 4096) takes dense streams on every core far larger than the ring,
// driven in pieces. After each piece the test waits, then checks that the ring is not
// overrun: MSINK_FILL = (MSINK_WPTR - MSINK_RPTR) mod size, at most size - 8, and no burst
// was issued whose end lies more than size - 8 bytes past the read pointer software had
// written by then; then it reads the ring from its read pointer to MSINK_WPTR from memory, as
// software does, and writes MSINK_RPTR. Every other pass leaves the ring full for a while
// and checks that no burst is issued until the pointer moves. The stop (MSINK_CTRL.STOP) waits
// for a read pointer move when the ring is full. The bytes software read, in order, must be
// the whole stream the bursts carried (nothing overwritten before it was read) and decode
// from byte 0 with each core's pcs matching what it retired, with OVERFLOW gaps allowed.
class test_msink_full #(
  int RW = 2
) extends msink_test #(RW);
  longint unsigned rd_pos;         // stream bytes software has read
  longint unsigned rptr_pos[$];    // rd_pos at each MSINK_RPTR write
  longint          rptr_cyc[$];    // slave cycle of that write's completion
  byte unsigned    acc[$];         // bytes read, in order

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // Reads [RPTR, WPTR) from memory and moves MSINK_RPTR to WPTR.
  task read_and_move();
    logic [31:0] wp;
    int unsigned n;
    int unsigned rp;
    env.rd(env.A_MSINK_WPTR, wp);
    rp = rd_pos % size;
    n = (wp >= rp) ? wp - rp : wp + size - rp;
    for (int unsigned i = 0; i < n; i++)
      acc.push_back(env.mem.rd8(base + addr_t'((rp + i) % size)));
    rd_pos += n;
    env.wr(env.A_MSINK_RPTR, wp);
    rptr_pos.push_back(rd_pos);
    rptr_cyc.push_back(env.mem.cyc);
  endtask

  // Mode 2 rule against the records: a burst issued (AWVALID first high) at a cycle when the
  // read pointer software had written is r ends at most size - 8 bytes past r.
  function void check_space();
    longint unsigned pos;
    pos = 0;
    foreach (env.mem.bursts[i]) begin
      axi_burst_rec b;
      longint unsigned r;
      longint unsigned bytes;
      b = env.mem.bursts[i];
      bytes = 0;
      foreach (b.strb[k]) bytes += (b.strb[k] == 8'hFF) ? 8 : 4;
      r = 0;
      foreach (rptr_cyc[j]) if (rptr_cyc[j] <= b.aw_valid_cyc) r = rptr_pos[j];
      if (pos + bytes > r + size - 8)
        env.fail($sformatf(
                 "%s: ends at stream byte %0d, read pointer at %0d, ring %0d",
                 b.sprint(),
                 pos + bytes,
                 r,
                 size
                 ));
      pos += bytes;
    end
  endfunction

  virtual task run();
    string progs[4];
    bit [3:0] mask;
    int unsigned pieces;
    int unsigned n_full;
    logic [31:0] st;
    byte unsigned s[$];
    int unsigned polls;
    retire_bfm#(RW)::slot_t full[4][$];
    setup_agent();
    mask = all_cores();
    size = arg_int("RING", 4096);
    pieces = arg_int("PIECES", 12);
    rd_pos = 0;
    rptr_pos.delete();
    rptr_cyc.delete();
    acc.delete();
    env.clear_expect();
    start_msink(2);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) progs[c] = $sformatf("dense:%0d", arg_int("N", 6000));
    load_progs(mask, progs);
    for (int c = 0; c < env.num_cores; c++) full[c] = env.rt[c].events;
    n_full = 0;
    for (int p = 0; p < pieces; p++) begin
      logic [31:0] fl;
      logic [31:0] wp;
      logic [31:0] rp;
      int unsigned used;
      for (int c = 0; c < env.num_cores; c++) begin
        env.rt[c].events.delete();
        for (
          int unsigned i = full[c].size() * p / pieces; i < full[c].size() * (p + 1) / pieces; i++
        )
        env.rt[c].events.push_back(full[c][i]);
      end
      env.run_cores(mask);
      env.wait_sys(600);
      env.rd(env.A_MSINK_FILL, fl);
      env.rd(env.A_MSINK_WPTR, wp);
      env.rd(env.A_MSINK_RPTR, rp);
      used = (wp >= rp) ? wp - rp : wp + size - rp;
      if (rp != rd_pos % size)
        env.fail($sformatf("MSINK_RPTR reads %0d, written %0d", rp, rd_pos % size));
      if (fl != used || used > size - 8)
        env.fail($sformatf("MSINK_FILL %0d, WPTR %0d, RPTR %0d, ring %0d", fl, wp, rp, size));
      if (used + 128 > size - 8) begin
        // Full: no burst may go out while the pointer stays.
        int unsigned n_aw;
        n_full++;
        n_aw = env.mem.n_aw;
        env.wait_sys(300);
        if (env.mem.n_aw != n_aw)
          env.fail(
            $sformatf(
            "%0d bursts issued into a full ring (used %0d of %0d)", env.mem.n_aw - n_aw, used, size
            ));
      end
      if (p % 2 == 0 || p + 1 == pieces) read_and_move();
    end
    for (int c = 0; c < env.num_cores; c++) env.rt[c].events = full[c];
    if (n_full == 0) env.fail("the ring never filled");
    // Stop: the marker may wait for room.
    for (int c = 0; c < env.num_cores; c++) env.note_flush(c, 1);
    env.wr(env.A_MSINK_CTRL, (1 << 3) | (2 << 1) | 1);
    polls = 0;
    do begin
      env.wait_sys(50);
      read_and_move();
      env.rd(env.A_MSINK_STATUS, st);
      polls++;
      if (polls > 400) env.fail($sformatf("MSINK_STATUS %08h: not stopped", st));
    end while (!st[3]);
    read_and_move();
    check_space();
    void'(check_bursts());
    stream_of_bursts(s, 0, -1, 1);
    $display("%s: %0d bursts, %0d bytes read by software, %0d passes with a full ring", name,
             env.mem.bursts.size(), acc.size(), n_full);
    if (acc.size() != s.size())
      env.fail($sformatf("software read %0d bytes, the bursts carried %0d", acc.size(), s.size()));
    foreach (acc[i])
      if (acc[i] != s[i])
        env.fail($sformatf(
                 "stream byte %0d read as %02h, the burst wrote %02h (overwritten)", i, acc[i], s[i]
                 ));
    env.sdec.take_bytes(acc, 0);
    // A dense stream ends in overflow, with no SYNC_END (doc/stream.rst, Overflow).
    env.check_capture(mask, 0, 0, 0, 1);
    check_pcs(mask, progs, 0);
  endtask
endclass
