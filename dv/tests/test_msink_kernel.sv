// test_msink_kernel: commit-log programs (+PROGS=<a,b,...>) one after the other on every core
// of +CORES=<mask> at once at full rate, each captured by the memory sink alone (the on-chip
// sink discards) into a ring of +RING=<bytes> (default 65536) at +BASE=<hex> and stopped with
// MSINK_CTRL.STOP. The ring, read from the slave's memory as software reads it, must hold
// the stream the bursts carried (addresses, lengths, strobes, MSINK_WPTR, MSINK_FILL: see
// msink_test) and decode to each core's commit log exactly, every packet matching the model,
// with no OVERFLOW.
class test_msink_kernel #(
  int RW = 2
) extends msink_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string items[$];
    bit [3:0] mask;
    setup_agent();
    split(arg_str("PROGS", "crc32"), items);
    mask = arg_int("CORES", 15) & all_cores();
    size = arg_int("RING", 65536);
    base = 40'h80_0000_0000 + 40'(arg_int("BASE_OFS", 0));
    if (items.size() == 0 || mask == 0) env.fail("no program or no core selected");
    foreach (items[p]) begin
      string progs[4];
      for (int c = 0; c < env.num_cores; c++) begin
        progs[c] = items[p];
        env.rt[c].fill_pct   = 100;
        env.rt[c].bubble_pct = 0;
      end
      mode = 0;
      capture_msink(mask, progs, 0);
      check_pcs(mask, progs, 1);
      for (int c = 0; c < env.num_cores; c++)
      if (mask[c] && env.idec[c].n_overflow != 0)
        env.fail($sformatf("core %0d: %s: %0d OVERFLOW", c, items[p], env.idec[c].n_overflow));
      env.disable_cores(mask);
    end
  endtask
endclass
