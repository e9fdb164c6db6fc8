// dts_test: base of the tb_dts tests. A test gets the environment, reads its plusargs and
// implements run(); it ends by returning (tb_dts prints TEST PASSED) or through env.fail().
// Helpers shared by tests: plusarg reading, a dense-discontinuity stream, streams driven in
// pieces with the sink read in between, and one capture of programs on a set of cores with
// the full check.
class dts_test #(
  int RW = 2  // retirement slots per core
);
  dts_env #(RW) env;
  string        name;

  function new(dts_env#(RW) env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  virtual task run();
    env.fail({"test ", name, " has no run()"});
  endtask

  function int unsigned arg_int(string key, int unsigned dflt);
    int unsigned v;
    if ($value$plusargs({key, "=%d"}, v)) return v;
    return dflt;
  endfunction

  function string arg_str(string key, string dflt);
    string v;
    if ($value$plusargs({key, "=%s"}, v)) return v;
    return dflt;
  endfunction

  function bit [3:0] all_cores();
    return 4'((1 << env.num_cores) - 1);
  endfunction

  // Splits "a,b,c" into its items.
  function void split(string s, ref string items[$]);
    string cur;
    cur = "";
    items.delete();
    for (int i = 0; i < s.len(); i++) begin
      if (s[i] == ",") begin
        items.push_back(cur);
        cur = "";
      end else cur = {cur, s.substr(i, i)};
    end
    if (cur != "") items.push_back(cur);
  endfunction

  // A stream where every slot is a jump to a random address in a wide range, so that every
  // slot is a discontinuity with a dictionary miss and several slices.
  function void gen_dense(int c, int unsigned n, int unsigned s);
    bit [31:0] x;
    x = (s == 0) ? 32'h1357_9bdf : s;
    env.rt[c].clear();
    for (int unsigned i = 0; i < n; i++) begin
      logic [63:0] pc;
      x ^= x << 13;
      x ^= x >> 17;
      x ^= x << 5;
      pc = {28'h0, x[31:28], x[27:0], 4'h0};
      env.rt[c].push(pc, idl_pkg::ITYPE_JUMP_IND, idl_pkg::PRIV_M, 8'h00);
    end
  endfunction

  // Drives the streams loaded into the BFMs of mask piece events per core at a time, reading
  // the sink between pieces (retirement quiet) whenever a quarter of it is unread.
  task run_pieces(bit [3:0] mask, int unsigned piece);
    retire_bfm#(RW)::slot_t full[4][$];
    int unsigned at[4];
    bit left;
    for (int c = 0; c < env.num_cores; c++) begin
      full[c] = env.rt[c].events;
      at[c]   = 0;
    end
    do begin
      left = 0;
      for (int c = 0; c < env.num_cores; c++) begin
        if (!mask[c]) continue;
        env.rt[c].events.delete();
        for (int unsigned i = at[c]; i < at[c] + piece && i < full[c].size(); i++)
        env.rt[c].events.push_back(full[c][i]);
        at[c] += env.rt[c].events.size();
        if (at[c] < full[c].size()) left = 1;
      end
      env.run_cores(mask);
      env.drain(env.depth / 4);
    end while (left);
    for (int c = 0; c < env.num_cores; c++) env.rt[c].events = full[c];
  endtask

  // One capture: programs (commit-log names, or "random:<n>") on the cores of mask at once,
  // then SINK_CTRL.STOP, readout and the full check. With piece > 0 the streams are driven
  // piece events per core at a time and the sink is read during the capture (run_pieces), so
  // a trace larger than the sink is still read and checked whole; otherwise such a trace
  // wraps the sink and is checked from its oldest data. The pcs the monitor saw must be the
  // stream's (the commit log's) retired pcs. A commit log must be traced without OVERFLOW
  // (its rebuilt pcs then equal the log exactly) unless allow_ovf is set; random streams may
  // overflow (their one-instruction loops at full rate outrun the compressor).
  task capture_progs(bit [3:0] mask, string progs[4], int unsigned piece = 0, bit allow_ovf = 0);
    logic [31:0] st;
    bit exact;
    bit whole;
    env.clear_expect();
    env.start_capture(0);
    if (piece != 0) env.start_drain();
    env.enable_cores(mask);
    exact = 1;
    for (int c = 0; c < env.num_cores; c++) begin
      if (!mask[c]) continue;
      if (progs[c].substr(0, 6) == "random:") begin
        env.rt[c].gen_random(progs[c].substr(7, progs[c].len() - 1).atoi(), env.seed * 31 + c + 1);
        exact = 0;
      end else begin
        env.load_prog(c, progs[c]);
      end
    end
    if (piece != 0) run_pieces(mask, piece);
    else env.run_cores(mask);
    env.stop_capture();
    env.rd(env.A_SINK_STATUS, st);
    whole = (piece != 0) || !st[1];
    if (!whole) $display("note: the sink wrapped; checking the trace from its oldest data");
    env.check_capture(mask, !whole, 1, 0, allow_ovf || !exact);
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
  endtask
endclass
