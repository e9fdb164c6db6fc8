// test_wrap: a commit-log program (+PROG) on every core of +CORES at once at full rate, long
// enough to wrap the sink, ended by SINK_CTRL.STOP. The buffer is read from its oldest word
// (SINK_WPTR) and decoded from the first confirmed sync frame, each source from its first
// SYNC (decode from anywhere, doc/stream.rst): each core's rebuilt pcs must be exactly the
// tail of its commit log, ending at its last pc, with no OVERFLOW. The sink must have wrapped,
// and each core's trace must be decoded from the first half of the buffer on.
class test_wrap #(
  int RW = 2
) extends dts_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string progs[4];
    bit [3:0] mask;
    mask = arg_int("CORES", 15) & all_cores();
    for (int c = 0; c < env.num_cores; c++) begin
      progs[c] = arg_str("PROG", "fsm");
      env.rt[c].fill_pct   = 100;
      env.rt[c].bubble_pct = 0;
    end
    capture_progs(mask, progs);
    if (!env.sdec.wrapped)
      env.fail($sformatf("%s did not wrap the sink (%0d bytes)", progs[0], env.sdec.raw.size()));
    for (int c = 0; c < env.num_cores; c++) begin
      int unsigned at;
      if (!mask[c]) continue;
      at = env.sdec.raw.size();
      foreach (env.sdec.pkts[c][i]) begin
        if (env.sdec.pkts[c][i].ptype == 1) begin
          at = env.sdec.pkts[c][i].offset;
          break;
        end
      end
      $display("core %0d: decoded from its SYNC at byte %0d of %0d (%0d of %0d pcs)", c, at,
               env.sdec.raw.size(), env.idec[c].pcs.size(), env.exp[c].pcs.size());
      if (at >= env.sdec.raw.size() / 2)
        env.fail($sformatf("core %0d: first SYNC at byte %0d of %0d", c, at, env.sdec.raw.size()));
    end
  endtask
endclass
