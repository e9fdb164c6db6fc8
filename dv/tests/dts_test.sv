// dts_test: base of the tb_dts tests. A test gets the environment, reads its plusargs and
// implements run(); it ends by returning (tb_dts prints TEST PASSED) or through env.fail().
// Helpers shared by tests: plusarg reading, a dense-discontinuity stream, and one capture of
// programs on a set of cores with the full check.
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

  // One capture: programs (commit-log names, or "random:<n>") on the cores of mask at once,
  // then SINK_CTRL.STOP, readout and the full check.
  task capture_progs(bit [3:0] mask, string progs[4]);
    logic [31:0] st;
    env.clear_expect();
    env.start_capture(0);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      if (!mask[c]) continue;
      if (progs[c].substr(0, 6) == "random:")
        env.rt[c].gen_random(progs[c].substr(7, progs[c].len() - 1).atoi(), env.seed * 31 + c + 1);
      else env.load_prog(c, progs[c]);
    end
    env.run_cores(mask);
    env.stop_capture();
    // A trace larger than the sink wraps it: then it is checked from its oldest data.
    env.rd(env.A_SINK_STATUS, st);
    if (st[1]) $display("note: the sink wrapped; checking the trace from its oldest data");
    env.check_capture(mask, st[1]);
  endtask
endclass
