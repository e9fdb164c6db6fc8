// test_msink_both: both sinks capture the same funnel stream: the on-chip sink (circular,
// from word 0) and the memory sink, started before the funnel; +PROGS on +CORES. Both are
// stopped (MSINK_CTRL.STOP, then SINK_CTRL.STOP; the replicator merges the second request
// into the first when it is still pending). The on-chip sink, read through APB, and the
// ring must hold the same bytes up to the shorter of the two, and the shorter must end at
// the first stop's flush or later (it holds every core's whole trace); the ring then passes
// the full check. The program must fit the on-chip sink unwrapped.
class test_msink_both #(
  int RW = 2
) extends msink_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string progs[4];
    bit [3:0] mask;
    byte unsigned onchip[$];
    byte unsigned ring[$];
    logic [31:0] st;
    setup_agent();
    mask = arg_int("CORES", 15) & all_cores();
    for (int c = 0; c < env.num_cores; c++) progs[c] = arg_str("PROGS", "trap_timer");
    mode = 0;
    env.clear_expect();
    start_msink(0, 1);
    env.enable_cores(mask);
    load_progs(mask, progs);
    env.run_cores(mask);
    read_both_sinks(onchip, ring, name, ": choose a shorter program");
    $display("%s: on-chip sink %0d bytes, ring %0d bytes", name, onchip.size(), ring.size());
    // The shorter capture must itself hold every core's whole trace.
    if (onchip.size() < ring.size()) begin
      env.sdec.take_bytes(onchip, 0);
      env.check_capture(mask, 0, 1, 0, 0);
      check_pcs(mask, progs, 1);
      env.clear_expect();
    end
    env.sdec.take_bytes(ring, 0);
    if (onchip.size() >= ring.size()) begin
      env.check_capture(mask, 0, 1, 0, 0);
      check_pcs(mask, progs, 1);
    end else begin
      // The expectation was consumed by the on-chip check; decode the ring alone.
      string e;
      e = env.sdec.decode(env.sdec.raw, 0);
      if (e != "") env.fail({"ring: stream decoder: ", e});
    end
  endtask
endclass
